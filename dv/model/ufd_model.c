/* Single-basis decode for unit tests and the transaction-level model of the whole block */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ufd_model_int.h"

#define MARK_FIRST 1
#define MARK_FINAL 2
#define EVENT_RING 64
#define WINDOW_LOG_DEPTH 4096

static const struct ufd_cfg reset_cfg = {2, 2, 2, 1};
static struct ufd_cfg model_cfg = {2, 2, 2, 1};

void ufd_model_set_cfg(int weight_space, int weight_time, int weight_bound, int predecoder_en) {
  model_cfg.weight_space = weight_space & 3;
  model_cfg.weight_time = weight_time & 3;
  model_cfg.weight_bound = weight_bound & 3;
  model_cfg.predecoder_en = predecoder_en & 1;
}

void ufd_model_get_cfg(struct ufd_cfg *cfg) {
  *cfg = model_cfg;
}

static void window_params(struct ufd_decode_params *params, const struct ufd_cfg *cfg, int basis,
                          int layers, int open_top) {
  memset(params, 0, sizeof(*params));
  params->basis = basis;
  params->layers = layers;
  params->open_top = open_top;
  params->queue_limit = UFD_QUEUE_DEPTH;
  params->step_limit = UFD_STEP_LIMIT;
  ufd_params_from_cfg(params, cfg);
}

/* Single-basis decode */

static uint64_t unit_rows[UFD_WINDOW_LAYERS];
static struct ufd_decoder unit_decoder;
static int unit_decoded;
static int unit_cursor;

void ufd_model_load_layer(int layer, const uint32_t *row_lo_hi) {
  if (layer < 0 || layer >= UFD_WINDOW_LAYERS) {
    fprintf(stderr, "ufd_model_load_layer: layer %d out of range\n", layer);
    return;
  }
  unit_rows[layer] = ((uint64_t)row_lo_hi[1] << 32 | row_lo_hi[0]) & UFD_DETECTOR_MASK;
}

int ufd_model_decode_basis(int basis, int layers, int open_top) {
  struct ufd_decode_params params;
  int result;

  unit_cursor = 0;
  unit_decoded = 0;
  if (layers < 1 || layers > UFD_WINDOW_LAYERS || basis < 0 || basis > 1) {
    fprintf(stderr, "ufd_model_decode_basis: basis %d with %d layers is not a window\n", basis,
            layers);
    return -1;
  }
  window_params(&params, &model_cfg, basis, layers, open_top != 0);
  params.record_trace = 1;
  result = ufd_decoder_run(&unit_decoder, &params, unit_rows);
  if (unit_decoder.trace_overrun) {
    fprintf(stderr, "ufd_model_decode_basis: trace buffer overrun\n");
    return -1;
  }
  unit_decoded = 1;
  return result;
}

int ufd_model_trace_next(int *kind, int *vertex, int *dir, int *arg) {
  const struct ufd_trace_event *event;

  if (!unit_decoded || unit_cursor >= unit_decoder.trace_count) {
    *kind = UFD_TRACE_END;
    *vertex = 0;
    *dir = 0;
    *arg = 0;
    return 0;
  }
  event = &unit_decoder.trace[unit_cursor++];
  *kind = event->kind;
  *vertex = event->vertex;
  *dir = event->dir;
  *arg = event->arg;
  return 1;
}

void ufd_model_basis_commit(int normal_window, uint32_t *frame, uint32_t *flips, uint32_t *carry) {
  struct ufd_commit commit;

  memset(frame, 0, 4 * sizeof(uint32_t));
  *flips = 0;
  carry[0] = 0;
  carry[1] = 0;
  if (!unit_decoded || unit_decoder.abort_reason != UFD_ABORT_NONE) {
    return;
  }
  ufd_commit_corrections(&unit_decoder, normal_window != 0, &commit);
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    frame[qubit / 32] |= (uint32_t)commit.frame[qubit] << (qubit % 32);
  }
  for (int layer = 0; layer < UFD_WINDOW_LAYERS; layer++) {
    *flips |= (uint32_t)commit.flip[layer] << layer;
  }
  carry[0] = (uint32_t)commit.carry;
  carry[1] = (uint32_t)(commit.carry >> 32);
}

/* Whole block */

struct output_beat {
  int32_t data;
  int8_t user;
  int8_t last;
};

struct experiment {
  int open;
  int index;
  int rounds;
  int normal_windows;
  uint64_t previous[2];
  uint64_t events[EVENT_RING][2];
  uint64_t carry[2];
  uint8_t frame[2][UFD_QUBITS];
  int framing;
  int sequence;
  int lost_final;
  int capacity;
};

