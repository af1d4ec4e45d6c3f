// Values from the software register header, so the testbench can hold them against the map
#include <cstdint>

#include "../../../sw/ufd_regs.h"

namespace {

const uint32_t offsets[] = {UFD_ID,         UFD_CTRL,          UFD_STATUS,       UFD_ERR_FLAGS,
                            UFD_ERR_ENABLE, UFD_BACKLOG_HWM,   UFD_LATENCY_HWM,  UFD_LATENCY_LAST,
                            UFD_ROUNDS,     UFD_WINDOWS,       UFD_OVERFLOWS,    UFD_FRAMING_ERRS,
                            UFD_SEQUENCE_ERRS, UFD_CAPACITY_ERRS};

const uint32_t resets[] = {UFD_ID_VALUE,          UFD_CTRL_RESET,        UFD_STATUS_RESET,
                           UFD_ERR_FLAGS_RESET,   UFD_ERR_ENABLE_RESET,  UFD_BACKLOG_HWM_RESET,
                           UFD_LATENCY_HWM_RESET, UFD_LATENCY_LAST_RESET, UFD_COUNTER_RESET,
                           UFD_COUNTER_RESET,     UFD_COUNTER_RESET,     UFD_COUNTER_RESET,
                           UFD_COUNTER_RESET,     UFD_COUNTER_RESET};

// Fields as mask and shift pairs: CTRL W_SPACE, W_TIME, W_BOUND, PRED_EN, then STATUS busy,
// experiment open, backlog, windows waiting, then the four error bits
const uint32_t masks[] = {UFD_CTRL_W_SPACE_MASK,           UFD_CTRL_W_TIME_MASK,
                          UFD_CTRL_W_BOUND_MASK,           UFD_CTRL_PRED_EN_MASK,
                          UFD_STATUS_BUSY_MASK,            UFD_STATUS_EXPERIMENT_OPEN_MASK,
                          UFD_STATUS_BACKLOG_MASK,         UFD_STATUS_WINDOWS_WAITING_MASK,
                          UFD_ERR_OVERFLOW,                UFD_ERR_FRAMING,
                          UFD_ERR_SEQUENCE,                UFD_ERR_CAPACITY};

const uint32_t shifts[] = {UFD_CTRL_W_SPACE_SHIFT,          UFD_CTRL_W_TIME_SHIFT,
                           UFD_CTRL_W_BOUND_SHIFT,          UFD_CTRL_PRED_EN_SHIFT,
                           UFD_STATUS_BUSY_SHIFT,           UFD_STATUS_EXPERIMENT_OPEN_SHIFT,
                           UFD_STATUS_BACKLOG_SHIFT,        UFD_STATUS_WINDOWS_WAITING_SHIFT,
                           UFD_ERR_OVERFLOW_SHIFT,          UFD_ERR_FRAMING_SHIFT,
                           UFD_ERR_SEQUENCE_SHIFT,          UFD_ERR_CAPACITY_SHIFT};

const uint32_t extras[] = {UFD_ERR_ALL, UFD_BACKLOG_HWM_MASK, UFD_LATENCY_HWM_MASK,
                           UFD_LATENCY_LAST_MASK};

template <typename T, int N>
uint32_t pick(const T (&table)[N], int index) {
  return (index >= 0 && index < N) ? table[index] : 0xDEADBEEFu;
}

}  // namespace

extern "C" uint32_t ufd_header_offset(int index) { return pick(offsets, index); }
extern "C" uint32_t ufd_header_reset(int index) { return pick(resets, index); }
extern "C" uint32_t ufd_header_mask(int index) { return pick(masks, index); }
extern "C" uint32_t ufd_header_shift(int index) { return pick(shifts, index); }
extern "C" uint32_t ufd_header_extra(int index) { return pick(extras, index); }
