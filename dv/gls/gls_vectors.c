/* Input beats and expected output beats of one experiment, from the reference model */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gls_output.h"
#include "ufd_model.h"

#define BEATS_PER_ROUND 4

/* Beat words as the bench reads them: bits 31:0 TDATA, bit 32 TLAST, bits 34:33 TUSER */
static unsigned long long beat_word(uint32_t data, int last, int user) {
  return (unsigned long long)data | ((unsigned long long)(last & 1) << 32) |
         ((unsigned long long)(user & 3) << 33);
}

int main(int argc, char **argv) {
  int seed;
  int rounds;
  double p;
  const char *folder;
  FILE *input_file;
  FILE *expected_file;
  FILE *count_file;
  int input_beats = 0;
  int expected_beats = 0;
  int records = 0;
  int flip_records = 0;
  int frame_bits = 0;
  int data;
  int user;
  int last;

  if (argc != 5) {
    fprintf(stderr, "usage: %s SEED ROUNDS P FOLDER\n", argv[0]);
    return 1;
  }
  seed = atoi(argv[1]);
  rounds = atoi(argv[2]);
  p = atof(argv[3]);
  folder = argv[4];
  if (rounds < 1 || rounds > 65535 || p < 0.0 || p > 0.5) {
    fprintf(stderr, "rounds must be 1 to 65535 and p 0 to 0.5\n");
    return 1;
  }

  /* The block leaves reset with CTRL at its reset value, and so does the model */
  ufd_model_reset();
  ufd_noise_experiment(seed, rounds, p, p);

  input_file = open_output(folder, "input.memh");
  for (int round = 0; round < rounds; round++) {
    uint32_t words[BEATS_PER_ROUND];
    int marks = (round == 0 ? 1 : 0) | (round == rounds - 1 ? 2 : 0);
    ufd_noise_round(round, words);
    for (int beat = 0; beat < BEATS_PER_ROUND; beat++) {
      int beat_last = beat == BEATS_PER_ROUND - 1;
      ufd_model_beat((int)words[beat], beat_last, marks);
      fprintf(input_file, "%09llx\n", beat_word(words[beat], beat_last, marks));
      input_beats++;
    }
  }
  fclose(input_file);

  expected_file = open_output(folder, "expected.memh");
  while (ufd_model_out_pop(&data, &user, &last)) {
    uint32_t word = (uint32_t)data;
    fprintf(expected_file, "%09llx\n", beat_word(word, last, user));
    expected_beats++;
    if (user == 0) {
      records++;
      flip_records += (word >> 16 & 3) != 0;
    } else if (!last) {
      for (uint32_t bits = word; bits != 0; bits &= bits - 1) {
        frame_bits++;
      }
    }
  }
  fclose(expected_file);

  count_file = open_output(folder, "counts.memh");
  fprintf(count_file, "%08x\n%08x\n%08x\n", (unsigned)input_beats, (unsigned)expected_beats,
          (unsigned)rounds);
  fclose(count_file);

  printf("seed %d, %d rounds at p = q = %g: %d input beats, %d expected beats "
         "(%d records, %d with a flip, %d frame bits set)\n",
         seed, rounds, p, input_beats, expected_beats, records, flip_records, frame_bits);
  return expected_beats > 0 ? 0 : 1;
}
