/* Ukiah-UFD APB register map */
#ifndef UFD_REGS_H
#define UFD_REGS_H

/* Byte offsets */
#define UFD_ID                  0x00u
#define UFD_CTRL                0x04u
#define UFD_STATUS              0x08u
#define UFD_ERR_FLAGS           0x0Cu
#define UFD_ERR_ENABLE          0x10u
#define UFD_BACKLOG_HWM         0x14u
#define UFD_LATENCY_HWM         0x18u
#define UFD_LATENCY_LAST        0x1Cu
#define UFD_ROUNDS              0x20u
#define UFD_WINDOWS             0x24u
#define UFD_OVERFLOWS           0x28u
#define UFD_FRAMING_ERRS        0x2Cu
#define UFD_SEQUENCE_ERRS       0x30u
#define UFD_CAPACITY_ERRS       0x34u

/* ID (RO) */
#define UFD_ID_VALUE            0x55460B01u

/* CTRL (RW); a weight field of 0 grows like 1 */
#define UFD_CTRL_W_SPACE_SHIFT  0u
#define UFD_CTRL_W_SPACE_MASK   0x00000003u
#define UFD_CTRL_W_TIME_SHIFT   2u
#define UFD_CTRL_W_TIME_MASK    0x0000000Cu
#define UFD_CTRL_W_BOUND_SHIFT  4u
#define UFD_CTRL_W_BOUND_MASK   0x00000030u
#define UFD_CTRL_PRED_EN_SHIFT  8u
#define UFD_CTRL_PRED_EN_MASK   0x00000100u
#define UFD_CTRL_RESET          0x0000012Au

/* STATUS (RO) */
#define UFD_STATUS_BUSY_SHIFT             0u
#define UFD_STATUS_BUSY_MASK              0x00000001u
#define UFD_STATUS_EXPERIMENT_OPEN_SHIFT  1u
#define UFD_STATUS_EXPERIMENT_OPEN_MASK   0x00000002u
#define UFD_STATUS_BACKLOG_SHIFT          8u
#define UFD_STATUS_BACKLOG_MASK           0x00007F00u
#define UFD_STATUS_WINDOWS_WAITING_SHIFT  16u
#define UFD_STATUS_WINDOWS_WAITING_MASK   0x000F0000u
#define UFD_STATUS_RESET                  0x00000000u

/* ERR_FLAGS (W1C) and ERR_ENABLE (RW) share one bit per error */
#define UFD_ERR_OVERFLOW_SHIFT  0u
#define UFD_ERR_OVERFLOW        0x00000001u
#define UFD_ERR_FRAMING_SHIFT   1u
#define UFD_ERR_FRAMING         0x00000002u
#define UFD_ERR_SEQUENCE_SHIFT  2u
#define UFD_ERR_SEQUENCE        0x00000004u
#define UFD_ERR_CAPACITY_SHIFT  3u
#define UFD_ERR_CAPACITY        0x00000008u
#define UFD_ERR_ALL             0x0000000Fu
#define UFD_ERR_FLAGS_RESET     0x00000000u
#define UFD_ERR_ENABLE_RESET    0x00000000u

/* High-water marks and the last latency; a write of any value clears a mark to its source */
#define UFD_BACKLOG_HWM_MASK    0x0000007Fu
#define UFD_LATENCY_HWM_MASK    0x0000FFFFu
#define UFD_LATENCY_LAST_MASK   0x0000FFFFu
#define UFD_BACKLOG_HWM_RESET   0x00000000u
#define UFD_LATENCY_HWM_RESET   0x00000000u
#define UFD_LATENCY_LAST_RESET  0x00000000u

/* Event counters: 32 bits, wrapping, cleared by a write of any value */
#define UFD_COUNTER_RESET       0x00000000u

#endif
