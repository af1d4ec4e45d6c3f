/* Reference model of Ukiah-UFD, called from the testbench over DPI-C */
#ifndef UFD_MODEL_H
#define UFD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Vertices use the RTL's packed form: layer * 64 + detector, and B is 22 * 64 */
#define UFD_BOUNDARY_VERTEX 1408

/* Trace events of one basis decode, in the order the specification makes them happen */
enum ufd_trace_kind {
  UFD_TRACE_END = 0,
  UFD_TRACE_SEED = 1,       /* vertex */
  UFD_TRACE_MATCH = 2,      /* vertex, dir: predecoder fusion queued before step 1 */
  UFD_TRACE_STEP = 3,       /* arg: growth step number from 1 */
  UFD_TRACE_ATTACH = 4,     /* vertex: new vertex, dir: its tree direction, arg: attaching vertex */
  UFD_TRACE_QUEUE = 5,      /* vertex, dir: fusion queued by the scan */
  UFD_TRACE_UNION = 6,      /* vertex, dir: applied; arg bit 3 near parity, 2 near boundary,
                               1 far parity, 0 far boundary, all before the union */
  UFD_TRACE_DROP = 7,       /* vertex, dir: dropped in a drain */
  UFD_TRACE_ABORT = 8,      /* arg: 1 queue overflow, 2 step limit */
  UFD_TRACE_DONE = 9,       /* arg: growth steps run */
  UFD_TRACE_CORRECTION = 10 /* vertex, dir: correction edge, named from its lower end (B never names) */
};

/* Configuration: weight fields as written to CTRL (0 acts as 1) and the predecoder enable */
void ufd_model_set_cfg(int weight_space, int weight_time, int weight_bound, int predecoder_en);

/* Single-basis decode for unit tests: load the defect rows, then decode and read the trace */
void ufd_model_load_layer(int layer, const uint32_t *row_lo_hi); /* DPI: input bit [63:0] row */
int ufd_model_decode_basis(int basis, int layers, int open_top); /* 0 done, 1 aborted, -1 bad call */
int ufd_model_trace_next(int *kind, int *vertex, int *dir, int *arg); /* 0 once the trace is over */

/* Commit of the last single-basis decode: DPI output bit [120:0] frame, [21:0] flips, [59:0] carry.
   All zero after an abort, as the block commits nothing then */
void ufd_model_basis_commit(int normal_window, uint32_t *frame, uint32_t *flips, uint32_t *carry);

/* Transaction-level model of the whole block */
void ufd_model_reset(void);
void ufd_model_beat(int data, int last, int user); /* every accepted input beat, in order */
int ufd_model_out_pop(int *data, int *user, int *last); /* next expected output beat, 0 if none */
int ufd_model_out_count(void);

/* Seeded phenomenological noise; rounds include the final perfect round */
void ufd_noise_experiment(int seed, int rounds, double p, double q);
void ufd_noise_round(int round, uint32_t *beats); /* DPI: output bit [127:0] beats, beat 0 in bits 31:0 */
int ufd_noise_logical(int basis); /* parity of the data errors on the basis's logical support */

/* Global Union-Find decoder over the generated experiment: its predicted logical flip per basis */
int ufd_global_decode(int basis);

/* Self-tests of the model by name; prints each failure and returns their count */
int ufd_model_selftest(const char *name, int seed);

#ifdef __cplusplus
}
#endif

#endif
