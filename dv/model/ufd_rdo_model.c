/* Transaction-level model of the readout block */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ufd_model_int.h"
#include "ufd_rdo_model_int.h"

#define COUNTER_BASE 0x40
#define COUNTERS 10
#define STALL_CYCLES_OFFSET 0x60
#define OFFSET_CTRL 0x04
#define OFFSET_NEXT_EXP 0x08
#define OFFSET_CODEWORDS 0x0C

#define CTRL_FEEDBACK_EN 0x1u
#define CTRL_LEAK_VALUE 0x2u
#define CTRL_DECODER_EN 0x4u
#define CTRL_MASK 0x7u
#define CTRL_RESET CTRL_DECODER_EN

#define FLAG_FRAMING 0x001u
#define FLAG_SEQUENCE 0x002u
#define FLAG_PAIRING 0x004u
#define FLAG_DECODER 0x008u
#define FLAG_LOGICAL 0x100u

#define RECORD_FLIP_X 16
#define RECORD_FLIP_Z 17
#define RECORD_ERROR 18
#define TRAILER_ERRORS 0xF0000u

static const uint32_t cal_word_mask[RDO_CAL_WORDS] = {0x0FFF0FFFu, 0x0FFFFFFFu, 0x0FFF0FFFu,
                                                      0xFFFFFFFFu};

/* Growable ring of fixed-size items */
struct queue {
  unsigned char *items;
  size_t item_size;
  int head;
  int count;
  int capacity;
};

struct feedback_beat {
  int kind;
  int group;
  int codewords;
  int mask;
};

struct round_beat {
  uint32_t beats[4];
  int user;
};

struct pair_entry {
  int basis;
  int has_parity;
  int parity;
  int rounds;
};

struct logical_result {
  int outcome;
  int raw;
  int basis;
  int ok;
  int experiment;
};

struct readout {
  int active;
  int kind;
  int marks;
  int results;
  uint8_t state[RDO_DATA_QUBITS];
  uint8_t feedback_enables[RDO_DATA_QUBITS];
  uint8_t outcome[RDO_DATA_QUBITS];
};

struct experiment {
  int open;
  int basis;
  int mode;
  int rounds;
  int untrusted;
  uint8_t outcome[RDO_MEASURE_QUBITS];
  uint8_t stabilizer[RDO_MEASURE_QUBITS];
};

static uint32_t cal_table[2][RDO_DATA_QUBITS][RDO_CAL_WORDS];

static uint32_t ctrl;
static uint32_t next_exp;
static uint32_t codewords;
static uint32_t flags;
static uint32_t counters[COUNTERS];
static uint32_t logical_register;
static int logical_number;

static struct readout readout;
static struct experiment experiment;

static int flip[2];
static int decoder_error;

static struct queue feedback_queue = {NULL, sizeof(struct feedback_beat), 0, 0, 0};
static struct queue round_queue = {NULL, sizeof(struct round_beat), 0, 0, 0};
static struct queue pair_queue = {NULL, sizeof(struct pair_entry), 0, 0, 0};
static struct queue logical_queue = {NULL, sizeof(struct logical_result), 0, 0, 0};

/* Queues */

static void *queue_slot(const struct queue *queue, int index) {
  return queue->items + (size_t)((queue->head + index) % queue->capacity) * queue->item_size;
}

static void queue_push(struct queue *queue, const void *item) {
  if (queue->count == queue->capacity) {
    int capacity = queue->capacity ? 2 * queue->capacity : 64;
    unsigned char *items = malloc((size_t)capacity * queue->item_size);
    if (items == NULL) {
      fprintf(stderr, "rdo model: out of memory\n");
      abort();
    }
    for (int index = 0; index < queue->count; index++) {
      memcpy(items + (size_t)index * queue->item_size, queue_slot(queue, index), queue->item_size);
    }
    free(queue->items);
    queue->items = items;
    queue->head = 0;
    queue->capacity = capacity;
  }
  memcpy(queue_slot(queue, queue->count), item, queue->item_size);
  queue->count++;
}

