/* Reference model of the readout block, called from the testbenches over DPI-C */
#ifndef UFD_RDO_MODEL_H
#define UFD_RDO_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Kinds, bases, modes and states as in the readout interface specification */
#define RDO_KIND_MEASURE 0
#define RDO_KIND_DATA 1
#define RDO_MEASURE_QUBITS 120
#define RDO_DATA_QUBITS 121
#define RDO_STATE_LEAKED 2

/* Counter and register offsets read by rdo_model_register */
#define RDO_REG_FLAGS 0x14
#define RDO_REG_LOGICAL 0x1C
#define RDO_REG_READOUTS 0x40
#define RDO_REG_RESULTS_0 0x44
#define RDO_REG_RESULTS_1 0x48
#define RDO_REG_RESULTS_LEAKED 0x4C
#define RDO_REG_CODEWORDS_SENT 0x50
#define RDO_REG_FRAMING_ERRS 0x54
#define RDO_REG_SEQUENCE_ERRS 0x58
#define RDO_REG_PAIRING_ERRS 0x5C
#define RDO_REG_LOGICAL_RESULTS 0x64

/* Signal generator: per-qubit state centres with Gaussian spread, and a matching calibration.
   The spread is sigma per axis over half the distance between the 0 and 1 centres, which is the
   distance from each centre to the f0 line, so 0.3 misreads about 0.04 % and 1.0 about 16 %. */
void rdo_gen_init(int seed, double spread, double leak_probability);
/* Calibration words of one entry derived from the centres: words[0..3] as in CAL_DATA */
void rdo_gen_cal_entry(int kind, int qubit, uint32_t *words);
/* A state drawn with the leak probability, otherwise 0 or 1 with equal weight */
int rdo_gen_state(void);
/* I and Q of one result of a qubit in the given state */
void rdo_gen_result(int kind, int qubit, int state, int *i, int *q);

/* Core reset: experiment, pairing, counters, flags and configuration to their reset values.
   Expected outputs not yet popped and a readout in progress are dropped. The calibration table
   is memory and keeps its contents. */
void rdo_model_reset(void);

/* Register writes mirrored from the bus, with the value as stored (after byte lanes). While
   CTRL.DECODER_EN is clear no round is queued and each pairing entry gives its raw result when
   pushed; clearing it sends the entries still owed. */
void rdo_model_write_cal_word(int kind, int qubit, int word, uint32_t value);
uint32_t rdo_model_read_cal_word(int kind, int qubit, int word);
void rdo_model_set_ctrl(uint32_t value);
void rdo_model_set_next_exp(uint32_t value);
void rdo_model_set_codewords(uint32_t value);
void rdo_model_clear_flags(uint32_t mask);
void rdo_model_clear_counter(int offset);

/* Discriminator, bit exact: the state of a result with the current table, -1 without an entry */
int rdo_model_state(int kind, int qubit, int i, int q);

/* Readouts as the core receives them. Results arrive in qubit order from qubit 0; a readout
   ends with its finish (damaged for a framing error or a cut). A run of stray beats counts one
   framing error, and so does a flush: through the finish of the readout it cut, or through
   rdo_model_stray when it cut none. The model samples NEXT_EXP at a readout's begin when it
   opens an experiment. */
void rdo_model_readout_begin(int kind, int first);
void rdo_model_result(int i, int q);
void rdo_model_readout_end(int damaged);
void rdo_model_stray(void);

/* Expected outputs, oldest first; each returns 0 when none is waiting */
int rdo_model_feedback_pop(int *kind, int *group, int *codewords, int *mask);
int rdo_model_round_pop(uint32_t *beats, int *user); /* DPI: output bit [127:0], beat 0 in 31:0 */
int rdo_model_logical_pop(int *outcome, int *raw, int *basis, int *ok, int *experiment);

/* Decoder output beats as the block accepts them, ignored while CTRL.DECODER_EN is clear */
void rdo_model_decoder_beat(uint32_t data, int user, int last);

/* Register values that the model tracks: FLAGS, LOGICAL and the counters. STALL_CYCLES depends
   on timing, which the model does not have, so it reads 0. */
uint32_t rdo_model_register(int offset);

/* Self-tests of the model by name; prints each failure and returns their count */
int rdo_model_selftest(const char *name, int seed);

#ifdef __cplusplus
}
#endif

#endif
