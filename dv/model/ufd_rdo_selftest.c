/* Self-tests of the readout model, run over DPI by the model's own testbench */
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "ufd_model_int.h"
#include "ufd_rdo_model_int.h"

#define REPORT_LIMIT 40
#define OFFSET_CTRL 0x04
#define OFFSET_STALL_CYCLES 0x60
#define CTRL_FEEDBACK_EN 1u
#define CTRL_LEAK_VALUE 2u
#define CTRL_DECODER_EN 4u
#define NEXT_X_RESET 0u
#define NEXT_Z_RESET 1u
#define NEXT_X_NO_RESET 2u
#define NEXT_Z_NO_RESET 3u
#define LEAK_THRESHOLD 10000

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

/* Test stimulus generator, apart from the signal generator */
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

/* Calibration helpers */

static void write_entry(int kind, int qubit, int a0, int b0, int c0, int a1, int b1, int c1,
                        int leak_enable, int feedback_enables) {
  uint32_t words[RDO_CAL_WORDS];

  words[0] = ((uint32_t)a0 & 0xFFFu) | ((uint32_t)b0 & 0xFFFu) << 16;
  words[1] = (uint32_t)c0 & 0x0FFFFFFFu;
  words[2] = ((uint32_t)a1 & 0xFFFu) | ((uint32_t)b1 & 0xFFFu) << 16;
  words[3] = ((uint32_t)c1 & 0x0FFFFFFFu) | (uint32_t)(leak_enable != 0) << RDO_CAL_LEAK_EN_BIT |
             (uint32_t)feedback_enables << RDO_CAL_FEEDBACK_EN_BIT;
  for (int word = 0; word < RDO_CAL_WORDS; word++) {
    rdo_model_write_cal_word(kind, qubit, word, words[word]);
  }
}

/* State 0 left of I = 0, state 1 right of it, leaked above Q = LEAK_THRESHOLD */
static void load_simple_table(int measure_enables, int data_enables) {
  for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
    write_entry(RDO_KIND_MEASURE, qubit, 1, 0, 0, 0, 1, -LEAK_THRESHOLD, 1, measure_enables);
  }
  for (int qubit = 0; qubit < RDO_DATA_QUBITS; qubit++) {
    write_entry(RDO_KIND_DATA, qubit, 1, 0, 0, 0, 1, -LEAK_THRESHOLD, 1, data_enables);
  }
}

static void send_result(int state) {
  switch (state) {
    case 0:
      rdo_model_result(-100, 0);
      break;
    case 1:
      rdo_model_result(100, 0);
      break;
    default:
      rdo_model_result(0, 2 * LEAK_THRESHOLD);
      break;
  }
}

/* One readout of the first `results` qubits of a state list */
static void send_readout(int kind, int first, const uint8_t *states, int results, int damaged) {
  rdo_model_readout_begin(kind, first);
  for (int qubit = 0; qubit < results; qubit++) {
    send_result(states[qubit]);
  }
  rdo_model_readout_end(damaged);
}

static void send_measure(int first, const int *ones, int count) {
  uint8_t states[RDO_MEASURE_QUBITS] = {0};
  for (int index = 0; index < count; index++) {
    states[ones[index]] = 1;
  }
  send_readout(RDO_KIND_MEASURE, first, states, RDO_MEASURE_QUBITS, 0);
}

static void send_data(int first, const int *ones, int count) {
  uint8_t states[RDO_DATA_QUBITS] = {0};
  for (int index = 0; index < count; index++) {
    states[ones[index]] = 1;
  }
  send_readout(RDO_KIND_DATA, first, states, RDO_DATA_QUBITS, 0);
}

/* Round helpers: rows[0] X detectors, rows[1] Z detectors */

static uint64_t bits_of(const int *detectors, int count) {
  uint64_t row = 0;
  for (int index = 0; index < count; index++) {
    row |= UINT64_C(1) << detectors[index];
  }
  return row;
}

static int pop_round(uint64_t *rows, int *user, const char *what) {
  uint32_t beats[4];

  if (!rdo_model_round_pop(beats, user)) {
    CHECK(0, "%s: no round", what);
    return 0;
  }
  CHECK((beats[1] >> 28) == 0 && (beats[3] >> 28) == 0, "%s: bits 31:28 of beats 1 and 3 set",
        what);
  rows[0] = beats[0] | (uint64_t)beats[1] << 32;
  rows[1] = beats[2] | (uint64_t)beats[3] << 32;
  return 1;
}

static void expect_round(uint64_t x_row, uint64_t z_row, int user, const char *what) {
  uint64_t rows[2];
  int got_user;

  if (!pop_round(rows, &got_user, what)) {
    return;
  }
  CHECK(rows[0] == x_row, "%s: X row %015llx, expected %015llx", what,
        (unsigned long long)rows[0], (unsigned long long)x_row);
  CHECK(rows[1] == z_row, "%s: Z row %015llx, expected %015llx", what,
        (unsigned long long)rows[1], (unsigned long long)z_row);
  CHECK(got_user == user, "%s: marks %d, expected %d", what, got_user, user);
}

static void expect_no_round(const char *what) {
  uint32_t beats[4];
  int user;
  CHECK(!rdo_model_round_pop(beats, &user), "%s: unexpected round", what);
}

static void expect_pair(int index, int basis, int has_parity, int parity, int rounds,
                        const char *what) {
  int got_basis;
  int got_has_parity;
  int got_parity;
  int got_rounds;

  if (!rdo_model_pair_peek(index, &got_basis, &got_has_parity, &got_parity, &got_rounds)) {
    CHECK(0, "%s: no pairing entry %d", what, index);
    return;
  }
  CHECK(got_basis == basis && got_has_parity == has_parity && got_parity == parity &&
            got_rounds == rounds,
        "%s: pairing entry basis %d parity %d/%d rounds %d, expected %d %d/%d %d", what, got_basis,
        got_has_parity, got_parity, got_rounds, basis, has_parity, parity, rounds);
}

static void expect_logical(int outcome, int raw, int basis, int ok, int experiment,
                           const char *what) {
  int got[5];

  if (!rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4])) {
    CHECK(0, "%s: no logical result", what);
    return;
  }
  CHECK(got[0] == outcome && got[1] == raw && got[2] == basis && got[3] == ok &&
            got[4] == experiment,
        "%s: logical outcome %d raw %d basis %d ok %d experiment %d, expected %d %d %d %d %d", what,
        got[0], got[1], got[2], got[3], got[4], outcome, raw, basis, ok, experiment);
}

static void expect_register(int offset, uint32_t value, const char *what) {
  uint32_t got = rdo_model_register(offset);
  CHECK(got == value, "%s: register 0x%02x reads 0x%08x, expected 0x%08x", what, offset, got,
        value);
}

/* Decoder output of one experiment: one record per flip pair, then the nine trailer beats */
static void send_decoder(const int *x_flips, const int *z_flips, int records, uint32_t trailer) {
  for (int record = 0; record < records; record++) {
    rdo_model_decoder_beat((uint32_t)record | (uint32_t)x_flips[record] << 16 |
                               (uint32_t)z_flips[record] << 17,
                           0, 0);
  }
  for (int beat = 0; beat < 8; beat++) {
    rdo_model_decoder_beat(0xFFFFFFFFu, 1, 0);
  }
  rdo_model_decoder_beat(trailer, 1, 1);
}

static void send_trailer(uint32_t trailer) {
  send_decoder(NULL, NULL, 0, trailer);
}

/* Reference stabilizers of a data readout, from the lattice supports */
static int support_parity(int basis, int detector, const uint8_t *outcomes) {
  const struct ufd_lattice *lattice = ufd_lattice();
  int parity = 0;
  for (int corner = 0; corner < 4; corner++) {
    int qubit = lattice->qubit[basis][detector][corner];
    if (qubit >= 0) {
      parity ^= outcomes[qubit];
    }
  }
  return parity;
}

static int support_reaches(int basis, int detector, int first_missing) {
  const struct ufd_lattice *lattice = ufd_lattice();
  for (int corner = 0; corner < 4; corner++) {
    if (lattice->qubit[basis][detector][corner] >= first_missing) {
      return 1;
    }
  }
  return 0;
}

/* Tests */

