/* Calibration, readouts, decoder beats and expected outputs of the readout gate-level test */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "gls_output.h"
#include "ufd_rdo_model.h"
#include "ufd_rdo_regs.h"

#define CAL_WORDS 4
#define MEASURE_BEATS 60
#define DATA_BEATS 61
#define TRAILER_BEATS 9
#define MAX_MEASURE_READOUTS 3
#define SPREAD 0.3
#define LEAK_PROBABILITY 0.05

static const uint32_t cal_writable[CAL_WORDS] = {0x0FFF0FFFu, 0x0FFFFFFFu, 0x0FFF0FFFu, 0xFFFFFFFFu};

/* Calibration words read back after the table is written: kind, qubit, word */
static const int cal_reads[][3] = {{0, 0, 0}, {0, 1, 1},   {0, 2, 2},   {0, 3, 3},
                                   {1, 117, 3}, {1, 118, 2}, {1, 119, 1}, {1, 120, 0}};

/* Registers compared after the last logical result */
static const int checked_registers[] = {
    UFD_RDO_CTRL,          UFD_RDO_CODEWORDS,      UFD_RDO_FLAGS,         UFD_RDO_LOGICAL,
    UFD_RDO_READOUTS,      UFD_RDO_RESULTS_0,      UFD_RDO_RESULTS_1,     UFD_RDO_RESULTS_LEAKED,
    UFD_RDO_CODEWORDS_SENT, UFD_RDO_FRAMING_ERRS,  UFD_RDO_SEQUENCE_ERRS, UFD_RDO_PAIRING_ERRS,
    UFD_RDO_LOGICAL_RESULTS};

/* Choices of the bench itself, apart from the signal generator's stream */
static uint64_t bench_state;

static uint32_t bench_random(void) {
  bench_state ^= bench_state << 13;
  bench_state ^= bench_state >> 7;
  bench_state ^= bench_state << 17;
  return (uint32_t)(bench_state >> 16);
}

static uint32_t result_word(int kind, int qubit) {
  int i;
  int q;
  rdo_gen_result(kind, qubit, rdo_gen_state(), &i, &q);
  rdo_model_result(i, q);
  return (uint32_t)(uint16_t)i | (uint32_t)(uint16_t)q << 16;
}

/* One readout into the model and the beat file: TUSER in bits 67:65, TLAST in bit 64 */
static int send_readout(FILE *file, int kind, int first) {
  int beats = kind == RDO_KIND_DATA ? DATA_BEATS : MEASURE_BEATS;
  int qubits = kind == RDO_KIND_DATA ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;

  rdo_model_readout_begin(kind, first);
  for (int beat = 0; beat < beats; beat++) {
    uint32_t low = result_word(kind, 2 * beat);
    uint32_t high = 2 * beat + 1 < qubits ? result_word(kind, 2 * beat + 1) : bench_random();
    int user = beat == 0 ? (first << 2 | kind << 1 | 1) : (int)(bench_random() & 6u);
    int last = beat == beats - 1;
    fprintf(file, "%x%08x%08x\n", (unsigned)(user << 1 | last), (unsigned)high, (unsigned)low);
  }
  rdo_model_readout_end(0);
  return beats;
}

/* One record per round with random flips, then the trailer; TUSER in bit 33, TLAST in bit 32 */
static int send_decoder_beats(FILE *file, int rounds) {
  for (int round = 0; round < rounds; round++) {
    uint32_t data = (uint32_t)round | (bench_random() & 3u) << 16;
    rdo_model_decoder_beat(data, 0, 0);
    fprintf(file, "0%08x\n", (unsigned)data);
  }
  for (int beat = 0; beat < TRAILER_BEATS; beat++) {
    int last = beat == TRAILER_BEATS - 1;
    uint32_t data = last ? (uint32_t)rounds : bench_random();
    rdo_model_decoder_beat(data, 1, last);
    fprintf(file, "%x%08x\n", 2 | last, (unsigned)data);
  }
  return rounds + TRAILER_BEATS;
}

