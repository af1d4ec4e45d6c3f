/* Self-tests of the reference model, run over DPI by the model's own testbench */
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "ufd_model_int.h"

#define BOUNDARY UFD_BOUNDARY_VERTEX
#define MAX_EVENTS 65536
#define MARK_FIRST 1
#define MARK_FINAL 2
#define REPORT_LIMIT 40

static const char *test_name;
static int failures;

static void check(int condition, int line, const char *format, ...) {
  va_list args;

  if (condition) {
    return;
  }
  failures++;
  if (failures <= REPORT_LIMIT) {
    printf("%s (line %d): ", test_name, line);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
  }
}

#define CHECK(condition, ...) check((condition), __LINE__, __VA_ARGS__)

static int abs_value(int value) {
  return value < 0 ? -value : value;
}

static int vertex_of(int layer, int detector) {
  return layer * UFD_LAYER_STRIDE + detector;
}

/* Test stimulus generator, kept apart from the noise generator */
static uint64_t random_state;

static uint64_t random_next(void) {
  uint64_t value = (random_state += UINT64_C(0x9E3779B97F4A7C15));
  value = (value ^ (value >> 30)) * UINT64_C(0xBF58476D1CE4E5B9);
  value = (value ^ (value >> 27)) * UINT64_C(0x94D049BB133111EB);
  return value ^ (value >> 31);
}

static int random_below(int limit) {
  return (int)(random_next() % (uint64_t)limit);
}

static int random_chance(double probability) {
  return (double)(random_next() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

/* Single-basis helpers */

static struct ufd_trace_event events[MAX_EVENTS];
static int event_count;

static void load_rows(const uint64_t *rows, int layers) {
  for (int layer = 0; layer < UFD_WINDOW_LAYERS; layer++) {
    uint64_t row = layer < layers ? rows[layer] : 0;
    uint32_t words[2] = {(uint32_t)row, (uint32_t)(row >> 32)};
    ufd_model_load_layer(layer, words);
  }
}

static int decode(int basis, const uint64_t *rows, int layers, int open_top) {
  int result;
  int kind;
  int vertex;
  int dir;
  int arg;

  load_rows(rows, layers);
  result = ufd_model_decode_basis(basis, layers, open_top);
  event_count = 0;
  while (ufd_model_trace_next(&kind, &vertex, &dir, &arg)) {
    if (event_count < MAX_EVENTS) {
      events[event_count].kind = kind;
      events[event_count].vertex = vertex;
      events[event_count].dir = dir;
      events[event_count].arg = arg;
      event_count++;
    }
  }
  return result;
}

static int count_events(int kind) {
  int count = 0;
  for (int index = 0; index < event_count; index++) {
    count += events[index].kind == kind;
  }
  return count;
}

static const struct ufd_trace_event *find_event(int kind, int occurrence) {
  for (int index = 0; index < event_count; index++) {
    if (events[index].kind == kind && occurrence-- == 0) {
      return &events[index];
    }
  }
  return NULL;
}

static int has_correction(int vertex, int dir) {
  for (int index = 0; index < event_count; index++) {
    if (events[index].kind == UFD_TRACE_CORRECTION && events[index].vertex == vertex &&
        events[index].dir == dir) {
      return 1;
    }
  }
  return 0;
}

static int steps_run(void) {
  const struct ufd_trace_event *done = find_event(UFD_TRACE_DONE, 0);
  return done == NULL ? -1 : done->arg;
}

/* Far end worked out from the corner geometry; -1 when there is no edge */
static int geometric_far_end(int basis, int layers, int open_top, int vertex, int dir) {
  static const int qubit_row[5] = {0, -1, -1, 0, 0};
  static const int qubit_column[5] = {0, -1, 0, -1, 0};
  static const int step_row[5] = {0, -1, -1, 1, 1};
  static const int step_column[5] = {0, -1, 1, -1, 1};
  const struct ufd_lattice *graph = ufd_lattice();
  int layer = vertex / UFD_LAYER_STRIDE;
  int detector = vertex % UFD_LAYER_STRIDE;
  int row = graph->row[basis][detector];
  int column = graph->column[basis][detector];

  if (dir == UFD_DIR_DOWN) {
    return layer > 0 ? vertex - UFD_LAYER_STRIDE : -1;
  }
  if (dir == UFD_DIR_UP) {
    if (layer + 1 < layers) {
      return vertex + UFD_LAYER_STRIDE;
    }
    return open_top ? BOUNDARY : -1;
  }
  if (dir < UFD_DIR_NW || dir > UFD_DIR_SE) {
    return -1;
  }
  {
    int qrow = row + qubit_row[dir];
    int qcolumn = column + qubit_column[dir];
    int frow = row + step_row[dir];
    int fcolumn = column + step_column[dir];
    if (qrow < 0 || qrow > 10 || qcolumn < 0 || qcolumn > 10) {
      return -1;
    }
    if (frow < 0 || frow > 11 || fcolumn < 0 || fcolumn > 11 ||
        graph->detector_at[basis][frow][fcolumn] < 0) {
      return BOUNDARY;
    }
    return vertex_of(layer, graph->detector_at[basis][frow][fcolumn]);
  }
}

static int spatial_qubit(int basis, int detector, int dir) {
  return ufd_lattice()->qubit[basis][detector][dir - UFD_DIR_NW];
}

/* Whole-block helpers */

struct beat {
  uint32_t data;
  int user;
  int last;
};

static struct beat beats_out[65536];
static int beats_out_count;

static void send_beat(uint32_t data, int last, int user) {
  ufd_model_beat((int)data, last, user);
}

static void send_round(uint64_t outcome_x, uint64_t outcome_z, int marks) {
  uint32_t words[4] = {(uint32_t)outcome_x, (uint32_t)(outcome_x >> 32), (uint32_t)outcome_z,
                       (uint32_t)(outcome_z >> 32)};
  int mark_beat = random_below(5);

  /* marks ride on one random beat or on all four, and the ignored bits carry noise */
  words[1] |= (uint32_t)random_below(16) << 28;
  words[3] |= (uint32_t)random_below(16) << 28;
  for (int beat = 0; beat < 4; beat++) {
    int user = (mark_beat == 4 || mark_beat == beat) ? marks : 0;
    send_beat(words[beat], beat == 3, user);
  }
}

static void collect_output(void) {
  int data;
  int user;
  int last;

  while (ufd_model_out_pop(&data, &user, &last)) {
    if (beats_out_count < (int)(sizeof(beats_out) / sizeof(beats_out[0]))) {
      beats_out[beats_out_count].data = (uint32_t)data;
      beats_out[beats_out_count].user = user;
      beats_out[beats_out_count].last = last;
      beats_out_count++;
    }
  }
}

struct trailer {
  uint8_t frame[2][UFD_QUBITS];
  int rounds;
  int capacity;
  int framing;
  int sequence;
  int lost_final;
};

/* Splits collected beats into experiments; returns the count, or -1 on a malformed stream */
struct experiment_output {
  int records;
  int first_round;
  uint32_t record[512];
  struct trailer trailer;
};

static struct experiment_output parsed[64];

static int parse_output(void) {
  int count = 0;
  int index = 0;

  while (index < beats_out_count && count < 64) {
    struct experiment_output *out = &parsed[count];
    memset(out, 0, sizeof(*out));
    while (index < beats_out_count && beats_out[index].user == 0) {
      if (beats_out[index].last) {
        return -1;
      }
      if (out->records < 512) {
        out->record[out->records] = beats_out[index].data;
      }
      out->records++;
      index++;
    }
    if (index + 9 > beats_out_count) {
      return -1;
    }
    for (int beat = 0; beat < 9; beat++) {
      if (beats_out[index + beat].user != 1 || beats_out[index + beat].last != (beat == 8)) {
        return -1;
      }
    }
    for (int basis = 0; basis < 2; basis++) {
      for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
        uint32_t word = beats_out[index + 4 * basis + qubit / 32].data;
        out->trailer.frame[basis][qubit] = (uint8_t)((word >> (qubit % 32)) & 1);
      }
      if (beats_out[index + 4 * basis + 3].data >> 25) {
        return -1;
      }
    }
    {
      uint32_t status = beats_out[index + 8].data;
      out->trailer.rounds = (int)(status & 0xFFFF);
      out->trailer.capacity = (int)((status >> 16) & 1);
      out->trailer.framing = (int)((status >> 17) & 1);
      out->trailer.sequence = (int)((status >> 18) & 1);
      out->trailer.lost_final = (int)((status >> 19) & 1);
      if (status >> 20) {
        return -1;
      }
    }
    index += 9;
    count++;
  }
  return index == beats_out_count ? count : -1;
}

static void start_block(void) {
  ufd_model_reset();
  beats_out_count = 0;
}

static uint64_t syndrome_of(int basis, const uint8_t *errors) {
  const struct ufd_lattice *graph = ufd_lattice();
  uint64_t syndrome = 0;

  for (int detector = 0; detector < UFD_DETECTORS; detector++) {
    int parity = 0;
    for (int corner = 0; corner < 4; corner++) {
      int qubit = graph->qubit[basis][detector][corner];
      if (qubit >= 0) {
        parity ^= errors[qubit];
      }
    }
    syndrome |= (uint64_t)parity << detector;
  }
  return syndrome;
}

static int logical_parity(int basis, const uint8_t *errors) {
  int parity = 0;
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    parity ^= errors[qubit] & ufd_lattice()->logical[basis][qubit];
  }
  return parity;
}