static void test_discrimination(void) {
  uint32_t words[RDO_CAL_WORDS];

  /* centres at I = -1000 and 1000 give a0 = 1 */
  write_entry(RDO_KIND_MEASURE, 7, 1, 0, 0, 0, 0, 0, 0, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, 5, -300) == 1, "I 5 Q -300 must read as 1");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, -5, -300) == 0, "I -5 Q -300 must read as 0");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, 0, 1234) == 1, "f0 = 0 must read as 1");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, -1, 0) == 0, "f0 = -1 must read as 0");

  /* leakage line Q >= 1000, only while enabled */
  write_entry(RDO_KIND_MEASURE, 7, 1, 0, 0, 0, 1, -1000, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, -500, 1000) == RDO_STATE_LEAKED, "f1 = 0 leaks");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, 500, 1000) == RDO_STATE_LEAKED,
        "leakage before f0");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, -500, 999) == 0, "f1 = -1 does not leak");
  write_entry(RDO_KIND_MEASURE, 7, 1, 0, 0, 0, 1, -1000, 0, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 7, 500, 5000) == 1, "leakage disabled");

  /* signed fields: a0 = -1, b0 = 3, c0 = -5 */
  write_entry(RDO_KIND_DATA, 120, -1, 3, -5, 0, 0, 0, 0, 0);
  CHECK(rdo_model_read_cal_word(RDO_KIND_DATA, 120, 0) == 0x00030FFFu, "word 0 packing");
  CHECK(rdo_model_read_cal_word(RDO_KIND_DATA, 120, 1) == 0x0FFFFFFBu, "word 1 packing");
  CHECK(rdo_model_state(RDO_KIND_DATA, 120, -5, 0) == 1, "f0 = 5 - 5");
  CHECK(rdo_model_state(RDO_KIND_DATA, 120, 0, 0) == 0, "negative c0");
  CHECK(rdo_model_state(RDO_KIND_DATA, 120, 1, 2) == 1, "f0 = -1 + 6 - 5");
  CHECK(rdo_model_state(RDO_KIND_DATA, 120, 2, 2) == 0, "f0 = -2 + 6 - 5");
  CHECK(rdo_model_state(RDO_KIND_DATA, 120, -32768, 32767) == 1, "32768 + 98301 - 5");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 120, 0, 0) == -1, "no entry for measure qubit 120");

  /* writable bits only */
  for (int word = 0; word < RDO_CAL_WORDS; word++) {
    rdo_model_write_cal_word(RDO_KIND_MEASURE, 3, word, 0xFFFFFFFFu);
    words[word] = rdo_model_read_cal_word(RDO_KIND_MEASURE, 3, word);
  }
  CHECK(words[0] == 0x0FFF0FFFu && words[1] == 0x0FFFFFFFu && words[2] == 0x0FFF0FFFu &&
            words[3] == 0xFFFFFFFFu,
        "write masks %08x %08x %08x %08x", words[0], words[1], words[2], words[3]);
  rdo_model_write_cal_word(RDO_KIND_MEASURE, 120, 0, 0x123u);
  rdo_model_write_cal_word(RDO_KIND_DATA, 121, 0, 0x123u);
  CHECK(rdo_model_read_cal_word(RDO_KIND_MEASURE, 120, 0) == 0 &&
            rdo_model_read_cal_word(RDO_KIND_DATA, 121, 0) == 0,
        "entries outside the table read 0");
  rdo_model_write_cal_word(RDO_KIND_MEASURE, 119, 0, 0x111u);
  rdo_model_write_cal_word(RDO_KIND_DATA, 119, 0, 0x222u);
  CHECK(rdo_model_read_cal_word(RDO_KIND_MEASURE, 119, 0) == 0x111u &&
            rdo_model_read_cal_word(RDO_KIND_DATA, 119, 0) == 0x222u,
        "kinds share no entry");

  /* the table survives a reset */
  rdo_model_reset();
  CHECK(rdo_model_read_cal_word(RDO_KIND_DATA, 120, 1) == 0x0FFFFFFBu, "table kept over reset");

  /* counts by state */
  load_simple_table(0, 0);
  {
    uint8_t states[RDO_MEASURE_QUBITS];
    int expected[3] = {0, 0, 0};
    for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
      states[qubit] = (uint8_t)random_below(3);
      expected[states[qubit]]++;
    }
    send_readout(RDO_KIND_MEASURE, 1, states, RDO_MEASURE_QUBITS, 0);
    expect_register(RDO_REG_RESULTS_0, (uint32_t)expected[0], "results in state 0");
    expect_register(RDO_REG_RESULTS_1, (uint32_t)expected[1], "results in state 1");
    expect_register(RDO_REG_RESULTS_LEAKED, (uint32_t)expected[2], "leaked results");
    expect_register(RDO_REG_READOUTS, 1, "readouts");
  }
}

static void test_extreme_coefficients(void) {
  const int coef_min = -2048;
  const int coef_max = 2047;
  const int offset_min = -(1 << 27);
  const int offset_max = (1 << 27) - 1;

  /* f0 = 2^28 - 1, the largest value */
  write_entry(RDO_KIND_MEASURE, 0, coef_min, coef_min, offset_max, 0, 0, 0, 0, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, -32768, -32768) == 1, "largest f0");

  /* f0 = -268431360, near the smallest value */
  write_entry(RDO_KIND_MEASURE, 0, coef_min, coef_min, offset_min, 0, 0, 0, 0, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, 32767, 32767) == 0, "smallest f0");

  /* f0 = -268369920 */
  write_entry(RDO_KIND_MEASURE, 0, coef_max, coef_max, offset_min, 0, 0, 0, 0, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, -32768, -32768) == 0, "largest coefficients");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, 32767, 32767) == 0, "f0 = -67630");

  /* exactly zero with large terms, and one below */
  write_entry(RDO_KIND_MEASURE, 0, coef_max, coef_min, -2047 * 32767 - 2048 * 32767, 0, 0, 0, 0,
              0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, 32767, -32767) == 1, "f0 = 0 at full scale");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 0, 32767, -32766) == 0, "f0 = -2048 at full scale");

  /* 0x800 reads as -2048, never +2048 */
  rdo_model_write_cal_word(RDO_KIND_MEASURE, 1, 0, 0x00000800u);
  rdo_model_write_cal_word(RDO_KIND_MEASURE, 1, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 1, 1, 0) == 0, "a0 field 0x800 is negative");
  CHECK(rdo_model_state(RDO_KIND_MEASURE, 1, -1, 0) == 1, "a0 field 0x800 is -2048");

  /* f1 at the same extremes */
  write_entry(RDO_KIND_DATA, 60, 0, 0, -1, coef_min, coef_min, offset_max, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_DATA, 60, -32768, -32768) == RDO_STATE_LEAKED, "largest f1");
  CHECK(rdo_model_state(RDO_KIND_DATA, 60, 32767, 32767) == RDO_STATE_LEAKED, "f1 = 4095");
  write_entry(RDO_KIND_DATA, 60, 0, 0, -1, coef_min, coef_min, 2 * 2048 * 32767, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_DATA, 60, 32767, 32767) == RDO_STATE_LEAKED, "f1 = 0");
  write_entry(RDO_KIND_DATA, 60, 0, 0, -1, coef_min, coef_min, 2 * 2048 * 32767 - 1, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_DATA, 60, 32767, 32767) == 0, "f1 = -1, f0 = -1");
  write_entry(RDO_KIND_DATA, 60, 0, 0, -1, coef_min, coef_min, offset_min, 1, 0);
  CHECK(rdo_model_state(RDO_KIND_DATA, 60, 32767, 32767) == 0, "smallest f1");
}

