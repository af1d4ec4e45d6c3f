/* Shared declarations between the reference model's own C files */
#ifndef UFD_MODEL_INT_H
#define UFD_MODEL_INT_H

#include <stdint.h>

#include "ufd_model.h"

#define UFD_DETECTORS 60
#define UFD_QUBITS 121
#define UFD_SIDE 11
#define UFD_WINDOW_LAYERS 22
#define UFD_COMMIT_LAYERS 11
#define UFD_LAYER_STRIDE 64
#define UFD_QUEUE_DEPTH 256
#define UFD_STEP_LIMIT 63
#define UFD_DETECTOR_MASK ((UINT64_C(1) << UFD_DETECTORS) - 1)

enum ufd_basis { UFD_BASIS_X = 0, UFD_BASIS_Z = 1 };

enum ufd_dir {
  UFD_DIR_NONE = 0,
  UFD_DIR_NW = 1,
  UFD_DIR_NE = 2,
  UFD_DIR_SW = 3,
  UFD_DIR_SE = 4,
  UFD_DIR_DOWN = 5,
  UFD_DIR_UP = 6
};

enum ufd_edge_class { UFD_CLASS_SPACE = 0, UFD_CLASS_TIME = 1, UFD_CLASS_BOUND = 2 };

/* Spatial neighbor entries besides a detector number */
#define UFD_NEIGHBOR_NONE (-1)
#define UFD_NEIGHBOR_BOUNDARY (-2)

struct ufd_lattice {
  int8_t row[2][UFD_DETECTORS];
  int8_t column[2][UFD_DETECTORS];
  int8_t neighbor[2][UFD_DETECTORS][4];
  int8_t qubit[2][UFD_DETECTORS][4];
  uint8_t logical[2][UFD_QUBITS];
  int8_t detector_at[2][UFD_SIDE + 1][UFD_SIDE + 1]; /* -1 where the corner holds none */
};

const struct ufd_lattice *ufd_lattice(void);
int ufd_opposite_dir(int dir);

/* Configuration as written to CTRL */
struct ufd_cfg {
  int weight_space;
  int weight_time;
  int weight_bound;
  int predecoder_en;
};

/* One basis decode over a graph of any height */
struct ufd_decode_params {
  int basis;
  int layers;
  int open_top;
  int weight[3]; /* effective weights by edge class */
  int predecoder;
  int queue_limit; /* 0 for unbounded */
  int step_limit;  /* 0 for none */
  int record_trace;
};

struct ufd_trace_event {
  int32_t kind;
  int32_t vertex;
  int32_t dir;
  int32_t arg;
};

struct ufd_edge_ref {
  int32_t vertex;
  int32_t dir;
};

enum ufd_abort_reason {
  UFD_ABORT_NONE = 0,
  UFD_ABORT_OVERFLOW = 1,
  UFD_ABORT_STEPS = 2,
  UFD_ABORT_STALLED = 3
};

struct ufd_decoder {
  struct ufd_decode_params params;
  int boundary;      /* index of B */
  int vertex_slots;  /* B + 1 */
  int allocated;     /* slots the arrays hold */

  uint8_t *defect;
  uint8_t *member;
  uint8_t *radius;
  uint8_t *parity;
  uint8_t *holds_boundary;
  uint8_t *rank;
  int32_t *parent;
  int32_t *growing;

  struct ufd_edge_ref *queue;
  int queue_count;
  int queue_allocated;

  struct ufd_edge_ref *forest;
  int forest_count;

  /* peeling workspace */
  int32_t *adjacency_start;
  int32_t *adjacency;
  int32_t *order;
  int32_t *tree_edge;
  uint8_t *visited;
  uint8_t *odd;
  uint8_t *correction_dirs; /* bit d set when edge (v, d) is in the correction, named from its lower end */

  int active_clusters;
  int steps;
  int abort_reason;
  int odd_trees; /* trees without B left odd, which growth must never leave */

  struct ufd_edge_ref *correction;
  int correction_count;

  struct ufd_trace_event *trace;
  int trace_count;
  int trace_allocated;
  int trace_overrun;
};

void ufd_decoder_free(struct ufd_decoder *decoder);
/* rows[t] holds the defects of layer t; returns 0 when growth ended, 1 on abort */
int ufd_decoder_run(struct ufd_decoder *decoder, const struct ufd_decode_params *params,
                    const uint64_t *rows);
/* Far end of edge (v, d), or -1 when it does not exist; the class goes to *edge_class */
int ufd_far_end(const struct ufd_decode_params *params, int boundary, int vertex, int dir,
                int *edge_class);
int ufd_effective_weight(int field);
void ufd_params_from_cfg(struct ufd_decode_params *params, const struct ufd_cfg *cfg);

/* Commit of one decoded basis into frame, flip and carry deltas */
struct ufd_commit {
  uint8_t frame[UFD_QUBITS];
  uint8_t flip[UFD_WINDOW_LAYERS];
  uint64_t carry;
};

void ufd_commit_corrections(const struct ufd_decoder *decoder, int normal_window,
                            struct ufd_commit *commit);

/* Current configuration of the model */
void ufd_model_get_cfg(struct ufd_cfg *cfg);

/* Window log of the block model, kept for the self-tests */
struct ufd_window_log {
  int experiment;
  int start;
  int layers;
  int normal;
  int rounds_stored; /* rounds of the experiment stored when the window was decoded */
  uint64_t carry_in[2];
  uint64_t carry_out[2];
  int aborted[2];
};

int ufd_block_window_count(void);
const struct ufd_window_log *ufd_block_window(int index);

/* Noise experiment internals for the self-tests */
int ufd_noise_rounds(void);
uint64_t ufd_noise_outcome(int basis, int round);
void ufd_noise_errors(int basis, uint8_t *errors); /* XOR of every data error, by qubit */
const struct ufd_decoder *ufd_global_decoder(void);


#endif