/* Sends a generated noise experiment as one experiment */
static void send_noise_experiment(int rounds) {
  for (int round = 0; round < rounds; round++) {
    int marks = (round == 0 ? MARK_FIRST : 0) | (round == rounds - 1 ? MARK_FINAL : 0);
    send_round(ufd_noise_outcome(UFD_BASIS_X, round), ufd_noise_outcome(UFD_BASIS_Z, round), marks);
  }
}

/* Lattice */

static void test_lattice(void) {
  const struct ufd_lattice *graph = ufd_lattice();

  for (int basis = 0; basis < 2; basis++) {
    int inner = 0;
    int outer = 0;
    int seen[UFD_QUBITS];

    memset(seen, 0, sizeof(seen));
    for (int detector = 0; detector < UFD_DETECTORS; detector++) {
      int row = graph->row[basis][detector];
      int column = graph->column[basis][detector];
      CHECK(((row + column) & 1) == basis, "basis %d detector %d at corner (%d, %d) has the wrong type",
            basis, detector, row, column);
      if (detector > 0) {
        int previous = 12 * graph->row[basis][detector - 1] + graph->column[basis][detector - 1];
        CHECK(12 * row + column > previous, "basis %d detector %d out of row-major order", basis,
              detector);
      }
      for (int corner = 0; corner < 4; corner++) {
        int neighbor = graph->neighbor[basis][detector][corner];
        int qubit = graph->qubit[basis][detector][corner];
        if (neighbor == UFD_NEIGHBOR_NONE) {
          CHECK(qubit < 0, "basis %d detector %d corner %d has a qubit but no edge", basis, detector,
                corner);
          continue;
        }
        seen[qubit]++;
        if (neighbor == UFD_NEIGHBOR_BOUNDARY) {
          int on_boundary = basis == UFD_BASIS_X ? (qubit % 11 == 0 || qubit % 11 == 10)
                                                 : (qubit < 11 || qubit >= 110);
          outer++;
          CHECK(on_boundary, "basis %d boundary edge on qubit %d", basis, qubit);
        } else {
          inner++;
          CHECK(graph->neighbor[basis][neighbor][3 - corner] == detector,
                "basis %d edge %d-%d is not symmetric", basis, detector, neighbor);
          CHECK(graph->qubit[basis][neighbor][3 - corner] == qubit,
                "basis %d edge %d-%d names two qubits", basis, detector, neighbor);
        }
      }
    }
    CHECK(inner == 2 * 99, "basis %d has %d spatial edge ends, expected 198", basis, inner);
    CHECK(outer == 22, "basis %d has %d boundary edges, expected 22", basis, outer);
    for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
      CHECK(seen[qubit] == 1 || seen[qubit] == 2, "basis %d qubit %d is on %d edge ends", basis,
            qubit, seen[qubit]);
    }
  }

  /* corners numbered by hand */
  CHECK(graph->row[UFD_BASIS_X][0] == 0 && graph->column[UFD_BASIS_X][0] == 2, "X 0 is not (0, 2)");
  CHECK(graph->row[UFD_BASIS_X][5] == 1 && graph->column[UFD_BASIS_X][5] == 1, "X 5 is not (1, 1)");
  CHECK(graph->row[UFD_BASIS_X][21] == 4 && graph->column[UFD_BASIS_X][21] == 4, "X 21 is not (4, 4)");
  CHECK(graph->row[UFD_BASIS_X][59] == 11 && graph->column[UFD_BASIS_X][59] == 9, "X 59 is not (11, 9)");
  CHECK(graph->row[UFD_BASIS_Z][0] == 1 && graph->column[UFD_BASIS_Z][0] == 0, "Z 0 is not (1, 0)");
  CHECK(graph->row[UFD_BASIS_Z][11] == 2 && graph->column[UFD_BASIS_Z][11] == 11, "Z 11 is not (2, 11)");
  CHECK(graph->row[UFD_BASIS_Z][59] == 10 && graph->column[UFD_BASIS_Z][59] == 11, "Z 59 is not (10, 11)");

  /* X 5 at (1, 1): B through qubits 0 and 11, X 0 to the NE through qubit 1, X 10 to the SE */
  CHECK(graph->neighbor[UFD_BASIS_X][5][0] == UFD_NEIGHBOR_BOUNDARY && graph->qubit[UFD_BASIS_X][5][0] == 0,
        "X 5 NW");
  CHECK(graph->neighbor[UFD_BASIS_X][5][1] == 0 && graph->qubit[UFD_BASIS_X][5][1] == 1, "X 5 NE");
  CHECK(graph->neighbor[UFD_BASIS_X][5][2] == UFD_NEIGHBOR_BOUNDARY && graph->qubit[UFD_BASIS_X][5][2] == 11,
        "X 5 SW");
  CHECK(graph->neighbor[UFD_BASIS_X][5][3] == 10 && graph->qubit[UFD_BASIS_X][5][3] == 12, "X 5 SE");
  /* X 0 at (0, 2): only the two southern qubits 1 and 2 */
  CHECK(graph->neighbor[UFD_BASIS_X][0][0] == UFD_NEIGHBOR_NONE && graph->neighbor[UFD_BASIS_X][0][1] == UFD_NEIGHBOR_NONE,
        "X 0 has northern edges");
  CHECK(graph->neighbor[UFD_BASIS_X][0][2] == 5 && graph->neighbor[UFD_BASIS_X][0][3] == 6, "X 0 southern edges");
  /* Z 0 at (1, 0): B through qubit 0 to the NE, Z 6 at (2, 1) through qubit 11 to the SE */
  CHECK(graph->neighbor[UFD_BASIS_Z][0][1] == UFD_NEIGHBOR_BOUNDARY && graph->qubit[UFD_BASIS_Z][0][1] == 0,
        "Z 0 NE");
  CHECK(graph->neighbor[UFD_BASIS_Z][0][3] == 6 && graph->qubit[UFD_BASIS_Z][0][3] == 11, "Z 0 SE");
  CHECK(graph->neighbor[UFD_BASIS_Z][0][0] == UFD_NEIGHBOR_NONE, "Z 0 NW");

  /* logical supports */
  CHECK(graph->logical[UFD_BASIS_X][0] && graph->logical[UFD_BASIS_X][110] && !graph->logical[UFD_BASIS_X][1],
        "X support is not column 0");
  CHECK(graph->logical[UFD_BASIS_Z][0] && graph->logical[UFD_BASIS_Z][10] && !graph->logical[UFD_BASIS_Z][11],
        "Z support is not row 0");
}

/* Step and queue limits, lowered through the internal decoder so that they can be reached */

static void test_limits(void) {
  struct ufd_decoder decoder;
  struct ufd_decode_params params;
  uint64_t rows[UFD_WINDOW_LAYERS];
  const struct ufd_trace_event *last;

  memset(&decoder, 0, sizeof(decoder));
  memset(&params, 0, sizeof(params));
  memset(rows, 0, sizeof(rows));
  params.basis = UFD_BASIS_X;
  params.layers = 1;
  params.weight[UFD_CLASS_SPACE] = 2;
  params.weight[UFD_CLASS_TIME] = 2;
  params.weight[UFD_CLASS_BOUND] = 2;
  params.queue_limit = UFD_QUEUE_DEPTH;
  params.record_trace = 1;

  /* two defects at distance two need two steps */
  rows[0] = (UINT64_C(1) << 21) | (UINT64_C(1) << 32);
  params.step_limit = 1;
  CHECK(ufd_decoder_run(&decoder, &params, rows) == 1, "no abort with a step limit of 1");
  last = &decoder.trace[decoder.trace_count - 1];
  CHECK(last->kind == UFD_TRACE_ABORT && last->arg == UFD_ABORT_STEPS && decoder.steps == 1,
        "step abort traced as kind %d arg %d", last->kind, last->arg);
  CHECK(decoder.correction_count == 0, "an aborted decode has corrections");
  params.step_limit = 2;
  CHECK(ufd_decoder_run(&decoder, &params, rows) == 0 && decoder.steps == 2, "step limit of 2");

  /* X 5 in step 2: NW to B is queued, NE attaches X 0, SW to B overflows a one-entry queue */
  rows[0] = UINT64_C(1) << 5;
  params.queue_limit = 1;
  CHECK(ufd_decoder_run(&decoder, &params, rows) == 1, "no overflow with one queue entry");
  CHECK(decoder.trace_count >= 3, "short trace");
  if (decoder.trace_count >= 3) {
    const struct ufd_trace_event *queued = &decoder.trace[decoder.trace_count - 3];
    const struct ufd_trace_event *attached = &decoder.trace[decoder.trace_count - 2];
    last = &decoder.trace[decoder.trace_count - 1];
    CHECK(queued->kind == UFD_TRACE_QUEUE && queued->vertex == 5 && queued->dir == UFD_DIR_NW,
          "NW fusion not queued");
    CHECK(attached->kind == UFD_TRACE_ATTACH && attached->vertex == 0 && attached->dir == UFD_DIR_SW &&
              attached->arg == 5,
          "X 0 not attached");
    CHECK(last->kind == UFD_TRACE_ABORT && last->arg == UFD_ABORT_OVERFLOW, "overflow traced");
  }
  ufd_decoder_free(&decoder);
}

/* Two defects at distance two */