static void test_reset_mode(void) {
  const int r0[] = {0, 5, 64, 119};
  const int x0[] = {0, 5};
  const int z0[] = {4, 59};
  const int z2[] = {40};
  uint8_t states[RDO_MEASURE_QUBITS] = {0};

  load_simple_table(0, 0);
  rdo_model_set_next_exp(NEXT_X_RESET);

  send_measure(1, r0, 4);
  expect_round(bits_of(x0, 2), bits_of(z0, 2), RDO_MARK_FIRST, "reset mode round 0");

  /* qubit 7 leaks with LEAK_VALUE 0 */
  rdo_model_readout_begin(RDO_KIND_MEASURE, 0);
  for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
    send_result(qubit == 5 || qubit == 70 ? 1 : qubit == 7 ? RDO_STATE_LEAKED : 0);
  }
  rdo_model_readout_end(0);
  expect_round(UINT64_C(1) << 5, UINT64_C(1) << 10, 0, "reset mode round 1");

  /* qubit 3 leaks with LEAK_VALUE 1 */
  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_LEAK_VALUE);
  states[3] = RDO_STATE_LEAKED;
  states[100] = 1;
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(1) << 3, bits_of(z2, 1), 0, "reset mode round 2");

  send_data(0, NULL, 0);
  expect_round(0, bits_of(z2, 1), RDO_MARK_FINAL, "reset mode final round");
  expect_pair(0, 0, 1, 0, 4, "reset mode");
  CHECK(rdo_model_pair_count() == 1, "one pairing entry");
  expect_no_round("reset mode");
  expect_register(RDO_REG_SEQUENCE_ERRS, 0, "no sequence error");
  expect_register(RDO_REG_FRAMING_ERRS, 0, "no framing error");
}

static void test_no_reset_mode(void) {
  const int o0[] = {0, 5, 64};
  const int o1[] = {5, 70};
  const int data_ones[] = {0};
  uint8_t states[RDO_MEASURE_QUBITS] = {0};

  load_simple_table(0, 0);
  rdo_model_set_next_exp(NEXT_Z_NO_RESET);

  /* S = o xor o(r-1): {0, 5, 64}, {0, 64, 70}, {0, 5}, {3} */
  send_measure(1, o0, 3);
  expect_round(UINT64_C(1) << 0 | UINT64_C(1) << 5, UINT64_C(1) << 4, RDO_MARK_FIRST,
               "no-reset round 0");
  send_measure(0, o1, 2);
  expect_round(UINT64_C(1) << 0, UINT64_C(1) << 4 | UINT64_C(1) << 10, 0, "no-reset round 1");

  states[0] = 1;
  states[70] = 1;
  states[3] = RDO_STATE_LEAKED;
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(1) << 0 | UINT64_C(1) << 5, 0, 0, "no-reset round 2");

  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_LEAK_VALUE);
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(1) << 3, 0, 0, "no-reset round 3");

  /* basis Z: Z detector 0 holds qubits 0 and 11, X repeats round 3 */
  send_data(0, data_ones, 1);
  expect_round(UINT64_C(1) << 3, UINT64_C(1) << 0, RDO_MARK_FINAL, "no-reset final round");
  expect_pair(0, 1, 1, 1, 5, "no-reset");
}

static void test_missing_measure(void) {
  static const uint8_t outcome_10[2][5] = {{1, 0, 1, 0, 1}, {1, 1, 0, 0, 1}};
  static const uint8_t outcome_20[5] = {1, 1, 0, 0, 1};
  static const uint8_t outcome_5[5] = {0, 1, 1, 0, 0};
  static const uint8_t stabilizer_10[2][5] = {{1, 1, 1, 1, 1}, {1, 1, 1, 0, 1}};
  static const uint8_t stabilizer_20[2][5] = {{1, 0, 0, 1, 1}, {1, 1, 1, 0, 1}};
  static const uint8_t stabilizer_5[2][5] = {{0, 1, 0, 1, 0}, {0, 1, 1, 0, 0}};
  static const uint32_t next[2] = {NEXT_X_NO_RESET, NEXT_X_RESET};
  uint8_t states[RDO_MEASURE_QUBITS];
  uint64_t rows[2];
  int user;
  char what[64];

  load_simple_table(0, 0);

  /* mode 1 first (the case where a naive imputation gives false events), then mode 0 */
  for (int pass = 0; pass < 2; pass++) {
    const uint8_t *outcome_ten = outcome_10[pass == 0 ? 0 : 1];
    int previous = 0;

    rdo_model_set_next_exp(next[pass]);
    for (int round = 0; round < 5; round++) {
      memset(states, 0, sizeof(states));
      states[5] = outcome_5[round];
      states[10] = outcome_ten[round];
      states[20] = outcome_20[round];
      send_readout(RDO_KIND_MEASURE, round == 0, states, round == 2 ? 10 : RDO_MEASURE_QUBITS,
                   round == 2);
      snprintf(what, sizeof(what), "mode %d round %d", pass == 0, round);
      if (pop_round(rows, &user, what)) {
        uint64_t expected = (uint64_t)stabilizer_5[pass][round] << 5 |
                            (uint64_t)stabilizer_10[pass][round] << 10 |
                            (uint64_t)stabilizer_20[pass][round] << 20;
        int value = (int)((rows[0] >> 10) & 1u);
        CHECK(rows[0] == expected && rows[1] == 0, "%s: X row %015llx, expected %015llx", what,
              (unsigned long long)rows[0], (unsigned long long)expected);
        CHECK(user == (round == 0 ? RDO_MARK_FIRST : 0), "%s: marks %d", what, user);
        if (pass == 0) {
          CHECK(value == 1 && (round == 0 || value == previous),
                "%s: detection event on qubit 10", what);
        }
        previous = value;
      }
    }
    send_data(0, NULL, 0);
    expect_round(0, 0, RDO_MARK_FINAL, "final round");
    expect_pair(0, 0, 1, 0, 6, "damaged measure readout");
    send_trailer(6);
    expect_logical(0, 0, 0, 1, pass, "damaged measure readout");
    expect_register(RDO_REG_FRAMING_ERRS, (uint32_t)(pass + 1), "one framing error per pass");
  }
  CHECK(rdo_model_register(RDO_REG_FLAGS) & 1u, "framing flag");

  /* a qubit lost in the first readout repeats S(-1) = 0 and keeps o = o(-1) xor S(-1) = 0 */
  rdo_model_set_next_exp(NEXT_X_NO_RESET);
  memset(states, 0, sizeof(states));
  states[1] = 1;
  send_readout(RDO_KIND_MEASURE, 1, states, 2, 1);
  expect_round(UINT64_C(1) << 1, 0, RDO_MARK_FIRST, "lost in the first readout");
  memset(states, 0, sizeof(states));
  states[10] = 1;
  states[1] = 1;
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(1) << 10, 0, 0, "after the first readout");

  /* a readout with no results repeats the whole round */
  rdo_model_readout_begin(RDO_KIND_MEASURE, 0);
  rdo_model_readout_end(1);
  expect_round(UINT64_C(1) << 10, 0, 0, "empty readout");
  memset(states, 0, sizeof(states));
  states[1] = 1;
  states[10] = 1;
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(1) << 10, 0, 0, "after the empty readout");
}