static struct experiment current;
static int experiments_opened;

static int beat_index;
static uint32_t beat_data[4];
static int round_marks;
static int discarding;
static int discard_marks;

static struct output_beat *output;
static int output_head;
static int output_count;
static int output_allocated;

static struct ufd_decoder block_decoder;
static struct ufd_window_log window_log[WINDOW_LOG_DEPTH];
static int windows_logged;

static void push_output(uint32_t data, int user, int last) {
  struct output_beat *beat;

  if (output_count == output_allocated) {
    int grown = output_allocated ? 2 * output_allocated : 1024;
    struct output_beat *larger = calloc((size_t)grown, sizeof(*larger));
    if (larger == NULL) {
      abort();
    }
    for (int index = 0; index < output_count; index++) {
      larger[index] = output[(output_head + index) % output_allocated];
    }
    free(output);
    output = larger;
    output_head = 0;
    output_allocated = grown;
  }
  beat = &output[(output_head + output_count) % output_allocated];
  beat->data = (int32_t)data;
  beat->user = (int8_t)user;
  beat->last = (int8_t)last;
  output_count++;
}

int ufd_model_out_pop(int *data, int *user, int *last) {
  if (output_count == 0) {
    *data = 0;
    *user = 0;
    *last = 0;
    return 0;
  }
  *data = output[output_head].data;
  *user = output[output_head].user;
  *last = output[output_head].last;
  output_head = (output_head + 1) % output_allocated;
  output_count--;
  return 1;
}

int ufd_model_out_count(void) {
  return output_count;
}

int ufd_block_window_count(void) {
  return windows_logged;
}

const struct ufd_window_log *ufd_block_window(int index) {
  if (index < 0 || index >= windows_logged || index < windows_logged - WINDOW_LOG_DEPTH) {
    return NULL;
  }
  return &window_log[index % WINDOW_LOG_DEPTH];
}

static void decode_window(int start, int layers, int normal) {
  struct ufd_cfg cfg = model_cfg;
  struct ufd_window_log *log = &window_log[windows_logged % WINDOW_LOG_DEPTH];
  uint8_t flips[2][UFD_WINDOW_LAYERS];
  int error = 0;
  int commit_layers = normal ? UFD_COMMIT_LAYERS : layers;

  memset(log, 0, sizeof(*log));
  log->experiment = current.index;
  log->start = start;
  log->layers = layers;
  log->normal = normal;
  log->rounds_stored = current.rounds;

  /* the first window of an experiment starts from a clear carry */
  if (start == 0) {
    current.carry[UFD_BASIS_X] = 0;
    current.carry[UFD_BASIS_Z] = 0;
  }

  for (int basis = UFD_BASIS_X; basis <= UFD_BASIS_Z; basis++) {
    struct ufd_decode_params params;
    struct ufd_commit commit;
    uint64_t rows[UFD_WINDOW_LAYERS];

    for (int layer = 0; layer < layers; layer++) {
      rows[layer] = current.events[(start + layer) % EVENT_RING][basis];
    }
    rows[0] ^= current.carry[basis];
    log->carry_in[basis] = current.carry[basis];

    window_params(&params, &cfg, basis, layers, normal);
    memset(flips[basis], 0, sizeof(flips[basis]));
    if (ufd_decoder_run(&block_decoder, &params, rows) != 0) {
      current.carry[basis] = 0;
      current.capacity = 1;
      log->aborted[basis] = 1;
      error = 1;
      continue;
    }
    ufd_commit_corrections(&block_decoder, normal, &commit);
    for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
      current.frame[basis][qubit] ^= commit.frame[qubit];
    }
    memcpy(flips[basis], commit.flip, sizeof(flips[basis]));
    current.carry[basis] = commit.carry;
    log->carry_out[basis] = commit.carry;
  }
  windows_logged++;

  /* one record per committed round */
  for (int layer = 0; layer < commit_layers; layer++) {
    uint32_t record = (uint32_t)((start + layer) & 0xFFFF);
    record |= (uint32_t)flips[UFD_BASIS_X][layer] << 16;
    record |= (uint32_t)flips[UFD_BASIS_Z][layer] << 17;
    record |= (uint32_t)error << 18;
    push_output(record, 0, 0);
  }
}