static void test_distance_two(void) {
  uint64_t rows[UFD_WINDOW_LAYERS];
  int u = vertex_of(5, 21);  /* X (4, 4) */
  int w = vertex_of(5, 32);  /* X (6, 6) */
  int middle = vertex_of(5, 27); /* X (5, 5) */
  uint32_t frame[4];
  uint32_t flips;
  uint32_t carry[2];

  ufd_model_set_cfg(2, 2, 2, 1);
  memset(rows, 0, sizeof(rows));
  rows[5] = (UINT64_C(1) << 21) | (UINT64_C(1) << 32);

  CHECK(decode(UFD_BASIS_X, rows, 22, 1) == 0, "decode aborted");
  /* no pair (nothing at distance 1) and no boundary match (a defect at distance 2) */
  CHECK(count_events(UFD_TRACE_MATCH) == 0, "unexpected predecoder match");
  CHECK(count_events(UFD_TRACE_SEED) == 2, "seeds");
  CHECK(steps_run() == 2, "growth took %d steps, expected 2", steps_run());
  /* step 2: u attaches (5, 5) through SE, then w queues NW toward it */
  {
    const struct ufd_trace_event *queue = find_event(UFD_TRACE_QUEUE, 0);
    const struct ufd_trace_event *unite = find_event(UFD_TRACE_UNION, 0);
    int attached = 0;
    for (int index = 0; index < event_count; index++) {
      if (events[index].kind == UFD_TRACE_ATTACH && events[index].vertex == middle) {
        attached = events[index].dir == UFD_DIR_NW && events[index].arg == u;
      }
    }
    CHECK(attached, "(5, 27) not attached by u through its NW tree edge");
    CHECK(queue != NULL && queue->vertex == w && queue->dir == UFD_DIR_NW, "w's fusion not queued NW");
    CHECK(unite != NULL && unite->vertex == w && unite->dir == UFD_DIR_NW && unite->arg == 0xA,
          "union of the two odd clusters");
    CHECK(count_events(UFD_TRACE_UNION) == 1, "%d unions", count_events(UFD_TRACE_UNION));
  }
  CHECK(count_events(UFD_TRACE_CORRECTION) == 2, "%d correction edges", count_events(UFD_TRACE_CORRECTION));
  CHECK(has_correction(u, UFD_DIR_SE) && has_correction(middle, UFD_DIR_SE), "correction edges");

  /* qubits 48 and 60, neither on column 0, in round 5 */
  ufd_model_basis_commit(1, frame, &flips, carry);
  CHECK(frame[1] == ((UINT32_C(1) << 16) | (UINT32_C(1) << 28)) && frame[0] == 0 && frame[2] == 0 &&
            frame[3] == 0,
        "frame words %08x %08x %08x %08x", frame[0], frame[1], frame[2], frame[3]);
  CHECK(flips == 0 && carry[0] == 0 && carry[1] == 0, "flips %x carry %x", flips, carry[0]);

  /* same pair in one closed layer, predecoder off */
  ufd_model_set_cfg(2, 2, 2, 0);
  memset(rows, 0, sizeof(rows));
  rows[0] = (UINT64_C(1) << 21) | (UINT64_C(1) << 32);
  CHECK(decode(UFD_BASIS_X, rows, 1, 0) == 0, "decode aborted");
  CHECK(steps_run() == 2, "closed layer took %d steps", steps_run());
  ufd_model_basis_commit(0, frame, &flips, carry);
  CHECK(frame[1] == ((UINT32_C(1) << 16) | (UINT32_C(1) << 28)) && frame[0] == 0 && frame[2] == 0 &&
            frame[3] == 0,
        "closed layer frame");
}

/* A lone defect beside the boundary */

static void test_boundary_lone(void) {
  uint64_t rows[UFD_WINDOW_LAYERS];
  int vertex = vertex_of(3, 5); /* X (1, 1): B through NW (qubit 0) and SW (qubit 11) */
  uint32_t frame[4];
  uint32_t flips;
  uint32_t carry[2];

  memset(rows, 0, sizeof(rows));
  rows[3] = UINT64_C(1) << 5;

  /* predecoder: boundary match on the lowest-coded edge to B */
  ufd_model_set_cfg(2, 2, 3, 1);
  CHECK(decode(UFD_BASIS_X, rows, 22, 1) == 0, "decode aborted");
  CHECK(count_events(UFD_TRACE_MATCH) == 1, "matches");
  {
    const struct ufd_trace_event *match = find_event(UFD_TRACE_MATCH, 0);
    const struct ufd_trace_event *unite = find_event(UFD_TRACE_UNION, 0);
    CHECK(match != NULL && match->vertex == vertex && match->dir == UFD_DIR_NW, "match edge");
    CHECK(unite != NULL && unite->vertex == vertex && unite->dir == UFD_DIR_NW && unite->arg == 0x9,
          "union with B");
    CHECK(count_events(UFD_TRACE_STEP) == 0 && steps_run() == 0, "growth ran after the match");
  }
  CHECK(count_events(UFD_TRACE_CORRECTION) == 1 && has_correction(vertex, UFD_DIR_NW), "correction");
  ufd_model_basis_commit(1, frame, &flips, carry);
  CHECK(frame[0] == 1 && frame[1] == 0 && frame[2] == 0 && frame[3] == 0, "frame %08x", frame[0]);
  CHECK(flips == (UINT32_C(1) << 3), "flip of round 3: %x", flips);

  /* without the predecoder: both edges to B are queued in step 2, the second one drops */
  ufd_model_set_cfg(2, 2, 2, 0);
  CHECK(decode(UFD_BASIS_X, rows, 22, 1) == 0, "decode aborted");
  CHECK(steps_run() == 2, "%d steps", steps_run());
  {
    const struct ufd_trace_event *first = find_event(UFD_TRACE_QUEUE, 0);
    const struct ufd_trace_event *second = find_event(UFD_TRACE_QUEUE, 1);
    const struct ufd_trace_event *dropped = find_event(UFD_TRACE_DROP, 0);
    CHECK(count_events(UFD_TRACE_QUEUE) == 2, "queued %d", count_events(UFD_TRACE_QUEUE));
    CHECK(first && first->vertex == vertex && first->dir == UFD_DIR_NW, "first fusion");
    CHECK(second && second->vertex == vertex && second->dir == UFD_DIR_SW, "second fusion");
    CHECK(dropped && dropped->vertex == vertex && dropped->dir == UFD_DIR_SW, "dropped fusion");
    CHECK(count_events(UFD_TRACE_ATTACH) == 4, "attaches %d", count_events(UFD_TRACE_ATTACH));
  }
  CHECK(count_events(UFD_TRACE_CORRECTION) == 1 && has_correction(vertex, UFD_DIR_NW), "correction");

  /* boundary weight 3 and time weight 1: the UP edge to layer 4 is grown first, in step 1 */
  ufd_model_set_cfg(2, 1, 3, 0);
  rows[3] = 0;
  rows[21] = UINT64_C(1) << 5;
  CHECK(decode(UFD_BASIS_X, rows, 22, 1) == 0, "decode aborted");
  CHECK(steps_run() == 1, "future edge after %d steps", steps_run());
  CHECK(count_events(UFD_TRACE_CORRECTION) == 1 && has_correction(vertex_of(21, 5), UFD_DIR_UP),
        "future edge correction");
  ufd_model_basis_commit(1, frame, &flips, carry);
  CHECK(frame[0] == 0 && flips == 0 && carry[0] == 0, "future edge committed");
}

/* A measurement error: two defects one layer apart */

static void test_timelike_pair(void) {
  uint64_t rows[UFD_WINDOW_LAYERS];
  int lower = vertex_of(6, 40);
  int upper = vertex_of(7, 40);
  uint32_t frame[4];
  uint32_t flips;
  uint32_t carry[2];

  memset(rows, 0, sizeof(rows));
  rows[6] = UINT64_C(1) << 40;
  rows[7] = UINT64_C(1) << 40;

  /* predecoder off: the upper defect reaches the lower one in step 1 (1 + 1 >= 2) */
  ufd_model_set_cfg(2, 2, 2, 0);
  CHECK(decode(UFD_BASIS_Z, rows, 22, 1) == 0, "decode aborted");
  CHECK(steps_run() == 1, "%d steps", steps_run());
  CHECK(count_events(UFD_TRACE_ATTACH) == 0, "attaches in step 1");
  {
    const struct ufd_trace_event *queue = find_event(UFD_TRACE_QUEUE, 0);
    const struct ufd_trace_event *unite = find_event(UFD_TRACE_UNION, 0);
    CHECK(count_events(UFD_TRACE_QUEUE) == 1, "queued %d", count_events(UFD_TRACE_QUEUE));
    CHECK(queue && queue->vertex == upper && queue->dir == UFD_DIR_DOWN, "fusion");
    CHECK(unite && unite->vertex == upper && unite->dir == UFD_DIR_DOWN && unite->arg == 0xA, "union");
  }
  CHECK(count_events(UFD_TRACE_CORRECTION) == 1 && has_correction(lower, UFD_DIR_UP), "correction");
  ufd_model_basis_commit(1, frame, &flips, carry);
  CHECK((frame[0] | frame[1] | frame[2] | frame[3]) == 0 && flips == 0 && carry[0] == 0 && carry[1] == 0,
        "timelike edge committed");

  /* a W_TIME field of 0 grows like 1: both ends queue the edge on their first visit */
  ufd_model_set_cfg(2, 0, 2, 0);
  CHECK(decode(UFD_BASIS_Z, rows, 22, 1) == 0, "decode aborted");
  CHECK(steps_run() == 1, "%d steps with W_TIME 0", steps_run());
  {
    const struct ufd_trace_event *first = find_event(UFD_TRACE_QUEUE, 0);
    const struct ufd_trace_event *second = find_event(UFD_TRACE_QUEUE, 1);
    const struct ufd_trace_event *dropped = find_event(UFD_TRACE_DROP, 0);
    CHECK(count_events(UFD_TRACE_QUEUE) == 2, "queued %d with W_TIME 0", count_events(UFD_TRACE_QUEUE));
    CHECK(first && first->vertex == lower && first->dir == UFD_DIR_UP, "first fusion with W_TIME 0");
    CHECK(second && second->vertex == upper && second->dir == UFD_DIR_DOWN, "second fusion with W_TIME 0");
    CHECK(dropped && dropped->vertex == upper, "second fusion not dropped");
    /* the neighbors one layer out are attached in the same step */
    CHECK(count_events(UFD_TRACE_ATTACH) == 2, "attaches %d with W_TIME 0", count_events(UFD_TRACE_ATTACH));
  }

  /* predecoder on: pair match named from the lower end, both radii at W_min - 1 = 1 */
  ufd_model_set_cfg(2, 3, 2, 1);
  CHECK(decode(UFD_BASIS_Z, rows, 22, 1) == 0, "decode aborted");
  CHECK(count_events(UFD_TRACE_MATCH) == 1, "matches");
  {
    const struct ufd_trace_event *match = find_event(UFD_TRACE_MATCH, 0);
    CHECK(match && match->vertex == lower && match->dir == UFD_DIR_UP, "match edge");
  }
  CHECK(steps_run() == 0, "growth ran");
  CHECK(has_correction(lower, UFD_DIR_UP), "correction");

  /* across layers 10 and 11 the same pair becomes the carry */
  memset(rows, 0, sizeof(rows));
  rows[10] = UINT64_C(1) << 40;
  rows[11] = UINT64_C(1) << 40;
  CHECK(decode(UFD_BASIS_Z, rows, 22, 1) == 0, "decode aborted");
  ufd_model_basis_commit(1, frame, &flips, carry);
  CHECK(carry[0] == 0 && carry[1] == (UINT32_C(1) << 8), "carry %08x %08x", carry[1], carry[0]);
  CHECK((frame[0] | frame[1] | frame[2] | frame[3]) == 0 && flips == 0, "frame");
  /* a last window drops it */
  CHECK(decode(UFD_BASIS_Z, rows, 22, 0) == 0, "decode aborted");
  ufd_model_basis_commit(0, frame, &flips, carry);
  CHECK(carry[0] == 0 && carry[1] == 0, "last window carry");
}