static void test_data_readout(void) {
  const struct ufd_lattice *lattice = ufd_lattice();
  const int x_measure[] = {2, 61, 75};
  const int z_measure[] = {3, 60};
  const int qubit_0[] = {0};
  const int qubits_01[] = {0, 1};
  const int x5_support[] = {0, 1, 11, 12};
  int corner_found = 0;

  load_simple_table(0, 0);

  /* X detector 5 holds qubits 0, 1, 11 and 12 */
  for (int corner = 0; corner < 4; corner++) {
    int qubit = lattice->qubit[0][5][corner];
    for (int index = 0; index < 4; index++) {
      corner_found += qubit == x5_support[index];
    }
  }
  CHECK(corner_found == 4, "X detector 5 must hold qubits 0, 1, 11 and 12");

  /* basis X, qubit 0 alone: X detector 5, raw parity 1 */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(1, x_measure, 3);
  expect_round(UINT64_C(1) << 2, UINT64_C(1) << 1 | UINT64_C(1) << 15, RDO_MARK_FIRST,
               "X measure round");
  send_data(0, qubit_0, 1);
  expect_round(UINT64_C(1) << 5, UINT64_C(1) << 1 | UINT64_C(1) << 15, RDO_MARK_FINAL,
               "X final, qubit 0");
  expect_pair(0, 0, 1, 1, 2, "X, qubit 0");

  /* basis X, qubits 0 and 1: X detector 0 holds qubits 1 and 2 */
  send_measure(1, x_measure, 3);
  expect_round(UINT64_C(1) << 2, UINT64_C(1) << 1 | UINT64_C(1) << 15, RDO_MARK_FIRST,
               "X measure round");
  send_data(0, qubits_01, 2);
  expect_round(UINT64_C(1) << 0, UINT64_C(1) << 1 | UINT64_C(1) << 15, RDO_MARK_FINAL,
               "X final, qubits 0 and 1");
  expect_pair(1, 0, 1, 1, 2, "X, qubits 0 and 1");

  /* basis Z, qubits 0 and 1: Z detectors 0 and 1, both on the logical row */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_measure(1, z_measure, 2);
  expect_round(UINT64_C(1) << 3, UINT64_C(1) << 0, RDO_MARK_FIRST, "Z measure round");
  send_data(0, qubits_01, 2);
  expect_round(UINT64_C(1) << 3, UINT64_C(1) << 0 | UINT64_C(1) << 1, RDO_MARK_FINAL,
               "Z final, qubits 0 and 1");
  expect_pair(2, 1, 1, 0, 2, "Z, qubits 0 and 1");

  /* random patterns against the supports */
  for (int trial = 0; trial < 40; trial++) {
    int basis = trial & 1;
    uint8_t measure[RDO_MEASURE_QUBITS];
    uint8_t data[RDO_DATA_QUBITS];
    uint64_t previous[2] = {0, 0};
    uint64_t expected[2];
    int parity = 0;
    int got_basis = -1;
    int has_parity = -1;
    int got_parity = -1;
    int rounds = -1;

    while (rdo_model_pair_count() > 0) {
      send_trailer(0);
    }
    rdo_model_set_next_exp((uint32_t)basis);
    for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
      measure[qubit] = (uint8_t)random_below(2);
      if (measure[qubit]) {
        previous[qubit / 60] |= UINT64_C(1) << (qubit % 60);
      }
    }
    for (int qubit = 0; qubit < RDO_DATA_QUBITS; qubit++) {
      data[qubit] = (uint8_t)random_below(2);
      if (lattice->logical[basis][qubit]) {
        parity ^= data[qubit];
      }
    }
    expected[basis] = 0;
    expected[1 - basis] = previous[1 - basis];
    for (int detector = 0; detector < RDO_STABILIZERS; detector++) {
      expected[basis] |= (uint64_t)support_parity(basis, detector, data) << detector;
    }

    send_readout(RDO_KIND_MEASURE, 1, measure, RDO_MEASURE_QUBITS, 0);
    expect_round(previous[0], previous[1], RDO_MARK_FIRST, "random measure round");
    send_readout(RDO_KIND_DATA, 0, data, RDO_DATA_QUBITS, 0);
    expect_round(expected[0], expected[1], RDO_MARK_FINAL, "random final round");
    rdo_model_pair_peek(0, &got_basis, &has_parity, &got_parity, &rounds);
    CHECK(got_basis == basis && has_parity && got_parity == parity && rounds == 2,
          "random trial %d: pairing entry %d %d/%d %d", trial, got_basis, has_parity, got_parity,
          rounds);
  }
}

static void test_damaged_data(void) {
  const int first_missing = 100;
  uint8_t measure[RDO_MEASURE_QUBITS] = {0};
  uint8_t data[RDO_DATA_QUBITS];
  uint64_t expected = 0;
  int repeated = 0;
  int computed = 0;

  load_simple_table(0, 0);
  rdo_model_set_next_exp(NEXT_X_RESET);
  for (int qubit = 0; qubit < RDO_STABILIZERS; qubit++) {
    measure[qubit] = 1;
  }
  measure[70] = 1;
  for (int qubit = 0; qubit < RDO_DATA_QUBITS; qubit++) {
    data[qubit] = 1;
  }

  /* every support holds an even number of qubits, so a computed detector reads 0 */
  for (int detector = 0; detector < RDO_STABILIZERS; detector++) {
    if (support_reaches(0, detector, first_missing)) {
      expected |= UINT64_C(1) << detector;
      repeated++;
    } else {
      computed++;
    }
  }
  CHECK(repeated > 0 && computed > 0, "the cut must split the detectors");
  CHECK(!support_reaches(0, 5, first_missing) && support_reaches(0, 59, first_missing),
        "detector 5 computed, detector 59 repeated");

  send_readout(RDO_KIND_MEASURE, 1, measure, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(0x0FFFFFFFFFFFFFFF), UINT64_C(1) << 10, RDO_MARK_FIRST,
               "measure round");
  send_readout(RDO_KIND_DATA, 0, data, first_missing, 1);
  expect_round(expected, UINT64_C(1) << 10, RDO_MARK_FINAL, "damaged final round");
  expect_pair(0, 0, 0, 0, 2, "damaged data readout");
  expect_register(RDO_REG_FRAMING_ERRS, 1, "framing error");
  send_trailer(2);
  expect_logical(0, 0, 0, 0, 0, "damaged data readout");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "no pairing error");

  /* every result there but the readout damaged: detectors computed, still no parity */
  send_readout(RDO_KIND_MEASURE, 1, measure, RDO_MEASURE_QUBITS, 0);
  expect_round(UINT64_C(0x0FFFFFFFFFFFFFFF), UINT64_C(1) << 10, RDO_MARK_FIRST,
               "measure round");
  send_readout(RDO_KIND_DATA, 0, data, RDO_DATA_QUBITS, 1);
  expect_round(0, UINT64_C(1) << 10, RDO_MARK_FINAL, "damaged complete final round");
  expect_pair(0, 0, 0, 0, 2, "damaged complete data readout");

  /* one-round experiment with a cut data readout repeats S(-1) = 0 */
  send_trailer(2);
  send_readout(RDO_KIND_DATA, 1, data, 50, 1);
  expect_round(0, 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "cut one-round experiment");
  expect_pair(0, 0, 0, 0, 1, "cut one-round experiment");
}

static void test_experiments(void) {
  const int some[] = {1, 61};
  const uint64_t x_some = UINT64_C(1) << 1;
  const uint64_t z_some = UINT64_C(1) << 1;
  int expected_pairs = 0;

  load_simple_table(0, 0);

  /* measure, first mark, none open: opens */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_measure(1, some, 2);
  expect_round(x_some, z_some, RDO_MARK_FIRST, "first mark opens");
  expect_register(RDO_REG_SEQUENCE_ERRS, 0, "no sequence error");

  /* measure, no mark, open: next round; NEXT_EXP written meanwhile does not apply */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(0, some, 2);
  expect_round(x_some, z_some, 0, "next round");
  send_measure(0, some, 2);
  expect_round(x_some, z_some, 0, "next round");

  /* measure, first mark, open: sequence error, old one closed with count + 1 and no parity */
  send_measure(1, NULL, 0);
  expect_round(0, 0, RDO_MARK_FIRST, "first mark inside an experiment");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "sequence error for a first mark inside");
  expect_pair(expected_pairs++, 1, 0, 0, 4, "closed by a first mark");
  CHECK(rdo_model_register(RDO_REG_FLAGS) & 2u, "sequence flag");

  /* data, open: final round of the basis X experiment opened above */
  send_data(0, NULL, 0);
  expect_round(0, 0, RDO_MARK_FINAL, "data closes");
  expect_pair(expected_pairs++, 0, 1, 0, 2, "closed by its data readout");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "no sequence error for a data readout");

  /* measure, no mark, none open: sequence error, opens as if marked */
  rdo_model_set_next_exp(NEXT_Z_NO_RESET);
  send_measure(0, some, 2);
  expect_round(x_some, z_some, RDO_MARK_FIRST, "unmarked readout opens");
  expect_register(RDO_REG_SEQUENCE_ERRS, 2, "sequence error for an unmarked readout");
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(0, some, 2);
  expect_round(0, 0, 0, "no-reset mode sampled at open");
  send_data(0, NULL, 0);
  expect_round(0, 0, RDO_MARK_FINAL, "data closes");
  expect_pair(expected_pairs++, 1, 0, 0, 3, "opened without a mark has no parity");

  /* data, none open, first mark: one-round experiment */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  {
    const int corner[] = {0};
    send_data(1, corner, 1);
    expect_round(0, UINT64_C(1) << 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "one-round experiment");
    expect_pair(expected_pairs++, 1, 1, 1, 1, "one-round experiment");
  }
  expect_register(RDO_REG_SEQUENCE_ERRS, 2, "no sequence error for a marked data readout");

  /* data, none open, no mark: sequence error, one-round experiment */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_data(0, NULL, 0);
  expect_round(0, 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "unmarked one-round experiment");
  expect_pair(expected_pairs++, 0, 0, 0, 1, "unmarked one-round experiment has no parity");
  expect_register(RDO_REG_SEQUENCE_ERRS, 3, "sequence error for an unmarked data readout");

  /* data, first mark, open: sequence error, old closed, then a one-round experiment */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_measure(1, some, 2);
  expect_round(x_some, z_some, RDO_MARK_FIRST, "opens");
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_data(1, NULL, 0);
  expect_round(0, 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "marked data inside an experiment");
  expect_pair(expected_pairs++, 1, 0, 0, 2, "closed by a marked data readout");
  expect_pair(expected_pairs++, 0, 1, 0, 1, "one-round experiment after it");
  expect_register(RDO_REG_SEQUENCE_ERRS, 4, "sequence error for marked data inside");

  CHECK(rdo_model_pair_count() == expected_pairs, "%d pairing entries, expected %d",
        rdo_model_pair_count(), expected_pairs);
  expect_register(RDO_REG_READOUTS, 12, "one readout count each");
  expect_no_round("one round per readout");

  /* the round count wraps modulo 65536 */
  while (rdo_model_pair_count() > 0) {
    send_trailer(0);
  }
  for (int round = 0; round < 65537; round++) {
    uint32_t beats[4];
    int user;
    rdo_model_readout_begin(RDO_KIND_MEASURE, round == 0);
    rdo_model_readout_end(0);
    rdo_model_round_pop(beats, &user);
  }
  send_data(0, NULL, 0);
  expect_pair(0, 0, 1, 0, 2, "65538 rounds");
}