static void send_trailer(void) {
  uint32_t status;

  for (int basis = UFD_BASIS_X; basis <= UFD_BASIS_Z; basis++) {
    for (int beat = 0; beat < 4; beat++) {
      uint32_t word = 0;
      for (int bit = 0; bit < 32; bit++) {
        int qubit = 32 * beat + bit;
        if (qubit < UFD_QUBITS && current.frame[basis][qubit]) {
          word |= UINT32_C(1) << bit;
        }
      }
      push_output(word, 1, 0);
    }
  }
  status = (uint32_t)(current.rounds & 0xFFFF);
  status |= (uint32_t)current.capacity << 16;
  status |= (uint32_t)current.framing << 17;
  status |= (uint32_t)current.sequence << 18;
  status |= (uint32_t)current.lost_final << 19;
  push_output(status, 1, 1);
}

static void open_experiment(int framing) {
  memset(&current, 0, sizeof(current));
  current.open = 1;
  current.index = experiments_opened++;
  current.framing = framing;
}

static void store_round(const uint64_t outcome[2], int final) {
  int round = current.rounds;

  for (int basis = UFD_BASIS_X; basis <= UFD_BASIS_Z; basis++) {
    current.events[round % EVENT_RING][basis] = outcome[basis] ^ current.previous[basis];
    current.previous[basis] = outcome[basis];
  }
  current.rounds++;

  if (final) {
    int start = UFD_COMMIT_LAYERS * current.normal_windows;
    decode_window(start, round - start + 1, 0);
    send_trailer();
    current.open = 0;
  } else if (round >= UFD_WINDOW_LAYERS - 1 &&
             (round - (UFD_WINDOW_LAYERS - 1)) % UFD_COMMIT_LAYERS == 0) {
    decode_window(round - (UFD_WINDOW_LAYERS - 1), UFD_WINDOW_LAYERS, 1);
    current.normal_windows++;
  }
}

/* A made-up final round repeats the previous outcomes, so its detection events are all 0 */
static void close_with_made_up_round(void) {
  uint64_t outcome[2];

  outcome[UFD_BASIS_X] = current.previous[UFD_BASIS_X];
  outcome[UFD_BASIS_Z] = current.previous[UFD_BASIS_Z];
  current.lost_final = 1;
  store_round(outcome, 1);
}

static void accept_round(int marks) {
  uint64_t outcome[2];

  outcome[UFD_BASIS_X] = ((uint64_t)(beat_data[1] & 0x0FFFFFFF) << 32) | beat_data[0];
  outcome[UFD_BASIS_Z] = ((uint64_t)(beat_data[3] & 0x0FFFFFFF) << 32) | beat_data[2];

  if (marks & MARK_FIRST) {
    if (current.open) {
      current.sequence = 1;
      close_with_made_up_round();
    }
    open_experiment(0);
  } else if (!current.open) {
    return;
  }
  store_round(outcome, (marks & MARK_FINAL) != 0);
}

/* Marks of a dropped round act when it is dropped, and those of discarded beats at the TLAST that
   ends the discard. Within each group the first mark acts before the final mark */
static void act_on_dropped_marks(int marks) {
  if (marks & MARK_FIRST) {
    if (current.open) {
      close_with_made_up_round();
    }
    open_experiment(1);
  }
  if ((marks & MARK_FINAL) && current.open) {
    close_with_made_up_round();
  }
}

static void framing_error(void) {
  if (current.open) {
    current.framing = 1;
  }
}

void ufd_model_beat(int data, int last, int user) {
  user &= 3;
  last &= 1;

  if (discarding) {
    discard_marks |= user;
    if (last) {
      discarding = 0;
      act_on_dropped_marks(discard_marks);
      discard_marks = 0;
    }
    return;
  }

  beat_data[beat_index] = (uint32_t)data;
  round_marks |= user;

  if (beat_index < 3 && last) {
    framing_error();
    act_on_dropped_marks(round_marks);
    beat_index = 0;
    round_marks = 0;
  } else if (beat_index == 3 && !last) {
    framing_error();
    act_on_dropped_marks(round_marks);
    beat_index = 0;
    round_marks = 0;
    discarding = 1;
    discard_marks = 0;
  } else if (beat_index == 3) {
    accept_round(round_marks);
    beat_index = 0;
    round_marks = 0;
  } else {
    beat_index++;
  }
}

void ufd_model_reset(void) {
  memset(&current, 0, sizeof(current));
  beat_index = 0;
  round_marks = 0;
  discarding = 0;
  discard_marks = 0;
  output_head = 0;
  output_count = 0;
  windows_logged = 0;
  model_cfg = reset_cfg;
}