/* A matched pair that a growing cluster reaches, beside the left boundary */

static void test_pair_revival(void) {
  uint64_t rows[UFD_WINDOW_LAYERS];
  int grower = vertex_of(0, 16); /* X (3, 3) */
  int lower = vertex_of(0, 25);  /* X (5, 1), B through NW and SW */
  int upper = vertex_of(0, 30);  /* X (6, 2) */
  int between = vertex_of(0, 20); /* X (4, 2) */
  uint32_t frame[4];
  uint32_t flips;
  uint32_t carry[2];

  /*
   * 25 and 30 form a pair that starts at radius 1, and 16 is two edges from 25. 16 attaches 20
   * in step 2. In step 3, the first visit of 20 meets 1 + 1 >= 2 toward 25 and queues that
   * fusion, which revives the pair. In step 4, 25 is visited with r_old = 1 and examines its NW
   * and SW edges to B (2 + 0 >= 2, 1 + 0 < 2), so the union with B ends growth.
   */
  ufd_model_set_cfg(2, 2, 2, 1);
  memset(rows, 0, sizeof(rows));
  rows[0] = (UINT64_C(1) << 16) | (UINT64_C(1) << 25) | (UINT64_C(1) << 30);
  CHECK(decode(UFD_BASIS_X, rows, 1, 0) == 0, "decode aborted");
  CHECK(count_events(UFD_TRACE_SEED) == 3 && find_event(UFD_TRACE_SEED, 0)->vertex == grower &&
            find_event(UFD_TRACE_SEED, 1)->vertex == lower && find_event(UFD_TRACE_SEED, 2)->vertex == upper,
        "seeds");
  {
    const struct ufd_trace_event *match = find_event(UFD_TRACE_MATCH, 0);
    const struct ufd_trace_event *revive = find_event(UFD_TRACE_UNION, 1);
    const struct ufd_trace_event *boundary = find_event(UFD_TRACE_UNION, 2);
    const struct ufd_trace_event *second = find_event(UFD_TRACE_QUEUE, 2);
    CHECK(count_events(UFD_TRACE_MATCH) == 1 && match->vertex == lower && match->dir == UFD_DIR_SE,
          "pair match");
    CHECK(steps_run() == 4, "growth ended after %d steps, expected 4", steps_run());
    CHECK(count_events(UFD_TRACE_UNION) == 3 && count_events(UFD_TRACE_QUEUE) == 3, "%d unions, %d queued",
          count_events(UFD_TRACE_UNION), count_events(UFD_TRACE_QUEUE));
    CHECK(revive && revive->vertex == between && revive->dir == UFD_DIR_SW && revive->arg == 0x8,
          "odd cluster joins the pair");
    CHECK(boundary && boundary->vertex == lower && boundary->dir == UFD_DIR_NW && boundary->arg == 0x9,
          "pair end reaches B through NW");
    CHECK(second && second->vertex == lower && second->dir == UFD_DIR_SW && count_events(UFD_TRACE_DROP) == 1,
          "SW edge to B queued and dropped");
  }
  CHECK(count_events(UFD_TRACE_CORRECTION) == 4 && has_correction(grower, UFD_DIR_SW) &&
            has_correction(between, UFD_DIR_SW) && has_correction(lower, UFD_DIR_SE) &&
            has_correction(lower, UFD_DIR_NW),
        "correction");

  /* qubits 35, 44, 45 and 56, with 44 on column 0 */
  ufd_model_basis_commit(0, frame, &flips, carry);
  CHECK(frame[0] == 0 &&
            frame[1] == ((UINT32_C(1) << 3) | (UINT32_C(1) << 12) | (UINT32_C(1) << 13) | (UINT32_C(1) << 24)) &&
            frame[2] == 0 && frame[3] == 0,
        "frame words %08x %08x %08x %08x", frame[0], frame[1], frame[2], frame[3]);
  CHECK(flips == 1 && carry[0] == 0 && carry[1] == 0, "flips %x carry %x", flips, carry[0]);
}

/* The five-error chain of the predecoder section */

static void test_five_chain(void) {
  uint64_t rows[UFD_WINDOW_LAYERS];
  int left = vertex_of(0, 25);  /* X (5, 1), B through NW and SW */
  int right = vertex_of(0, 22); /* X (4, 6) */
  static const int chain[5] = {45, 46, 47, 48, 49};
  uint8_t errors[UFD_QUBITS];

  ufd_model_set_cfg(2, 2, 2, 1);
  memset(rows, 0, sizeof(rows));
  rows[0] = (UINT64_C(1) << 25) | (UINT64_C(1) << 22);
  CHECK(decode(UFD_BASIS_X, rows, 1, 0) == 0, "decode aborted");
  CHECK(count_events(UFD_TRACE_SEED) == 2 && find_event(UFD_TRACE_SEED, 0)->vertex == right &&
            find_event(UFD_TRACE_SEED, 1)->vertex == left,
        "seeds");
  {
    const struct ufd_trace_event *match = find_event(UFD_TRACE_MATCH, 0);
    const struct ufd_trace_event *unite = find_event(UFD_TRACE_UNION, 1);
    CHECK(count_events(UFD_TRACE_MATCH) == 1 && match->vertex == left && match->dir == UFD_DIR_NW,
          "left defect not matched to B");
    /* the right cluster reaches the matched one at step 9, before B at step 10 */
    CHECK(steps_run() == 9, "growth ended after %d steps, expected 9", steps_run());
    CHECK(unite && unite->arg == 0xB, "last union joins an odd cluster to the matched one: %x",
          unite ? unite->arg : -1);
  }

  /* the correction closes the chain without touching column 0 */
  memset(errors, 0, sizeof(errors));
  for (int index = 0; index < 5; index++) {
    errors[chain[index]] = 1;
  }
  for (int index = 0; index < event_count; index++) {
    if (events[index].kind == UFD_TRACE_CORRECTION) {
      CHECK(events[index].dir <= UFD_DIR_SE, "timelike correction in one layer");
      errors[spatial_qubit(UFD_BASIS_X, events[index].vertex % 64, events[index].dir)] ^= 1;
    }
  }
  CHECK(syndrome_of(UFD_BASIS_X, errors) == 0, "correction does not close the chain");
  CHECK(logical_parity(UFD_BASIS_X, errors) == 0, "logical flip");

  /* through the block: Z errors before round 0 of a 22-round experiment */
  start_block();
  {
    uint64_t outcome_x = (UINT64_C(1) << 25) | (UINT64_C(1) << 22);
    int flip = 0;
    for (int round = 0; round < 22; round++) {
      send_round(outcome_x, 0, (round == 0 ? MARK_FIRST : 0) | (round == 21 ? MARK_FINAL : 0));
    }
    collect_output();
    CHECK(parse_output() == 1, "one experiment expected");
    CHECK(parsed[0].records == 22, "%d records", parsed[0].records);
    for (int record = 0; record < parsed[0].records && record < 512; record++) {
      flip ^= (int)((parsed[0].record[record] >> 16) & 1);
    }
    CHECK(flip == 0, "records flip the X logical");
    memset(errors, 0, sizeof(errors));
    for (int index = 0; index < 5; index++) {
      errors[chain[index]] = 1;
    }
    for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
      errors[qubit] ^= parsed[0].trailer.frame[UFD_BASIS_X][qubit];
    }
    CHECK(syndrome_of(UFD_BASIS_X, errors) == 0 && logical_parity(UFD_BASIS_X, errors) == 0,
          "frame does not undo the chain");
  }
}