static void test_pairing(void) {
  const int logical_qubit[] = {0};
  const int x_flips[] = {1, 0, 1};
  const int z_flips[] = {1, 1, 0};
  const int no_flips[] = {0, 0, 0};

  load_simple_table(0, 0);

  /* matching trailer: raw 1, X flips cancel, so the outcome is 1 */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(1, NULL, 0);
  send_measure(0, NULL, 0);
  send_data(0, logical_qubit, 1);
  send_decoder(x_flips, z_flips, 3, 3);
  expect_logical(1, 1, 0, 1, 0, "matching trailer");
  expect_register(RDO_REG_LOGICAL, 0x0000000Bu, "LOGICAL after the first result");
  expect_register(RDO_REG_LOGICAL_RESULTS, 1, "one logical result");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "no pairing error");
  CHECK(rdo_model_register(RDO_REG_FLAGS) == 0x100u, "logical result flag alone, FLAGS 0x%x",
        rdo_model_register(RDO_REG_FLAGS));

  /* basis Z with a trailer of another round count: the Z flip alone counts */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_measure(1, NULL, 0);
  send_data(0, logical_qubit, 1);
  send_decoder(&x_flips[1], &z_flips[1], 1, 5);
  expect_logical(0, 1, 1, 0, 1, "mismatching trailer");
  expect_register(RDO_REG_PAIRING_ERRS, 1, "pairing error for another count");
  CHECK(rdo_model_register(RDO_REG_FLAGS) & 4u, "pairing flag");

  /* trailer with no entry: basis and raw 0, the X flip parity is the outcome */
  send_decoder(x_flips, z_flips, 1, 1);
  expect_logical(1, 0, 0, 0, 2, "trailer without an entry");
  expect_register(RDO_REG_PAIRING_ERRS, 2, "pairing error without an entry");
  expect_register(RDO_REG_LOGICAL, 0x00020001u, "LOGICAL after the third result");

  /* the flips start again for each experiment, and frame beats are not used */
  rdo_model_clear_flags(0xFFFFFFFFu);
  send_data(1, NULL, 0);
  send_decoder(no_flips, no_flips, 3, 1);
  expect_logical(0, 0, 1, 1, 3, "clean one-round experiment");
  CHECK(rdo_model_register(RDO_REG_FLAGS) == 0x100u, "FLAGS 0x%x after a clean experiment",
        rdo_model_register(RDO_REG_FLAGS));

  /* record error bit */
  send_data(1, NULL, 0);
  rdo_model_decoder_beat(1u << 18, 0, 0);
  send_trailer(1);
  expect_logical(0, 0, 1, 0, 4, "record error");
  CHECK(rdo_model_register(RDO_REG_FLAGS) & 8u, "decoder flag from a record");
  expect_register(RDO_REG_PAIRING_ERRS, 2, "a record error is no pairing error");

  /* trailer error bits 19:16, each on its own */
  for (int bit = 16; bit < 20; bit++) {
    rdo_model_clear_flags(8u);
    send_data(1, NULL, 0);
    send_trailer(1u | 1u << bit);
    expect_logical(0, 0, 1, 0, 5 + bit - 16, "trailer error");
    CHECK(rdo_model_register(RDO_REG_FLAGS) & 8u, "decoder flag from trailer bit %d", bit);
  }

  /* entries pair in order, oldest first */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_data(1, logical_qubit, 1);
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_data(1, NULL, 0);
  send_trailer(1);
  send_trailer(1);
  expect_logical(1, 1, 1, 1, 9, "older entry first");
  expect_logical(0, 0, 0, 1, 10, "newer entry second");
  expect_register(RDO_REG_LOGICAL_RESULTS, 11, "logical results");

  /* experiment number wraps at 65536 */
  for (int result = 11; result < 65536; result++) {
    int got[5];
    send_trailer(0);
    rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]);
  }
  send_trailer(0);
  expect_logical(0, 0, 0, 0, 0, "experiment number wraps");
}

static void test_feedback(void) {
  const uint32_t codeword_table = 0x654321u;
  uint8_t states[RDO_DATA_QUBITS];
  int kind;
  int group;
  int codewords;
  int mask;
  int beats = 0;
  int masked = 0;

  /* measure: feedback for states 1 and 2; data: state 0 only */
  load_simple_table(0x6, 0x1);
  rdo_model_set_codewords(codeword_table);
  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_FEEDBACK_EN);

  memset(states, 0, sizeof(states));
  states[1] = 1;
  states[2] = RDO_STATE_LEAKED;
  states[3] = 1;
  states[117] = 1;
  send_readout(RDO_KIND_MEASURE, 1, states, RDO_MEASURE_QUBITS, 0);
  while (rdo_model_feedback_pop(&kind, &group, &codewords, &mask)) {
    CHECK(kind == RDO_KIND_MEASURE && group == beats, "measure beat %d: kind %d group %d", beats,
          kind, group);
    if (group == 0) {
      CHECK(codewords == 0x2320 && mask == 0xE, "group 0: codewords %04x mask %x", codewords,
            mask);
    } else if (group == 29) {
      CHECK(codewords == 0x0020 && mask == 0x2, "group 29: codewords %04x mask %x", codewords,
            mask);
    } else {
      CHECK(codewords == 0 && mask == 0, "group %d: codewords %04x mask %x", group, codewords,
            mask);
    }
    beats++;
  }
  CHECK(beats == RDO_MEASURE_GROUPS, "%d measure beats", beats);
  expect_register(RDO_REG_CODEWORDS_SENT, 4, "codewords sent");

  /* data: every state 0 qubit sends codeword 4, group 30 holds qubit 120 alone */
  memset(states, 0, sizeof(states));
  states[4] = 1;
  send_readout(RDO_KIND_DATA, 0, states, RDO_DATA_QUBITS, 0);
  beats = 0;
  while (rdo_model_feedback_pop(&kind, &group, &codewords, &mask)) {
    CHECK(kind == RDO_KIND_DATA && group == beats, "data beat %d: kind %d group %d", beats, kind,
          group);
    if (group == 1) {
      CHECK(codewords == 0x4440 && mask == 0xE, "data group 1: codewords %04x mask %x",
            codewords, mask);
    } else if (group == 30) {
      CHECK(codewords == 0x0004 && mask == 0x1, "data group 30: codewords %04x mask %x",
            codewords, mask);
    } else {
      CHECK(codewords == 0x4444 && mask == 0xF, "data group %d: codewords %04x mask %x", group,
            codewords, mask);
    }
    masked += __builtin_popcount((unsigned)mask);
    beats++;
  }
  CHECK(beats == RDO_DATA_GROUPS, "%d data beats", beats);
  CHECK(masked == 120, "%d data codewords", masked);
  expect_register(RDO_REG_CODEWORDS_SENT, 124, "codewords sent");

  /* damaged readout of six results: a full group and a partial one */
  memset(states, 1, sizeof(states));
  send_readout(RDO_KIND_MEASURE, 1, states, 6, 1);
  CHECK(rdo_model_feedback_pop(&kind, &group, &codewords, &mask) && group == 0 &&
            codewords == 0x2222 && mask == 0xF,
        "damaged group 0: group %d codewords %04x mask %x", group, codewords, mask);
  CHECK(rdo_model_feedback_pop(&kind, &group, &codewords, &mask) && group == 1 &&
            codewords == 0x0022 && mask == 0x3,
        "damaged group 1: group %d codewords %04x mask %x", group, codewords, mask);
  CHECK(!rdo_model_feedback_pop(&kind, &group, &codewords, &mask), "no beat past the damage");

  /* a zero codeword sets no mask bit even when enabled */
  rdo_model_set_codewords(codeword_table & ~0xF0u);
  send_readout(RDO_KIND_MEASURE, 0, states, 4, 1);
  CHECK(rdo_model_feedback_pop(&kind, &group, &codewords, &mask) && codewords == 0 && mask == 0,
        "zero codeword: codewords %04x mask %x", codewords, mask);
  expect_register(RDO_REG_CODEWORDS_SENT, 130, "codewords sent");

  /* feedback off: no beat, no count */
  rdo_model_set_codewords(codeword_table);
  rdo_model_set_ctrl(CTRL_DECODER_EN);
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 0);
  CHECK(!rdo_model_feedback_pop(&kind, &group, &codewords, &mask), "beat with feedback off");
  expect_register(RDO_REG_CODEWORDS_SENT, 130, "nothing counted with feedback off");

  /* CTRL sampled per group: switched on after the first 8 results */
  rdo_model_readout_begin(RDO_KIND_MEASURE, 0);
  for (int qubit = 0; qubit < 8; qubit++) {
    send_result(1);
  }
  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_FEEDBACK_EN);
  for (int qubit = 8; qubit < RDO_MEASURE_QUBITS; qubit++) {
    send_result(0);
  }
  rdo_model_readout_end(0);
  CHECK(rdo_model_feedback_pop(&kind, &group, &codewords, &mask) && group == 2,
        "first beat after enabling is group %d", group);
}