static int queue_pop(struct queue *queue, void *item) {
  if (queue->count == 0) {
    return 0;
  }
  memcpy(item, queue_slot(queue, 0), queue->item_size);
  queue->head = (queue->head + 1) % queue->capacity;
  queue->count--;
  return 1;
}

static void queue_clear(struct queue *queue) {
  queue->head = 0;
  queue->count = 0;
}

/* Registers and counters */

static int counter_index(int offset) {
  if (offset < COUNTER_BASE || offset >= COUNTER_BASE + 4 * COUNTERS || (offset & 3) != 0) {
    return -1;
  }
  return (offset - COUNTER_BASE) / 4;
}

static void count(int offset, uint32_t amount) {
  counters[counter_index(offset)] += amount;
}

static void raise_flag(uint32_t flag, int counter_offset) {
  flags |= flag;
  if (counter_offset != 0) {
    count(counter_offset, 1);
  }
}

static int qubits_of(int kind) {
  return kind == RDO_KIND_DATA ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;
}

static int entry_exists(int kind, int qubit) {
  return (kind == RDO_KIND_MEASURE || kind == RDO_KIND_DATA) && qubit >= 0 &&
         qubit < qubits_of(kind);
}

void rdo_model_reset(void) {
  ctrl = CTRL_RESET;
  next_exp = 0;
  codewords = 0;
  flags = 0;
  memset(counters, 0, sizeof(counters));
  logical_register = 0;
  logical_number = 0;
  memset(&readout, 0, sizeof(readout));
  memset(&experiment, 0, sizeof(experiment));
  flip[0] = 0;
  flip[1] = 0;
  decoder_error = 0;
  queue_clear(&feedback_queue);
  queue_clear(&round_queue);
  queue_clear(&pair_queue);
  queue_clear(&logical_queue);
}

void rdo_model_write_cal_word(int kind, int qubit, int word, uint32_t value) {
  if (!entry_exists(kind, qubit) || word < 0 || word >= RDO_CAL_WORDS) {
    return;
  }
  cal_table[kind][qubit][word] = value & cal_word_mask[word];
}

uint32_t rdo_model_read_cal_word(int kind, int qubit, int word) {
  if (!entry_exists(kind, qubit) || word < 0 || word >= RDO_CAL_WORDS) {
    return 0;
  }
  return cal_table[kind][qubit][word];
}

static void flush_owed_entries(void);

void rdo_model_set_ctrl(uint32_t value) {
  int decoder_was_enabled = (ctrl & CTRL_DECODER_EN) != 0;

  ctrl = value & CTRL_MASK;
  if (decoder_was_enabled && !(ctrl & CTRL_DECODER_EN)) {
    flush_owed_entries();
  }
}

void rdo_model_set_next_exp(uint32_t value) {
  next_exp = value & 0x3u;
}

void rdo_model_set_codewords(uint32_t value) {
  codewords = value & 0xFFFFFFu;
}

void rdo_model_clear_flags(uint32_t mask) {
  flags &= ~mask;
}

void rdo_model_clear_counter(int offset) {
  int index = counter_index(offset);
  if (index >= 0) {
    counters[index] = 0;
  }
}

uint32_t rdo_model_register(int offset) {
  int index = counter_index(offset);

  if (offset == STALL_CYCLES_OFFSET) {
    return 0;
  }
  if (index >= 0) {
    return counters[index];
  }
  switch (offset) {
    case OFFSET_CTRL:
      return ctrl;
    case OFFSET_NEXT_EXP:
      return next_exp;
    case OFFSET_CODEWORDS:
      return codewords;
    case RDO_REG_FLAGS:
      return flags;
    case RDO_REG_LOGICAL:
      return logical_register;
    default:
      return 0;
  }
}

/* Discriminator */

static int64_t sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  uint32_t field = value & ((sign << 1) - 1u);
  return (int64_t)(field ^ sign) - (int64_t)sign;
}