/* Random windows against the rules the trace must obey */

struct replay {
  int32_t parent[BOUNDARY + 1];
  uint8_t parity[BOUNDARY + 1];
  uint8_t boundary[BOUNDARY + 1];
  uint8_t member[BOUNDARY + 1];
  uint8_t defect[BOUNDARY + 1];
  uint8_t forest[BOUNDARY + 1];
  uint8_t correction[BOUNDARY + 1];
};

static struct replay replay;

static int replay_find(int vertex) {
  while (replay.parent[vertex] != vertex) {
    vertex = replay.parent[vertex];
  }
  return vertex;
}

static void replay_join(int child_root, int root) {
  replay.parent[child_root] = root;
  replay.parity[root] ^= replay.parity[child_root];
  replay.boundary[root] |= replay.boundary[child_root];
}

/* Edge key named from its lower end, as CORRECTION events are */
static void edge_key(int vertex, int dir, int far, int *key_vertex, int *key_dir) {
  if (far != BOUNDARY && far < vertex) {
    *key_vertex = far;
    *key_dir = ufd_opposite_dir(dir);
  } else {
    *key_vertex = vertex;
    *key_dir = dir;
  }
}

struct window_stats {
  int decodes;
  int most_steps;
  int aborts_overflow;
  int aborts_steps;
  int matches;
  int corrections;
};

static void check_window(int basis, int layers, int open_top, const uint64_t *rows,
                         const struct ufd_cfg *cfg, struct window_stats *stats) {
  int result;
  int index = 0;
  int expected_step = 0;
  int aborted = 0;
  int pending = 0;
  int context_failures = failures;

  ufd_model_set_cfg(cfg->weight_space, cfg->weight_time, cfg->weight_bound, cfg->predecoder_en);
  result = decode(basis, rows, layers, open_top);
  stats->decodes++;
  CHECK(event_count < MAX_EVENTS, "trace longer than %d events", MAX_EVENTS);

  memset(&replay, 0, sizeof(replay));
  for (int vertex = 0; vertex <= BOUNDARY; vertex++) {
    replay.parent[vertex] = vertex;
  }
  replay.boundary[BOUNDARY] = 1;

  /* seeds in ascending order, exactly the defects */
  {
    int previous = -1;
    for (int layer = 0; layer < layers; layer++) {
      for (int detector = 0; detector < UFD_DETECTORS; detector++) {
        if ((rows[layer] >> detector) & 1) {
          replay.defect[vertex_of(layer, detector)] = 1;
        }
      }
    }
    for (int vertex = 0; vertex < BOUNDARY; vertex++) {
      if (!replay.defect[vertex]) {
        continue;
      }
      CHECK(index < event_count && events[index].kind == UFD_TRACE_SEED &&
                events[index].vertex == vertex && vertex > previous,
            "seed %d missing or out of order", vertex);
      previous = vertex;
      replay.member[vertex] = 1;
      replay.parity[vertex] = 1;
      index++;
    }
  }

  /* predecoder matches recomputed from the defect set */
  {
    int expected[BOUNDARY];
    int expected_dir[BOUNDARY];
    int expected_count = 0;
    int seen = 0;

    if (cfg->predecoder_en) {
      for (int vertex = 0; vertex < BOUNDARY; vertex++) {
        int near_count = 0;
        int near_dir = 0;
        int near = -1;
        int within_two = 0;
        int boundary_dir = 0;
        if (!replay.defect[vertex]) {
          continue;
        }
        for (int dir = 1; dir <= 6; dir++) {
          int far = geometric_far_end(basis, layers, open_top, vertex, dir);
          if (far == BOUNDARY && boundary_dir == 0) {
            boundary_dir = dir;
          }
          if (far < 0 || far == BOUNDARY) {
            continue;
          }
          if (replay.defect[far]) {
            near_count++;
            near_dir = dir;
            near = far;
          }
          for (int second = 1; second <= 6; second++) {
            int next = geometric_far_end(basis, layers, open_top, far, second);
            if (next >= 0 && next != BOUNDARY && next != vertex && replay.defect[next]) {
              within_two = 1;
            }
          }
        }
        if (near_count == 1 && near > vertex) {
          int back = 0;
          for (int dir = 1; dir <= 6; dir++) {
            int far = geometric_far_end(basis, layers, open_top, near, dir);
            back += far >= 0 && far != BOUNDARY && replay.defect[far];
          }
          if (back == 1) {
            expected[expected_count] = vertex;
            expected_dir[expected_count++] = near_dir;
          }
        } else if (near_count == 0 && !within_two && boundary_dir != 0) {
          expected[expected_count] = vertex;
          expected_dir[expected_count++] = boundary_dir;
        }
      }
    }
    while (index < event_count && events[index].kind == UFD_TRACE_MATCH) {
      CHECK(seen < expected_count && events[index].vertex == expected[seen] &&
                events[index].dir == expected_dir[seen],
            "match %d is (%d, %d)", seen, events[index].vertex, events[index].dir);
      seen++;
      pending++;
      index++;
    }
    stats->matches += seen;
    if (index < event_count && events[index].kind == UFD_TRACE_ABORT) {
      CHECK(seen == UFD_QUEUE_DEPTH && events[index].arg == UFD_ABORT_OVERFLOW && expected_count > seen,
            "match overflow after %d of %d", seen, expected_count);
    } else {
      CHECK(seen == expected_count, "%d matches, expected %d", seen, expected_count);
    }
  }

  /* steps: scans then drains */
  while (index < event_count && !aborted) {
    const struct ufd_trace_event *event = &events[index++];
    int far;
    int near_root;
    int far_root;
    int key_vertex;
    int key_dir;

    switch (event->kind) {
      case UFD_TRACE_STEP:
        CHECK(pending == 0, "step %d starts with %d fusions undrained", event->arg, pending);
        expected_step++;
        CHECK(event->arg == expected_step && expected_step <= UFD_STEP_LIMIT, "step %d", event->arg);
        break;
      case UFD_TRACE_ATTACH:
        far = geometric_far_end(basis, layers, open_top, event->vertex, event->dir);
        CHECK(expected_step > 0 && far == event->arg && far != BOUNDARY, "attach %d from %d",
              event->vertex, event->arg);
        CHECK(!replay.member[event->vertex] && far >= 0 && replay.member[far],
              "attach of %d by %d", event->vertex, event->arg);
        if (far < 0 || far == BOUNDARY) {
          break;
        }
        replay.member[event->vertex] = 1;
        replay_join(event->vertex, replay_find(far));
        edge_key(event->vertex, event->dir, far, &key_vertex, &key_dir);
        replay.forest[key_vertex] |= (uint8_t)(1u << key_dir);
        break;
      case UFD_TRACE_QUEUE:
        far = geometric_far_end(basis, layers, open_top, event->vertex, event->dir);
        CHECK(expected_step > 0 && replay.member[event->vertex] && far >= 0, "queue (%d, %d)",
              event->vertex, event->dir);
        if (far >= 0) {
          CHECK(replay_find(event->vertex) != replay_find(far), "queued fusion inside one cluster");
          CHECK(far == BOUNDARY || replay.member[far], "queued fusion to a fresh vertex");
        }
        pending++;
        break;
      case UFD_TRACE_UNION:
      case UFD_TRACE_DROP:
        far = geometric_far_end(basis, layers, open_top, event->vertex, event->dir);
        pending--;
        CHECK(far >= 0 && pending >= 0, "drained fusion (%d, %d)", event->vertex, event->dir);
        if (far < 0) {
          break;
        }
        near_root = replay_find(event->vertex);
        far_root = replay_find(far);
        if (event->kind == UFD_TRACE_DROP) {
          CHECK(near_root == far_root, "dropped fusion between two clusters");
          break;
        }
        CHECK(near_root != far_root, "union inside one cluster");
        CHECK(event->arg == ((replay.parity[near_root] << 3) | (replay.boundary[near_root] << 2) |
                             (replay.parity[far_root] << 1) | replay.boundary[far_root]),
              "union flags %x", event->arg);
        replay_join(near_root, far_root);
        edge_key(event->vertex, event->dir, far, &key_vertex, &key_dir);
        replay.forest[key_vertex] |= (uint8_t)(1u << key_dir);
        break;
      case UFD_TRACE_ABORT:
        aborted = 1;
        if (event->arg == UFD_ABORT_OVERFLOW) {
          stats->aborts_overflow++;
          CHECK(pending == UFD_QUEUE_DEPTH, "overflow with %d queued", pending);
        } else {
          stats->aborts_steps++;
          CHECK(event->arg == UFD_ABORT_STEPS && expected_step == UFD_STEP_LIMIT && pending == 0,
                "step abort after step %d", expected_step);
        }
        break;
      case UFD_TRACE_DONE:
        if (event->arg > stats->most_steps) {
          stats->most_steps = event->arg;
        }
        CHECK(event->arg == expected_step && pending == 0, "done after %d steps, counted %d",
              event->arg, expected_step);
        aborted = -1;
        break;
      default:
        CHECK(0, "event kind %d during growth", event->kind);
        aborted = 1;
        break;
    }
  }
  CHECK((result == 1) == (aborted == 1), "decode returned %d", result);
  if (aborted != -1) {
    CHECK(index == event_count, "events after the abort");
    return;
  }

  /* every cluster even or holding B */
  for (int vertex = 0; vertex < BOUNDARY; vertex++) {
    if (replay.member[vertex]) {
      int root = replay_find(vertex);
      CHECK(replay.parity[root] == 0 || replay.boundary[root], "odd cluster holds %d", vertex);
    }
  }

  /* correction edges are forest edges and their ends are exactly the defects */
  {
    uint8_t ends[BOUNDARY + 1];
    memset(ends, 0, sizeof(ends));
    while (index < event_count) {
      const struct ufd_trace_event *event = &events[index++];
      int far = geometric_far_end(basis, layers, open_top, event->vertex, event->dir);
      CHECK(event->kind == UFD_TRACE_CORRECTION, "event %d after the corrections", event->kind);
      CHECK(far >= 0 && (far == BOUNDARY || far > event->vertex), "correction (%d, %d) misnamed",
            event->vertex, event->dir);
      if (far < 0) {
        continue;
      }
      CHECK((replay.forest[event->vertex] >> event->dir) & 1, "correction (%d, %d) off the forest",
            event->vertex, event->dir);
      CHECK(!((replay.correction[event->vertex] >> event->dir) & 1), "correction twice");
      replay.correction[event->vertex] |= (uint8_t)(1u << event->dir);
      ends[event->vertex] ^= 1;
      ends[far] ^= 1;
      stats->corrections++;
    }
    for (int vertex = 0; vertex < BOUNDARY; vertex++) {
      CHECK(ends[vertex] == replay.defect[vertex], "correction leaves vertex %d at %d", vertex,
            ends[vertex]);
    }
  }

  /* committed corrections plus the outgoing carry give every committed detection event */
  if ((open_top && layers == UFD_WINDOW_LAYERS) || !open_top) {
    uint32_t frame[4];
    uint32_t flips;
    uint32_t carry[2];
    uint8_t qubits[UFD_QUBITS];
    uint64_t events_sum = 0;
    uint64_t carry_out;
    int commit_layers = open_top ? UFD_COMMIT_LAYERS : layers;
    int flip_expected = 0;

    ufd_model_basis_commit(open_top, frame, &flips, carry);
    carry_out = ((uint64_t)carry[1] << 32) | carry[0];
    for (int layer = 0; layer < commit_layers; layer++) {
      events_sum ^= rows[layer];
    }
    for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
      qubits[qubit] = (uint8_t)((frame[qubit / 32] >> (qubit % 32)) & 1);
    }
    CHECK((syndrome_of(basis, qubits) ^ carry_out) == events_sum,
          "committed corrections and carry miss events %016llx",
          (unsigned long long)(syndrome_of(basis, qubits) ^ carry_out ^ events_sum));
    CHECK(open_top || carry_out == 0, "last window carries");
    for (int layer = 0; layer < commit_layers; layer++) {
      flip_expected ^= (int)((flips >> layer) & 1);
    }
    CHECK(flip_expected == logical_parity(basis, qubits), "flips disagree with the frame");
    CHECK((flips >> commit_layers) == 0, "flip above the commit layers");
  }

  if (failures != context_failures) {
    printf("  in basis %d, %d layers, open %d, weights %d %d %d, predecoder %d\n", basis, layers,
           open_top, cfg->weight_space, cfg->weight_time, cfg->weight_bound, cfg->predecoder_en);
  }
}