static void test_generator(int seed) {
  const int draws = 400;
  int misread = 0;
  int total = 0;
  int worst = 0;
  int first_i;
  int first_q;
  int again_i;
  int again_q;

  rdo_gen_init(seed, 0.3, 0.05);
  for (int kind = 0; kind < 2; kind++) {
    int qubits = kind ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;
    for (int qubit = 0; qubit < qubits; qubit++) {
      uint32_t words[RDO_CAL_WORDS];
      int a0;
      int b0;
      int a1;
      int b1;

      rdo_gen_cal_entry(kind, qubit, words);
      for (int word = 0; word < RDO_CAL_WORDS; word++) {
        rdo_model_write_cal_word(kind, qubit, word, words[word]);
      }
      a0 = (int)((words[0] & 0xFFFu) ^ 0x800u) - 0x800;
      b0 = (int)(((words[0] >> 16) & 0xFFFu) ^ 0x800u) - 0x800;
      a1 = (int)((words[2] & 0xFFFu) ^ 0x800u) - 0x800;
      b1 = (int)(((words[2] >> 16) & 0xFFFu) ^ 0x800u) - 0x800;
      CHECK((a0 > 1024 || a0 < -1024 || b0 > 1024 || b0 < -1024) &&
                (a1 > 1024 || a1 < -1024 || b1 > 1024 || b1 < -1024),
            "kind %d qubit %d: coefficients %d %d %d %d use little of their range", kind, qubit,
            a0, b0, a1, b1);
      CHECK((words[3] >> RDO_CAL_LEAK_EN_BIT) & 1u, "kind %d qubit %d: leakage disabled", kind,
            qubit);
      if (kind == RDO_KIND_MEASURE) {
        CHECK((words[3] >> RDO_CAL_FEEDBACK_EN_BIT) == 0x6u,
              "measure qubit %d: feedback enables %x", qubit, words[3] >> RDO_CAL_FEEDBACK_EN_BIT);
      }
      CHECK((words[0] & 0xF000F000u) == 0 && (words[1] & 0xF0000000u) == 0 &&
                (words[2] & 0xF000F000u) == 0,
            "kind %d qubit %d: bits outside the fields", kind, qubit);
    }
  }

  for (int kind = 0; kind < 2; kind++) {
    int qubits = kind ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;
    for (int qubit = 0; qubit < qubits; qubit++) {
      int qubit_misread = 0;
      for (int draw = 0; draw < draws; draw++) {
        int state = rdo_gen_state();
        int i;
        int q;
        rdo_gen_result(kind, qubit, state, &i, &q);
        CHECK(i >= -32768 && i <= 32767 && q >= -32768 && q <= 32767, "sample outside 16 bits");
        qubit_misread += rdo_model_state(kind, qubit, i, q) != state;
      }
      misread += qubit_misread;
      total += draws;
      if (qubit_misread > worst) {
        worst = qubit_misread;
      }
    }
  }
  printf("  generator at spread 0.3: %d of %d misread, worst qubit %d of %d\n", misread, total,
         worst, draws);
  CHECK(misread * 100 <= total, "%d of %d results misread", misread, total);

  /* spread 1.0 puts each centre one sigma from the bisector, so Q(1) = 15.9 % misread. Leakage
     detection is cleared here because the leakage line would take a few percent more. */
  rdo_gen_init(seed, 1.0, 0.0);
  misread = 0;
  total = 0;
  for (int qubit = 0; qubit < RDO_MEASURE_QUBITS; qubit++) {
    uint32_t words[RDO_CAL_WORDS];
    rdo_gen_cal_entry(RDO_KIND_MEASURE, qubit, words);
    words[3] &= ~(1u << RDO_CAL_LEAK_EN_BIT);
    for (int word = 0; word < RDO_CAL_WORDS; word++) {
      rdo_model_write_cal_word(RDO_KIND_MEASURE, qubit, word, words[word]);
    }
    for (int draw = 0; draw < draws; draw++) {
      int state = rdo_gen_state();
      int i;
      int q;
      CHECK(state == 0 || state == 1, "leaked draw without leakage");
      rdo_gen_result(RDO_KIND_MEASURE, qubit, state, &i, &q);
      misread += rdo_model_state(RDO_KIND_MEASURE, qubit, i, q) != state;
      total++;
    }
  }
  printf("  generator at spread 1.0: %.2f %% misread\n", 100.0 * misread / total);
  CHECK(misread > 0.145 * total && misread < 0.175 * total,
        "spread 1.0 misreads %d of %d, expected about 15.9 %%", misread, total);

  /* a seed repeats its draws */
  rdo_gen_init(seed, 0.3, 0.05);
  rdo_gen_result(RDO_KIND_DATA, 17, 1, &first_i, &first_q);
  rdo_gen_init(seed, 0.3, 0.05);
  rdo_gen_result(RDO_KIND_DATA, 17, 1, &again_i, &again_q);
  CHECK(first_i == again_i && first_q == again_q, "seed does not repeat");
}