int main(int argc, char **argv) {
  int seed;
  int experiments;
  const char *folder;
  FILE *file;
  FILE *plan;
  FILE *beats_file;
  FILE *decoder_file;
  uint32_t ctrl;
  uint32_t codewords;
  int input_beats = 0;
  int decoder_beats = 0;
  int feedback_beats = 0;
  int round_beats = 0;
  int logical_results = 0;
  int kind;
  int group;
  int codeword_bits;
  int mask;
  uint32_t round[4];
  int user;
  int outcome;
  int raw;
  int basis;
  int ok;
  int experiment;

  if (argc != 4) {
    fprintf(stderr, "usage: %s SEED EXPERIMENTS FOLDER\n", argv[0]);
    return 1;
  }
  seed = atoi(argv[1]);
  experiments = atoi(argv[2]);
  folder = argv[3];
  if (experiments < 1 || experiments > 16) {
    fprintf(stderr, "experiments must be 1 to 16\n");
    return 1;
  }
  bench_state = UINT64_C(0x9E3779B97F4A7C15) ^ (uint64_t)(uint32_t)seed << 20;
  rdo_gen_init(seed, SPREAD, LEAK_PROBABILITY);
  rdo_model_reset();

  /* Calibration with junk in the bits that ignore writes */
  file = open_output(folder, "cal.memh");
  for (int cal_kind = 0; cal_kind < 2; cal_kind++) {
    int qubits = cal_kind == RDO_KIND_DATA ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;
    for (int qubit = 0; qubit < qubits; qubit++) {
      uint32_t words[CAL_WORDS];
      rdo_gen_cal_entry(cal_kind, qubit, words);
      for (int word = 0; word < CAL_WORDS; word++) {
        uint32_t value = words[word] | (bench_random() & ~cal_writable[word]);
        unsigned address = (unsigned)(cal_kind << 9 | qubit << 2 | word);
        rdo_model_write_cal_word(cal_kind, qubit, word, value);
        fprintf(file, "%03x%08x\n", address, (unsigned)value);
      }
    }
  }
  fclose(file);

  file = open_output(folder, "cal_reads.memh");
  for (size_t read = 0; read < sizeof cal_reads / sizeof cal_reads[0]; read++) {
    unsigned address = (unsigned)(cal_reads[read][0] << 9 | cal_reads[read][1] << 2 | cal_reads[read][2]);
    fprintf(file, "%03x%08x\n", address,
            (unsigned)rdo_model_read_cal_word(cal_reads[read][0], cal_reads[read][1], cal_reads[read][2]));
  }
  fclose(file);

  ctrl = UFD_RDO_CTRL_FEEDBACK_EN_MASK | UFD_RDO_CTRL_DECODER_EN_MASK |
         (bench_random() & UFD_RDO_CTRL_LEAK_VALUE_MASK);
  codewords = bench_random() & UFD_RDO_CODEWORDS_MASK;
  rdo_model_set_ctrl(ctrl);
  rdo_model_set_codewords(codewords);

  /* Experiments: NEXT_EXP, beat counts and round count of each */
  plan = open_output(folder, "experiments.memh");
  beats_file = open_output(folder, "beats.memh");
  decoder_file = open_output(folder, "decoder.memh");
  for (int number = 0; number < experiments; number++) {
    uint32_t next_exp = bench_random() & 3u;
    int measure_readouts = 1 + (int)(bench_random() % MAX_MEASURE_READOUTS);
    int beats = 0;
    int sent;
    rdo_model_set_next_exp(next_exp);
    for (int readout = 0; readout < measure_readouts; readout++) {
      beats += send_readout(beats_file, RDO_KIND_MEASURE, readout == 0);
    }
    beats += send_readout(beats_file, RDO_KIND_DATA, 0);
    sent = send_decoder_beats(decoder_file, measure_readouts + 1);
    fprintf(plan, "%08x\n%08x\n%08x\n%08x\n", (unsigned)next_exp, (unsigned)beats, (unsigned)sent,
            (unsigned)(measure_readouts + 1));
    input_beats += beats;
    decoder_beats += sent;
  }
  fclose(plan);
  fclose(beats_file);
  fclose(decoder_file);

  /* Expected outputs */
  file = open_output(folder, "feedback.memh");
  while (rdo_model_feedback_pop(&kind, &group, &codeword_bits, &mask)) {
    fprintf(file, "%07x\n", (unsigned)(kind << 25 | group << 20 | codeword_bits << 4 | mask));
    feedback_beats++;
  }
  fclose(file);

  file = open_output(folder, "rounds.memh");
  while (rdo_model_round_pop(round, &user)) {
    for (int beat = 0; beat < 4; beat++) {
      fprintf(file, "%x%08x\n", (unsigned)(user << 1 | (beat == 3)), (unsigned)round[beat]);
      round_beats++;
    }
  }
  fclose(file);

  file = open_output(folder, "logical.memh");
  while (rdo_model_logical_pop(&outcome, &raw, &basis, &ok, &experiment)) {
    fprintf(file, "%05x\n",
            (unsigned)(experiment << 4 | ok << 3 | basis << 2 | raw << 1 | outcome));
    logical_results++;
  }
  fclose(file);

  file = open_output(folder, "registers.memh");
  for (size_t index = 0; index < sizeof checked_registers / sizeof checked_registers[0]; index++) {
    fprintf(file, "%02x%08x\n", (unsigned)checked_registers[index],
            (unsigned)rdo_model_register(checked_registers[index]));
  }
  fclose(file);

  file = open_output(folder, "counts.memh");
  fprintf(file, "%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n",
          (unsigned)experiments, (unsigned)((RDO_DATA_QUBITS + RDO_MEASURE_QUBITS) * CAL_WORDS),
          (unsigned)(sizeof cal_reads / sizeof cal_reads[0]), (unsigned)input_beats,
          (unsigned)decoder_beats, (unsigned)feedback_beats, (unsigned)round_beats,
          (unsigned)logical_results,
          (unsigned)(sizeof checked_registers / sizeof checked_registers[0]), (unsigned)ctrl,
          (unsigned)codewords);
  fclose(file);

  printf("seed %d, %d experiments: %d result beats, %d decoder beats, %d feedback beats, "
         "%d round beats, %d logical results, CTRL %x, CODEWORDS %06x\n",
         seed, experiments, input_beats, decoder_beats, feedback_beats, round_beats,
         logical_results, (unsigned)ctrl, (unsigned)codewords);
  return feedback_beats > 0 && round_beats > 0 && logical_results == experiments ? 0 : 1;
}