static void test_random_windows(int windows) {
  static const double densities[] = {0.003, 0.01, 0.03, 0.1, 0.3};
  struct window_stats stats;

  memset(&stats, 0, sizeof(stats));
  for (int window = 0; window < windows && failures < REPORT_LIMIT; window++) {
    uint64_t rows[UFD_WINDOW_LAYERS];
    struct ufd_cfg cfg;
    int basis = random_below(2);
    int shape = random_below(4);
    int layers = shape < 2 ? UFD_WINDOW_LAYERS : 1 + random_below(UFD_WINDOW_LAYERS);
    int open_top = shape == 0 || shape == 3;
    double density = densities[random_below(5)];

    cfg.weight_space = random_below(4);
    cfg.weight_time = random_below(4);
    cfg.weight_bound = random_below(4);
    cfg.predecoder_en = random_below(2);
    if (random_below(2)) {
      cfg.weight_space = cfg.weight_time = cfg.weight_bound = 2;
    }
    memset(rows, 0, sizeof(rows));
    for (int layer = 0; layer < layers; layer++) {
      for (int detector = 0; detector < UFD_DETECTORS; detector++) {
        if (random_chance(density)) {
          rows[layer] |= UINT64_C(1) << detector;
        }
      }
    }
    check_window(basis, layers, open_top, rows, &cfg, &stats);
  }
  printf("random windows: %d decodes, %d queue overflows, %d step aborts, %d matches, %d correction edges, "
         "longest growth %d steps\n",
         stats.decodes, stats.aborts_overflow, stats.aborts_steps, stats.matches, stats.corrections,
         stats.most_steps);
  CHECK(stats.aborts_overflow > 0, "no queue overflow was exercised");
  CHECK(stats.matches > 0 && stats.corrections > 0, "nothing was matched or corrected");
}

/* Windows and triggers for experiments of several lengths */

struct expected_window {
  int start;
  int layers;
  int normal;
  int trigger; /* round that makes it ready */
};

static void test_windows(void) {
  static const int lengths[8] = {1, 11, 21, 22, 23, 32, 33, 44};
  static const struct expected_window plan[8][3] = {
      {{0, 1, 0, 0}},
      {{0, 11, 0, 10}},
      {{0, 21, 0, 20}},
      {{0, 22, 0, 21}},
      {{0, 22, 1, 21}, {11, 12, 0, 22}},
      {{0, 22, 1, 21}, {11, 21, 0, 31}},
      {{0, 22, 1, 21}, {11, 22, 0, 32}},
      {{0, 22, 1, 21}, {11, 22, 1, 32}, {22, 22, 0, 43}},
  };
  static const int window_counts[8] = {1, 1, 1, 1, 2, 2, 2, 3};

  for (int experiment = 0; experiment < 8; experiment++) {
    int rounds = lengths[experiment];
    int decoded = 0;
    int records = 0;
    int context_failures = failures;

    start_block();
    ufd_noise_experiment(1000 + experiment, rounds, 0.01, 0.01);
    for (int round = 0; round < rounds; round++) {
      int marks = (round == 0 ? MARK_FIRST : 0) | (round == rounds - 1 ? MARK_FINAL : 0);
      send_round(ufd_noise_outcome(UFD_BASIS_X, round), ufd_noise_outcome(UFD_BASIS_Z, round), marks);

      /* a window is decoded exactly when its trigger round arrives */
      while (decoded < window_counts[experiment] && plan[experiment][decoded].trigger == round) {
        const struct expected_window *want = &plan[experiment][decoded];
        const struct ufd_window_log *log = ufd_block_window(decoded);
        CHECK(ufd_block_window_count() == decoded + 1, "window %d not decoded at round %d", decoded,
              round);
        CHECK(log && log->start == want->start && log->layers == want->layers &&
                  log->normal == want->normal && log->rounds_stored == round + 1,
              "window %d is start %d, %d layers, normal %d", decoded, log ? log->start : -1,
              log ? log->layers : -1, log ? log->normal : -1);
        records += want->normal ? UFD_COMMIT_LAYERS : want->layers;
        decoded++;
      }
      CHECK(ufd_block_window_count() == decoded, "unexpected window at round %d", round);
      CHECK(ufd_model_out_count() == records + (round == rounds - 1 ? 9 : 0),
            "%d beats waiting after round %d, expected %d", ufd_model_out_count(), round, records);
    }
    collect_output();
    CHECK(parse_output() == 1, "output is not one experiment");
    CHECK(parsed[0].records == rounds, "%d records", parsed[0].records);
    for (int record = 0; record < parsed[0].records && record < 512; record++) {
      CHECK((parsed[0].record[record] & 0xFFFF) == (uint32_t)record && (parsed[0].record[record] >> 18) == 0,
            "record %d reads %08x", record, parsed[0].record[record]);
    }
    CHECK(parsed[0].trailer.rounds == rounds && !parsed[0].trailer.capacity && !parsed[0].trailer.framing &&
              !parsed[0].trailer.sequence && !parsed[0].trailer.lost_final,
          "trailer status");
    if (failures != context_failures) {
      printf("  in the experiment of %d rounds\n", rounds);
    }
  }
}

/* A chain straddling the commit boundary */

static void test_straddle(void) {
  const struct ufd_window_log *first;
  const struct ufd_window_log *last;

  /* X 21 misread in round 10, Z error on qubit 48 (X 21 and X 27) before round 11 */
  start_block();
  for (int round = 0; round < 33; round++) {
    uint64_t outcome_x = 0;
    if (round == 10) {
      outcome_x = UINT64_C(1) << 21;
    }
    if (round >= 11) {
      outcome_x = (UINT64_C(1) << 21) | (UINT64_C(1) << 27);
    }
    send_round(outcome_x, 0, (round == 0 ? MARK_FIRST : 0) | (round == 32 ? MARK_FINAL : 0));
  }
  collect_output();

  /* window 0 sees (10, 21) and (11, 27) and carries detector 21 once */
  CHECK(ufd_block_window_count() == 2, "%d windows", ufd_block_window_count());
  first = ufd_block_window(0);
  last = ufd_block_window(1);
  CHECK(first && first->normal && first->carry_out[UFD_BASIS_X] == (UINT64_C(1) << 21) &&
            first->carry_out[UFD_BASIS_Z] == 0,
        "carry out of window 0 is %016llx", first ? (unsigned long long)first->carry_out[0] : 0ULL);
  CHECK(last && !last->normal && last->carry_in[UFD_BASIS_X] == (UINT64_C(1) << 21) &&
            last->carry_out[UFD_BASIS_X] == 0,
        "carry not consumed by the last window");

  /* the pair (0, 21) (0, 27) of the last window puts qubit 48 into the frame */
  CHECK(parse_output() == 1, "output is not one experiment");
  CHECK(parsed[0].records == 33, "%d records", parsed[0].records);
  for (int record = 0; record < parsed[0].records && record < 512; record++) {
    CHECK((parsed[0].record[record] >> 16) == 0, "record %d reads %08x", record, parsed[0].record[record]);
  }
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    CHECK(parsed[0].trailer.frame[UFD_BASIS_X][qubit] == (qubit == 48), "X frame qubit %d", qubit);
    CHECK(parsed[0].trailer.frame[UFD_BASIS_Z][qubit] == 0, "Z frame qubit %d", qubit);
  }
}