static void test_counters_reset(void) {
  uint8_t states[RDO_MEASURE_QUBITS] = {0};
  const int counters[] = {RDO_REG_READOUTS,       RDO_REG_RESULTS_0,      RDO_REG_RESULTS_1,
                          RDO_REG_RESULTS_LEAKED, RDO_REG_CODEWORDS_SENT, RDO_REG_FRAMING_ERRS,
                          RDO_REG_SEQUENCE_ERRS,  RDO_REG_PAIRING_ERRS,   RDO_REG_LOGICAL_RESULTS};
  int kind;
  int group;
  int codewords;
  int mask;

  load_simple_table(0x7, 0x7);
  rdo_model_set_codewords(0x111111u);
  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_FEEDBACK_EN);

  /* a stray run counts one framing error */
  rdo_model_stray();
  expect_register(RDO_REG_FRAMING_ERRS, 1, "stray run");
  CHECK(rdo_model_register(RDO_REG_FLAGS) == 1u, "framing flag alone");

  states[0] = 1;
  states[1] = RDO_STATE_LEAKED;
  send_readout(RDO_KIND_MEASURE, 0, states, RDO_MEASURE_QUBITS, 1);
  send_trailer(7);
  expect_register(RDO_REG_READOUTS, 1, "readouts");
  expect_register(RDO_REG_RESULTS_0, 118, "state 0");
  expect_register(RDO_REG_RESULTS_1, 1, "state 1");
  expect_register(RDO_REG_RESULTS_LEAKED, 1, "leaked");
  expect_register(RDO_REG_CODEWORDS_SENT, 120, "codewords");
  expect_register(RDO_REG_FRAMING_ERRS, 2, "framing");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "sequence");
  expect_register(RDO_REG_PAIRING_ERRS, 1, "pairing");
  expect_register(RDO_REG_LOGICAL_RESULTS, 1, "logical results");
  expect_register(RDO_REG_FLAGS, 0x107u, "flags");
  expect_register(OFFSET_STALL_CYCLES, 0, "stall cycles are not modelled");

  /* each counter clears alone */
  rdo_model_clear_counter(RDO_REG_RESULTS_0);
  expect_register(RDO_REG_RESULTS_0, 0, "cleared");
  expect_register(RDO_REG_RESULTS_1, 1, "untouched by another clear");
  rdo_model_clear_flags(0x101u);
  expect_register(RDO_REG_FLAGS, 0x006u, "W1C");

  /* reset: everything but the table and its queues emptied */
  rdo_model_set_next_exp(NEXT_Z_NO_RESET);
  send_measure(0, NULL, 0);
  rdo_model_readout_begin(RDO_KIND_MEASURE, 0);
  send_result(1);
  rdo_model_reset();
  for (int index = 0; index < (int)(sizeof(counters) / sizeof(counters[0])); index++) {
    expect_register(counters[index], 0, "counter after reset");
  }
  expect_register(RDO_REG_FLAGS, 0, "flags after reset");
  expect_register(RDO_REG_LOGICAL, 0, "LOGICAL after reset");
  expect_register(OFFSET_CTRL, CTRL_DECODER_EN, "CTRL after reset");
  CHECK(rdo_model_pair_count() == 0, "pairing entries after reset");
  expect_no_round("rounds after reset");
  CHECK(!rdo_model_feedback_pop(&kind, &group, &codewords, &mask), "feedback after reset");
  CHECK(rdo_model_read_cal_word(RDO_KIND_MEASURE, 0, 3) == 0xF0000000u + 0x0FFFD8F0u,
        "table after reset 0x%08x", rdo_model_read_cal_word(RDO_KIND_MEASURE, 0, 3));

  /* no experiment open and NEXT_EXP back to X with reset */
  send_measure(0, NULL, 0);
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "no experiment after reset");
  send_data(0, NULL, 0);
  expect_pair(0, 0, 0, 0, 2, "NEXT_EXP reset value");
  send_trailer(2);
  expect_logical(0, 0, 0, 0, 0, "experiment number from 0 after reset");
}

static void test_no_decoder(void) {
  const int logical_qubit[] = {0};
  const int pair_z[] = {0, 1};
  const int x_flips[] = {1, 0, 0};
  const int z_flips[] = {0, 1, 1};
  uint8_t data[RDO_DATA_QUBITS];
  int got[5];
  int kind;
  int group;
  int codewords;
  int mask;
  int beats = 0;

  load_simple_table(0x7, 0x7);
  rdo_model_set_codewords(0x111111u);
  rdo_model_set_next_exp(NEXT_X_RESET);
  rdo_model_set_ctrl(0);

  /* measure, measure, data: no round, the raw result at the data readout */
  send_measure(1, NULL, 0);
  send_measure(0, logical_qubit, 1);
  expect_no_round("measure rounds without a decoder");
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "logical result before the data readout");
  send_data(0, logical_qubit, 1);
  expect_no_round("final round without a decoder");
  CHECK(rdo_model_pair_count() == 0, "%d pairing entries kept", rdo_model_pair_count());
  expect_logical(1, 1, 0, 1, 0, "standalone experiment");
  expect_register(RDO_REG_LOGICAL, 0x0000000Bu, "LOGICAL after the standalone experiment");
  expect_register(RDO_REG_LOGICAL_RESULTS, 1, "one logical result");
  expect_register(RDO_REG_FLAGS, 0x100u, "logical flag alone");

  /* decoder beats, error bits included, change nothing */
  send_decoder(x_flips, z_flips, 3, 3);
  rdo_model_decoder_beat(1u << 18, 0, 0);
  send_trailer(0xF0003u);
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "logical result from a trailer without a decoder");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "no pairing error without a decoder");
  expect_register(RDO_REG_FLAGS, 0x100u, "no decoder flag without a decoder");

  /* one-round experiment in basis Z, qubits 0 and 1 have even parity */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_data(1, pair_z, 2);
  expect_logical(0, 0, 1, 1, 1, "one-round experiment without a decoder");

  /* damaged data readout: no raw parity, not trusted */
  memset(data, 1, sizeof(data));
  send_measure(1, NULL, 0);
  send_readout(RDO_KIND_DATA, 0, data, 50, 1);
  expect_logical(0, 0, 1, 0, 2, "damaged data readout without a decoder");
  expect_register(RDO_REG_FRAMING_ERRS, 1, "framing error of the damaged readout");

  /* feedback does not depend on the decoder */
  rdo_model_set_ctrl(CTRL_FEEDBACK_EN);
  send_measure(1, NULL, 0);
  beats = 0;
  while (rdo_model_feedback_pop(&kind, &group, &codewords, &mask)) {
    CHECK(group == beats && mask == 0xF && codewords == 0x1111, "feedback group %d: %04x %x",
          group, codewords, mask);
    beats++;
  }
  CHECK(beats == RDO_MEASURE_GROUPS, "%d feedback beats without a decoder", beats);
  send_data(0, NULL, 0);
  expect_logical(0, 0, 1, 1, 3, "feedback on, decoder off");
  while (rdo_model_feedback_pop(&kind, &group, &codewords, &mask)) {
  }
  expect_no_round("rounds with feedback on");

  /* decoder back: rounds again, and the flips ignored above do not count */
  rdo_model_set_ctrl(CTRL_DECODER_EN);
  expect_register(OFFSET_CTRL, CTRL_DECODER_EN, "CTRL");
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(1, NULL, 0);
  expect_round(0, 0, RDO_MARK_FIRST, "round after the decoder is enabled");
  send_data(0, logical_qubit, 1);
  expect_round(UINT64_C(1) << 5, 0, RDO_MARK_FINAL, "final round after the decoder is enabled");
  expect_pair(0, 0, 1, 1, 2, "entry kept for the decoder");
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "logical result before the trailer");
  send_decoder(x_flips, z_flips, 1, 2);
  expect_logical(0, 1, 0, 1, 4, "decoded after the decoder is enabled");
  expect_register(RDO_REG_LOGICAL_RESULTS, 5, "logical results");
  expect_register(RDO_REG_READOUTS, 10, "readouts");
}