static int discriminate(const uint32_t *words, int i, int q) {
  int64_t a0 = sign_extend(words[0], 12);
  int64_t b0 = sign_extend(words[0] >> 16, 12);
  int64_t c0 = sign_extend(words[1], 28);
  int64_t a1 = sign_extend(words[2], 12);
  int64_t b1 = sign_extend(words[2] >> 16, 12);
  int64_t c1 = sign_extend(words[3], 28);
  int64_t sample_i = sign_extend((uint32_t)i, 16);
  int64_t sample_q = sign_extend((uint32_t)q, 16);
  int64_t f0 = a0 * sample_i + b0 * sample_q + c0;
  int64_t f1 = a1 * sample_i + b1 * sample_q + c1;

  if (((words[3] >> RDO_CAL_LEAK_EN_BIT) & 1u) && f1 >= 0) {
    return RDO_STATE_LEAKED;
  }
  return f0 >= 0 ? 1 : 0;
}

int rdo_model_state(int kind, int qubit, int i, int q) {
  if (!entry_exists(kind, qubit)) {
    return -1;
  }
  return discriminate(cal_table[kind][qubit], i, q);
}

/* Feedback and outcomes of one group, with CTRL and CODEWORDS as they are now */

static void finish_group(int group) {
  int feedback_enable = (ctrl & CTRL_FEEDBACK_EN) != 0;
  int leak_value = (ctrl & CTRL_LEAK_VALUE) != 0;
  struct feedback_beat beat = {readout.kind, group, 0, 0};

  for (int lane = 0; lane < RDO_LANES; lane++) {
    int qubit = RDO_LANES * group + lane;
    int state;
    int codeword;

    if (qubit >= readout.results) {
      continue;
    }
    state = readout.state[qubit];
    readout.outcome[qubit] = (uint8_t)(state == RDO_STATE_LEAKED ? leak_value : state == 1);
    codeword = (int)((codewords >> (4 * (3 * readout.kind + state))) & 0xFu);
    if (((readout.feedback_enables[qubit] >> state) & 1) && codeword != 0) {
      beat.codewords |= codeword << (4 * lane);
      beat.mask |= 1 << lane;
    }
  }

  if (feedback_enable) {
    queue_push(&feedback_queue, &beat);
    count(RDO_REG_CODEWORDS_SENT, (uint32_t)__builtin_popcount((unsigned)beat.mask));
  }
}

/* Experiments */

static void open_experiment(int untrusted) {
  memset(&experiment, 0, sizeof(experiment));
  experiment.open = 1;
  experiment.basis = (int)(next_exp & 1u);
  experiment.mode = (int)((next_exp >> 1) & 1u);
  experiment.untrusted = untrusted;
}

static void send_logical(int outcome, int raw, int basis, int ok) {
  struct logical_result result = {outcome, raw, basis, ok, logical_number};

  queue_push(&logical_queue, &result);
  logical_register = (uint32_t)result.outcome | (uint32_t)result.raw << 1 |
                     (uint32_t)result.basis << 2 | (uint32_t)result.ok << 3 |
                     (uint32_t)result.experiment << 16;
  logical_number = (logical_number + 1) & 0xFFFF;
  raise_flag(FLAG_LOGICAL, RDO_REG_LOGICAL_RESULTS);
}

/* Raw result of one entry, as sent without a decoder */
static void send_raw(const struct pair_entry *entry) {
  send_logical(entry->parity, entry->parity, entry->basis, entry->has_parity);
}

static void flush_owed_entries(void) {
  struct pair_entry entry;

  while (queue_pop(&pair_queue, &entry)) {
    send_raw(&entry);
  }
}

static void push_pair(int has_parity, int parity, int rounds) {
  struct pair_entry entry = {experiment.basis, has_parity, has_parity ? parity : 0,
                             rounds & 0xFFFF};

  if (ctrl & CTRL_DECODER_EN) {
    queue_push(&pair_queue, &entry);
  } else {
    send_raw(&entry);
  }
}