/* Rounds with only measurement errors */

static void test_measurement_only(int experiments) {
  const struct ufd_lattice *graph = ufd_lattice();

  for (int experiment = 0; experiment < experiments; experiment++) {
    int rounds = 23 + random_below(40);
    int flip_round[24];
    int flip_basis[24];
    int flip_detector[24];
    int flips = 0;
    int context_failures = failures;
    static const int forced[4] = {10, 20, 21, 32};

    start_block();
    ufd_model_set_cfg(2, 2, 2, experiment & 1);

    /* isolated misreads, never on the final round */
    for (int attempt = 0; attempt < 400 && flips < 24; attempt++) {
      int round = attempt < 4 ? forced[attempt] : random_below(rounds - 1);
      int basis = random_below(2);
      int detector = random_below(UFD_DETECTORS);
      int isolated = round < rounds - 1;
      for (int other = 0; other < flips && isolated; other++) {
        int row_gap = graph->row[basis][detector] - graph->row[flip_basis[other]][flip_detector[other]];
        int column_gap =
            graph->column[basis][detector] - graph->column[flip_basis[other]][flip_detector[other]];
        int round_gap = round - flip_round[other];
        if (flip_basis[other] == basis && abs_value(round_gap) < 4 && abs_value(row_gap) + abs_value(column_gap) < 8) {
          isolated = 0;
        }
      }
      if (isolated) {
        flip_round[flips] = round;
        flip_basis[flips] = basis;
        flip_detector[flips] = detector;
        flips++;
      }
    }

    for (int round = 0; round < rounds; round++) {
      uint64_t outcome[2] = {0, 0};
      for (int flip = 0; flip < flips; flip++) {
        if (flip_round[flip] == round) {
          outcome[flip_basis[flip]] ^= UINT64_C(1) << flip_detector[flip];
        }
      }
      send_round(outcome[0], outcome[1], (round == 0 ? MARK_FIRST : 0) | (round == rounds - 1 ? MARK_FINAL : 0));
    }
    collect_output();
    CHECK(parse_output() == 1, "output is not one experiment");
    CHECK(parsed[0].records == rounds, "%d records", parsed[0].records);
    for (int record = 0; record < parsed[0].records && record < 512; record++) {
      CHECK((parsed[0].record[record] >> 16) == 0, "record %d reads %08x", record, parsed[0].record[record]);
    }
    for (int basis = 0; basis < 2; basis++) {
      for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
        CHECK(parsed[0].trailer.frame[basis][qubit] == 0, "basis %d frame holds qubit %d", basis, qubit);
      }
    }
    CHECK(parsed[0].trailer.rounds == rounds && !parsed[0].trailer.capacity, "trailer status");

    /* a misread in layer 10 of a normal window is exactly its carry */
    for (int window = 0; window < ufd_block_window_count(); window++) {
      const struct ufd_window_log *log = ufd_block_window(window);
      uint64_t expected[2] = {0, 0};
      for (int flip = 0; flip < flips && log->normal; flip++) {
        if (flip_round[flip] == log->start + UFD_COMMIT_LAYERS - 1) {
          expected[flip_basis[flip]] |= UINT64_C(1) << flip_detector[flip];
        }
      }
      CHECK(log->carry_out[0] == expected[0] && log->carry_out[1] == expected[1],
            "window %d carries %016llx %016llx", window, (unsigned long long)log->carry_out[0],
            (unsigned long long)log->carry_out[1]);
    }
    if (failures != context_failures) {
      printf("  in experiment %d of %d rounds with %d misreads\n", experiment, rounds, flips);
    }
  }
}

/* A missing TLAST on a final round, then a new experiment */

static void send_words(const uint32_t *words, int count, int last_beat, int marks) {
  for (int beat = 0; beat < count; beat++) {
    send_beat(words[beat], beat == last_beat, beat == 0 ? marks : 0);
  }
}

static void test_lost_final(void) {
  static const uint32_t quiet[4] = {0, 0, 0, 0};

  start_block();
  for (int round = 0; round < 4; round++) {
    send_round(0, 0, round == 0 ? MARK_FIRST : 0);
  }
  /* final round without TLAST, then the next experiment's first round is swallowed */
  send_words(quiet, 4, -1, MARK_FINAL);
  send_words(quiet, 4, 3, MARK_FIRST);
  for (int round = 0; round < 3; round++) {
    send_round(0, 0, round == 2 ? MARK_FINAL : 0);
  }
  collect_output();

  CHECK(parse_output() == 2, "expected two trailers");
  CHECK(parsed[0].records == 5 && parsed[0].trailer.rounds == 5, "first experiment has %d records",
        parsed[0].records);
  CHECK(parsed[0].trailer.framing && parsed[0].trailer.lost_final && !parsed[0].trailer.sequence &&
            !parsed[0].trailer.capacity,
        "first trailer flags");
  CHECK(parsed[1].records == 3 && parsed[1].trailer.rounds == 3, "second experiment has %d records",
        parsed[1].records);
  CHECK(parsed[1].trailer.framing && !parsed[1].trailer.lost_final && !parsed[1].trailer.sequence,
        "second trailer flags");
  for (int record = 0; record < 3; record++) {
    CHECK(parsed[1].record[record] == (uint32_t)record, "second experiment record %d", record);
  }
}

/* Framing and sequence cases of ingest */

static void test_ingest(void) {
  static const uint32_t quiet[4] = {0, 0, 0, 0};
  uint64_t pair = (UINT64_C(1) << 21) | (UINT64_C(1) << 27);

  start_block();

  /* a round outside an experiment is dropped */
  send_round(0, 0, 0);
  send_round(0, 0, MARK_FINAL);
  CHECK(ufd_model_out_count() == 0, "dropped rounds made output");

  /* a first mark inside an experiment closes it with a repeat of its last outcomes */
  send_round(0, 0, MARK_FIRST);
  send_round(pair, 0, 0);
  send_round(pair, 0, 0);
  send_round(0, 0, MARK_FIRST);
  send_round(0, 0, MARK_FINAL);

  /* TLAST on beat 1 drops the beats so far, and the next beat starts a new round */
  send_round(0, 0, MARK_FIRST);
  send_words(quiet, 2, 1, 0);
  send_round(0, pair, 0);
  send_round(0, pair, MARK_FINAL);

  /* both marks on one beat make a one-round experiment */
  send_words(quiet, 4, 3, MARK_FIRST | MARK_FINAL);

  /* a final mark on a dropped round ends the experiment with a made-up round */
  send_round(0, 0, MARK_FIRST);
  send_round(0, 0, 0);
  send_words(quiet, 3, 2, MARK_FINAL);

  /* discarded beats carrying both marks: the first mark is handled before the final mark */
  send_round(0, 0, MARK_FIRST);
  send_words(quiet, 4, -1, 0);
  send_words(quiet, 2, 1, MARK_FINAL | MARK_FIRST);
  collect_output();

  CHECK(parse_output() == 7, "expected seven experiments, parsed %d", parse_output());
  if (parse_output() != 7) {
    return;
  }
  /* sequence: three rounds plus the made-up one, whose repeat keeps qubit 48 in the frame */
  CHECK(parsed[0].records == 4 && parsed[0].trailer.rounds == 4, "sequence-closed experiment rounds");
  CHECK(parsed[0].trailer.sequence && parsed[0].trailer.lost_final && !parsed[0].trailer.framing,
        "sequence-closed experiment flags");
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    CHECK(parsed[0].trailer.frame[UFD_BASIS_X][qubit] == (qubit == 48), "X frame qubit %d", qubit);
  }
  CHECK(parsed[1].records == 2 && !parsed[1].trailer.sequence && !parsed[1].trailer.lost_final,
        "experiment opened by the sequence error");
  CHECK(parsed[2].records == 3 && parsed[2].trailer.framing && !parsed[2].trailer.lost_final,
        "early TLAST experiment");
  /* Z 21 at (4, 7) and Z 27 at (5, 6) share qubit 50 */
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    CHECK(parsed[2].trailer.frame[UFD_BASIS_Z][qubit] == (qubit == 50), "early TLAST Z frame qubit %d",
          qubit);
  }
  CHECK(parsed[3].records == 1 && parsed[3].trailer.rounds == 1 && !parsed[3].trailer.framing,
        "one-round experiment");
  CHECK(parsed[4].records == 3 && parsed[4].trailer.framing && parsed[4].trailer.lost_final,
        "dropped final round");
  CHECK(parsed[5].records == 2 && parsed[5].trailer.framing && parsed[5].trailer.lost_final,
        "experiment closed by discarded beats");
  CHECK(parsed[6].records == 1 && parsed[6].trailer.framing && parsed[6].trailer.lost_final,
        "experiment opened and closed by discarded beats");
}