static void test_no_decoder_owed(void) {
  const int logical_qubit[] = {0};
  const int x_flips[] = {1};
  const int no_flips[] = {0};
  uint8_t data[RDO_DATA_QUBITS];
  int got[5];

  load_simple_table(0, 0);
  memset(data, 0, sizeof(data));

  /* three entries owed: X with raw 1, Z with raw 0, and a damaged one without parity */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(1, NULL, 0);
  send_data(0, logical_qubit, 1);
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_data(1, NULL, 0);
  send_measure(1, NULL, 0);
  send_readout(RDO_KIND_DATA, 0, data, 100, 1);
  CHECK(rdo_model_pair_count() == 3, "%d pairing entries owed", rdo_model_pair_count());

  /* the first is decoded */
  send_decoder(x_flips, no_flips, 1, 2);
  expect_logical(0, 1, 0, 1, 0, "decoded before DECODER_EN is cleared");

  /* writing CTRL with DECODER_EN still set sends nothing */
  rdo_model_set_ctrl(CTRL_DECODER_EN | CTRL_FEEDBACK_EN);
  CHECK(rdo_model_pair_count() == 2, "%d entries after a CTRL write that keeps the decoder",
        rdo_model_pair_count());
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "result sent while the decoder stays enabled");

  /* clearing it sends the rest as raw results, oldest first */
  rdo_model_set_ctrl(CTRL_FEEDBACK_EN);
  CHECK(rdo_model_pair_count() == 0, "%d entries left", rdo_model_pair_count());
  expect_logical(0, 0, 1, 1, 1, "owed entry with raw parity");
  expect_logical(0, 0, 1, 0, 2, "owed entry without raw parity");
  expect_register(RDO_REG_LOGICAL, 0x00020004u, "LOGICAL after the owed entries");
  expect_register(RDO_REG_LOGICAL_RESULTS, 3, "logical results");

  /* the trailers that the decoder still owed change nothing */
  send_trailer(1);
  send_trailer(2);
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "result from a late trailer");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "pairing error from a late trailer");

  /* clearing it again finds nothing owed */
  rdo_model_set_ctrl(0);
  CHECK(rdo_model_logical_pop(&got[0], &got[1], &got[2], &got[3], &got[4]) == 0,
        "result from a second clear");
}

static void test_sequence_opened_measure(void) {
  const int logical_qubit[] = {0};
  const int some[] = {1, 61};
  const int x_flips[] = {1};
  const int no_flips[] = {0};

  load_simple_table(0, 0);

  /* unmarked measure readout with none open: first mark on its round, no raw parity */
  rdo_model_set_next_exp(NEXT_X_RESET);
  send_measure(0, some, 2);
  expect_round(UINT64_C(1) << 1, UINT64_C(1) << 1, RDO_MARK_FIRST, "sequence-opened round");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "sequence error");
  send_measure(0, some, 2);
  expect_round(UINT64_C(1) << 1, UINT64_C(1) << 1, 0, "second round");
  send_data(0, logical_qubit, 1);
  expect_round(UINT64_C(1) << 5, UINT64_C(1) << 1, RDO_MARK_FINAL, "final round");
  expect_pair(0, 0, 0, 0, 3, "sequence-opened measure experiment");

  /* the trailer matches, so the result is only untrusted */
  send_decoder(x_flips, no_flips, 1, 3);
  expect_logical(1, 0, 0, 0, 0, "sequence-opened measure experiment");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "no pairing error");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "one sequence error");
  expect_register(RDO_REG_FLAGS, 0x102u, "sequence and logical flags");

  /* the next experiment, properly marked, has its parity again */
  send_measure(1, NULL, 0);
  send_data(0, logical_qubit, 1);
  expect_pair(0, 0, 1, 1, 2, "marked experiment after a sequence-opened one");
  send_trailer(2);
  expect_logical(1, 1, 0, 1, 1, "marked experiment after a sequence-opened one");

  /* sequence-opened, then closed by a first mark; the marked one keeps its parity */
  send_measure(0, NULL, 0);
  send_measure(1, NULL, 0);
  send_data(0, logical_qubit, 1);
  expect_pair(0, 0, 0, 0, 2, "sequence-opened experiment closed by a first mark");
  expect_pair(1, 0, 1, 1, 2, "experiment opened by that first mark");
  expect_register(RDO_REG_SEQUENCE_ERRS, 3, "sequence errors");
  send_trailer(2);
  send_trailer(2);
  expect_logical(0, 0, 0, 0, 2, "closed by a first mark");
  expect_logical(1, 1, 0, 1, 3, "opened by that first mark");

  /* without a decoder the raw result is untrusted too */
  rdo_model_set_ctrl(0);
  rdo_model_set_next_exp(NEXT_Z_NO_RESET);
  send_measure(0, NULL, 0);
  send_measure(0, NULL, 0);
  send_data(0, logical_qubit, 1);
  expect_logical(0, 0, 1, 0, 4, "sequence-opened measure experiment without a decoder");
  expect_register(RDO_REG_SEQUENCE_ERRS, 4, "sequence errors");
}

static void test_sequence_opened_data(void) {
  const int logical_qubit[] = {0};
  const int no_flips[] = {0};
  const int z_flips[] = {1};

  load_simple_table(0, 0);

  /* unmarked data readout with none open: one-round experiment without raw parity */
  rdo_model_set_next_exp(NEXT_Z_RESET);
  send_data(0, logical_qubit, 1);
  expect_round(0, UINT64_C(1) << 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "sequence-opened data");
  expect_pair(0, 1, 0, 0, 1, "sequence-opened data readout");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "sequence error");
  send_decoder(no_flips, z_flips, 1, 1);
  expect_logical(1, 0, 1, 0, 0, "sequence-opened data readout");
  expect_register(RDO_REG_PAIRING_ERRS, 0, "no pairing error");

  /* the same readout with the first mark is trusted */
  send_data(1, logical_qubit, 1);
  expect_round(0, UINT64_C(1) << 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "marked data");
  expect_pair(0, 1, 1, 1, 1, "marked one-round experiment");
  expect_register(RDO_REG_SEQUENCE_ERRS, 1, "no sequence error for a marked data readout");
  send_decoder(no_flips, z_flips, 1, 1);
  expect_logical(0, 1, 1, 1, 1, "marked one-round experiment");

  /* two in a row, both untrusted */
  send_data(0, logical_qubit, 1);
  expect_round(0, UINT64_C(1) << 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "first of two");
  send_data(0, NULL, 0);
  expect_round(0, 0, RDO_MARK_FIRST | RDO_MARK_FINAL, "second of two");
  expect_pair(0, 1, 0, 0, 1, "first of two");
  expect_pair(1, 1, 0, 0, 1, "second of two");
  expect_register(RDO_REG_SEQUENCE_ERRS, 3, "sequence errors");
  send_trailer(1);
  send_trailer(1);
  expect_logical(0, 0, 1, 0, 2, "first of two");
  expect_logical(0, 0, 1, 0, 3, "second of two");

  /* without a decoder */
  rdo_model_set_ctrl(0);
  send_data(0, logical_qubit, 1);
  expect_no_round("no round without a decoder");
  expect_logical(0, 0, 1, 0, 4, "sequence-opened data readout without a decoder");
  send_data(1, logical_qubit, 1);
  expect_logical(1, 1, 1, 1, 5, "marked data readout without a decoder");
  expect_register(RDO_REG_SEQUENCE_ERRS, 4, "sequence errors");
}

int rdo_model_selftest(const char *name, int seed) {
  test_name = name;
  failures = 0;
  random_state = (uint64_t)(uint32_t)seed * UINT64_C(0x100000001B3);
  rdo_model_reset();

  if (strcmp(name, "discrimination") == 0) {
    test_discrimination();
  } else if (strcmp(name, "extreme_coefficients") == 0) {
    test_extreme_coefficients();
  } else if (strcmp(name, "reset_mode") == 0) {
    test_reset_mode();
  } else if (strcmp(name, "no_reset_mode") == 0) {
    test_no_reset_mode();
  } else if (strcmp(name, "missing_measure") == 0) {
    test_missing_measure();
  } else if (strcmp(name, "data_readout") == 0) {
    test_data_readout();
  } else if (strcmp(name, "damaged_data") == 0) {
    test_damaged_data();
  } else if (strcmp(name, "experiments") == 0) {
    test_experiments();
  } else if (strcmp(name, "pairing") == 0) {
    test_pairing();
  } else if (strcmp(name, "feedback") == 0) {
    test_feedback();
  } else if (strcmp(name, "generator") == 0) {
    test_generator(seed);
  } else if (strcmp(name, "counters_reset") == 0) {
    test_counters_reset();
  } else if (strcmp(name, "no_decoder") == 0) {
    test_no_decoder();
  } else if (strcmp(name, "no_decoder_owed") == 0) {
    test_no_decoder_owed();
  } else if (strcmp(name, "sequence_opened_measure") == 0) {
    test_sequence_opened_measure();
  } else if (strcmp(name, "sequence_opened_data") == 0) {
    test_sequence_opened_data();
  } else {
    printf("unknown self-test %s\n", name);
    failures = 1;
  }

  rdo_model_reset();
  fflush(stdout);
  return failures;
}