void rdo_model_readout_begin(int kind, int first) {
  if (readout.active) {
    fprintf(stderr, "rdo model: readout begun inside a readout, the open one ends damaged\n");
    rdo_model_readout_end(1);
  }

  memset(&readout, 0, sizeof(readout));
  readout.active = 1;
  readout.kind = kind ? RDO_KIND_DATA : RDO_KIND_MEASURE;
  count(RDO_REG_READOUTS, 1);

  if (!experiment.open) {
    if (!first) {
      raise_flag(FLAG_SEQUENCE, RDO_REG_SEQUENCE_ERRS);
    }
    open_experiment(!first);
    readout.marks = RDO_MARK_FIRST;
  } else if (first) {
    /* the decoder closes the old experiment with a made-up final round */
    raise_flag(FLAG_SEQUENCE, RDO_REG_SEQUENCE_ERRS);
    push_pair(0, 0, experiment.rounds + 1);
    open_experiment(0);
    readout.marks = RDO_MARK_FIRST;
  }
  if (readout.kind == RDO_KIND_DATA) {
    readout.marks |= RDO_MARK_FINAL;
  }
}

void rdo_model_result(int i, int q) {
  int qubit = readout.results;
  const uint32_t *words;
  int state;

  if (!readout.active || qubit >= qubits_of(readout.kind)) {
    fprintf(stderr, "rdo model: result outside a readout ignored\n");
    return;
  }
  words = cal_table[readout.kind][qubit];
  state = discriminate(words, i, q);
  readout.state[qubit] = (uint8_t)state;
  readout.feedback_enables[qubit] = (uint8_t)(words[3] >> RDO_CAL_FEEDBACK_EN_BIT);
  readout.results++;
  count(state == 0 ? RDO_REG_RESULTS_0 : state == 1 ? RDO_REG_RESULTS_1 : RDO_REG_RESULTS_LEAKED,
        1);

  if (readout.results % RDO_LANES == 0) {
    finish_group(qubit / RDO_LANES);
  }
}

static void measure_round(uint64_t *rows) {
  for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
    uint8_t *outcome = &experiment.outcome[qubit];
    uint8_t *stabilizer = &experiment.stabilizer[qubit];

    if (qubit < readout.results) {
      uint8_t value = readout.outcome[qubit];
      *stabilizer = experiment.mode ? (uint8_t)(value ^ *outcome) : value;
      *outcome = value;
    } else if (experiment.mode) {
      /* keep o(r) xor o(r-1) right for the next readout */
      *outcome = (uint8_t)(*outcome ^ *stabilizer);
    }
    if (*stabilizer) {
      rows[qubit / RDO_STABILIZERS] |= UINT64_C(1) << (qubit % RDO_STABILIZERS);
    }
  }
}

static void final_round(uint64_t *rows, int damaged, int *has_parity, int *parity) {
  const struct ufd_lattice *lattice = ufd_lattice();
  int basis = experiment.basis;

  for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
    int row = qubit / RDO_STABILIZERS;
    int detector = qubit % RDO_STABILIZERS;
    int value = experiment.stabilizer[qubit];

    if (row == basis) {
      int missing = 0;
      int sum = 0;
      for (int corner = 0; corner < 4; corner++) {
        int data = lattice->qubit[basis][detector][corner];
        if (data < 0) {
          continue;
        }
        if (data >= readout.results) {
          missing = 1;
        } else {
          sum ^= readout.outcome[data];
        }
      }
      if (!missing) {
        value = sum;
      }
    }
    experiment.stabilizer[qubit] = (uint8_t)value;
    if (value) {
      rows[row] |= UINT64_C(1) << detector;
    }
  }

  *parity = 0;
  for (int qubit = 0; qubit < readout.results; qubit++) {
    if (lattice->logical[basis][qubit]) {
      *parity ^= readout.outcome[qubit];
    }
  }
  *has_parity = !damaged && readout.results == RDO_DATA_QUBITS && !experiment.untrusted;
}