/* Global decoder over whole experiments */

static void test_global(int experiments) {
  static const double rates[3] = {0.005, 0.02, 0.05};

  for (int experiment = 0; experiment < experiments && failures < REPORT_LIMIT; experiment++) {
    int rounds = 1 + random_below(60);
    double rate = rates[random_below(3)];

    ufd_model_set_cfg(random_below(4), random_below(4), random_below(4), 1);
    ufd_noise_experiment((int)random_next(), rounds, rate, rate);
    for (int basis = 0; basis < 2; basis++) {
      const struct ufd_decoder *decoder;
      uint8_t frame[UFD_QUBITS];
      uint8_t errors[UFD_QUBITS];
      int flip = ufd_global_decode(basis);
      int mismatched = 0;

      decoder = ufd_global_decoder();
      CHECK(flip == 0 || flip == 1, "global decode returned %d", flip);
      CHECK(decoder->odd_trees == 0 && decoder->abort_reason == UFD_ABORT_NONE, "global forest");

      /* the correction's ends are exactly the detection events */
      {
        static uint8_t ends[64 * 64 + 1];
        memset(ends, 0, sizeof(ends));
        memset(frame, 0, sizeof(frame));
        for (int index = 0; index < decoder->correction_count; index++) {
          int vertex = decoder->correction[index].vertex;
          int dir = decoder->correction[index].dir;
          int round = vertex / UFD_LAYER_STRIDE;
          int detector = vertex % UFD_LAYER_STRIDE;
          int far = -1;
          if (dir <= UFD_DIR_SE) {
            int neighbor = geometric_far_end(basis, 1, 0, detector, dir);
            frame[spatial_qubit(basis, detector, dir)] ^= 1;
            if (neighbor != BOUNDARY) {
              far = vertex_of(round, neighbor);
            }
          } else {
            CHECK(dir == UFD_DIR_UP && round + 1 < rounds, "global correction (%d, %d)", vertex, dir);
            far = vertex + UFD_LAYER_STRIDE;
          }
          ends[vertex] ^= 1;
          if (far >= 0) {
            ends[far] ^= 1;
          }
        }
        for (int round = 0; round < rounds; round++) {
          uint64_t event = ufd_noise_outcome(basis, round) ^ ufd_noise_outcome(basis, round - 1);
          for (int detector = 0; detector < UFD_DETECTORS; detector++) {
            mismatched += ends[vertex_of(round, detector)] != ((event >> detector) & 1);
          }
        }
        CHECK(mismatched == 0, "global correction misses %d events", mismatched);
      }

      /* with a perfect final round the frame has the syndrome of the errors */
      ufd_noise_errors(basis, errors);
      CHECK(syndrome_of(basis, frame) == syndrome_of(basis, errors), "global frame syndrome");
      CHECK(syndrome_of(basis, errors) == ufd_noise_outcome(basis, rounds - 1), "final round outcome");
      CHECK(flip == logical_parity(basis, frame), "global flip");
      CHECK(ufd_noise_logical(basis) == logical_parity(basis, errors), "noise logical");
    }
  }
}

/* Random experiments back to back through the block */

struct block_result {
  int experiments;
  int aborted;
  int failures[2];
};

static void run_block_experiments(int experiments, int fixed_rounds, double rate, int vary_cfg,
                                  struct block_result *result, int compare_global, int *global_failures) {
  memset(result, 0, sizeof(*result));
  for (int experiment = 0; experiment < experiments && failures < REPORT_LIMIT; experiment++) {
    int rounds = fixed_rounds ? fixed_rounds : 1 + random_below(80);
    int context_failures = failures;
    uint8_t errors[2][UFD_QUBITS];
    int error_records = 0;

    start_block();
    if (vary_cfg) {
      ufd_model_set_cfg(random_below(4), random_below(4), random_below(4), random_below(2));
    }
    ufd_noise_experiment(experiment * 7919 + (int)(random_next() & 0xFFFF), rounds, rate, rate);
    for (int round = 0; round < rounds; round++) {
      uint32_t words[4];
      ufd_noise_round(round, words);
      CHECK((words[1] >> 28) == 0 && (words[3] >> 28) == 0, "noise beat carries bits 31:28");
    }
    send_noise_experiment(rounds);
    collect_output();
    CHECK(parse_output() == 1, "output is not one experiment");
    CHECK(parsed[0].records == rounds && parsed[0].trailer.rounds == rounds, "%d records",
          parsed[0].records);
    ufd_noise_errors(UFD_BASIS_X, errors[0]);
    ufd_noise_errors(UFD_BASIS_Z, errors[1]);

    for (int basis = 0; basis < 2; basis++) {
      int flip = 0;
      for (int record = 0; record < parsed[0].records && record < 512; record++) {
        uint32_t word = parsed[0].record[record];
        CHECK((word & 0xFFFF) == (uint32_t)record && (word >> 19) == 0, "record %d reads %08x", record,
              word);
        flip ^= (int)((word >> (16 + basis)) & 1);
        error_records += basis == 0 && ((word >> 18) & 1);
      }
      CHECK(flip == logical_parity(basis, parsed[0].trailer.frame[basis]),
            "basis %d flips disagree with the frame", basis);
      if (!parsed[0].trailer.capacity) {
        CHECK(syndrome_of(basis, parsed[0].trailer.frame[basis]) == syndrome_of(basis, errors[basis]),
              "basis %d frame leaves a syndrome", basis);
      }
      result->failures[basis] += flip != ufd_noise_logical(basis);
      if (compare_global) {
        global_failures[basis] += ufd_global_decode(basis) != ufd_noise_logical(basis);
      }
    }
    CHECK(parsed[0].trailer.capacity == (error_records > 0), "capacity bit against the records");
    result->aborted += parsed[0].trailer.capacity;
    result->experiments++;
    if (failures != context_failures) {
      printf("  in experiment %d of %d rounds\n", experiment, rounds);
    }
  }
}

static void test_block_random(int experiments) {
  static const double rates[3] = {0.003, 0.01, 0.03};
  struct block_result result;

  for (int rate = 0; rate < 3; rate++) {
    run_block_experiments(experiments, 0, rates[rate], 1, &result, 0, NULL);
    printf("p = q = %.1f %%: %d experiments, %d with a capacity abort\n", 100.0 * rates[rate],
           result.experiments, result.aborted);
  }

  /* a dense experiment must abort some basis and still hand out every record */
  start_block();
  ufd_model_set_cfg(3, 3, 3, 0);
  ufd_noise_experiment(77, 60, 0.2, 0.2);
  send_noise_experiment(60);
  collect_output();
  CHECK(parse_output() == 1 && parsed[0].records == 60, "dense experiment output");
  CHECK(parsed[0].trailer.capacity, "dense experiment did not abort");
}

static void test_accuracy(int experiments) {
  struct block_result result;
  int global_failures[2] = {0, 0};
  int windowed;
  int global;

  ufd_model_reset();
  run_block_experiments(experiments, 33, 0.01, 0, &result, 1, global_failures);
  windowed = result.failures[0] + result.failures[1];
  global = global_failures[0] + global_failures[1];
  printf("accuracy over %d experiments of 33 rounds at p = q = 1 %%:\n", result.experiments);
  printf("  windowed: X %d, Z %d, rate per basis %.5f\n", result.failures[0], result.failures[1],
         windowed / (2.0 * result.experiments));
  printf("  global:   X %d, Z %d, rate per basis %.5f\n", global_failures[0], global_failures[1],
         global / (2.0 * result.experiments));
  CHECK(result.aborted == 0, "%d experiments aborted at 1 %%", result.aborted);
  CHECK(windowed <= 2 * global + 5, "windowed failures %d far above global %d", windowed, global);
}

int ufd_model_selftest(const char *name, int seed) {
  test_name = name;
  failures = 0;
  random_state = (uint64_t)(uint32_t)seed * UINT64_C(0x100000001B3);
  ufd_model_reset();

  if (strcmp(name, "lattice") == 0) {
    test_lattice();
  } else if (strcmp(name, "limits") == 0) {
    test_limits();
  } else if (strcmp(name, "distance_two") == 0) {
    test_distance_two();
  } else if (strcmp(name, "boundary_lone") == 0) {
    test_boundary_lone();
  } else if (strcmp(name, "timelike_pair") == 0) {
    test_timelike_pair();
  } else if (strcmp(name, "pair_revival") == 0) {
    test_pair_revival();
  } else if (strcmp(name, "five_chain") == 0) {
    test_five_chain();
  } else if (strcmp(name, "random_windows") == 0) {
    test_random_windows(5000);
  } else if (strcmp(name, "windows") == 0) {
    test_windows();
  } else if (strcmp(name, "straddle") == 0) {
    test_straddle();
  } else if (strcmp(name, "measurement_only") == 0) {
    test_measurement_only(60);
  } else if (strcmp(name, "lost_final") == 0) {
    test_lost_final();
  } else if (strcmp(name, "ingest") == 0) {
    test_ingest();
  } else if (strcmp(name, "global") == 0) {
    test_global(300);
  } else if (strcmp(name, "block_random") == 0) {
    test_block_random(200);
  } else if (strcmp(name, "accuracy") == 0) {
    test_accuracy(2000);
  } else {
    printf("unknown self-test %s\n", name);
    failures = 1;
  }

  ufd_model_reset();
  fflush(stdout);
  return failures;
}