void rdo_model_readout_end(int damaged) {
  uint64_t rows[2] = {0, 0};
  struct round_beat round;

  if (!readout.active) {
    fprintf(stderr, "rdo model: readout end without a readout ignored\n");
    return;
  }
  if (readout.results % RDO_LANES != 0) {
    finish_group(readout.results / RDO_LANES);
  }
  if (damaged) {
    raise_flag(FLAG_FRAMING, RDO_REG_FRAMING_ERRS);
  }

  if (readout.kind == RDO_KIND_DATA) {
    int has_parity;
    int parity;
    final_round(rows, damaged, &has_parity, &parity);
    push_pair(has_parity, parity, experiment.rounds + 1);
    experiment.open = 0;
  } else {
    measure_round(rows);
    experiment.rounds = (experiment.rounds + 1) & 0xFFFF;
  }

  for (int row = 0; row < 2; row++) {
    round.beats[2 * row] = (uint32_t)rows[row];
    round.beats[2 * row + 1] = (uint32_t)(rows[row] >> 32);
  }
  round.user = readout.marks;
  if (ctrl & CTRL_DECODER_EN) {
    queue_push(&round_queue, &round);
  }
  readout.active = 0;
}

void rdo_model_stray(void) {
  raise_flag(FLAG_FRAMING, RDO_REG_FRAMING_ERRS);
}

/* Expected outputs */

int rdo_model_feedback_pop(int *kind, int *group, int *codewords_out, int *mask) {
  struct feedback_beat beat;
  if (!queue_pop(&feedback_queue, &beat)) {
    return 0;
  }
  *kind = beat.kind;
  *group = beat.group;
  *codewords_out = beat.codewords;
  *mask = beat.mask;
  return 1;
}

int rdo_model_round_pop(uint32_t *beats, int *user) {
  struct round_beat round;
  if (!queue_pop(&round_queue, &round)) {
    return 0;
  }
  memcpy(beats, round.beats, sizeof(round.beats));
  *user = round.user;
  return 1;
}

int rdo_model_logical_pop(int *outcome, int *raw, int *basis, int *ok, int *experiment_out) {
  struct logical_result result;
  if (!queue_pop(&logical_queue, &result)) {
    return 0;
  }
  *outcome = result.outcome;
  *raw = result.raw;
  *basis = result.basis;
  *ok = result.ok;
  *experiment_out = result.experiment;
  return 1;
}

/* Logical results */

static void close_logical(uint32_t trailer) {
  struct pair_entry entry = {0, 0, 0, 0};
  int found = queue_pop(&pair_queue, &entry);
  int matched = found && entry.rounds == (int)(trailer & 0xFFFFu);
  int trailer_error = (trailer & TRAILER_ERRORS) != 0;

  if (!matched) {
    raise_flag(FLAG_PAIRING, RDO_REG_PAIRING_ERRS);
  }
  if (trailer_error) {
    flags |= FLAG_DECODER;
  }

  send_logical(entry.parity ^ flip[entry.basis], entry.parity, entry.basis,
               matched && entry.has_parity && !decoder_error && !trailer_error);

  flip[0] = 0;
  flip[1] = 0;
  decoder_error = 0;
}

void rdo_model_decoder_beat(uint32_t data, int user, int last) {
  if (!(ctrl & CTRL_DECODER_EN)) {
    return;
  }
  if (!user) {
    flip[0] ^= (int)((data >> RECORD_FLIP_X) & 1u);
    flip[1] ^= (int)((data >> RECORD_FLIP_Z) & 1u);
    if ((data >> RECORD_ERROR) & 1u) {
      decoder_error = 1;
      flags |= FLAG_DECODER;
    }
  } else if (last) {
    close_logical(data);
  }
}

/* Pairing FIFO as the self-tests see it */

int rdo_model_pair_count(void) {
  return pair_queue.count;
}

int rdo_model_pair_peek(int index, int *basis, int *has_parity, int *parity, int *rounds) {
  const struct pair_entry *entry;
  if (index < 0 || index >= pair_queue.count) {
    return 0;
  }
  entry = queue_slot(&pair_queue, index);
  *basis = entry->basis;
  *has_parity = entry->has_parity;
  *parity = entry->parity;
  *rounds = entry->rounds;
  return 1;
}
