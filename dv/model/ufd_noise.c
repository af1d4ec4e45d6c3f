/* Phenomenological noise experiments and the global Union-Find decoder over them */
#include <stdlib.h>
#include <string.h>

#include "ufd_model_int.h"

struct noise_experiment {
  int rounds;
  int allocated;
  uint64_t *outcome[2];
  uint8_t errors[2][UFD_QUBITS];
};

static struct noise_experiment noise;
static struct ufd_decoder global_decoder;
static uint64_t *global_rows;
static int global_rows_allocated;

/* xoshiro256** seeded through splitmix64 */
static uint64_t generator_state[4];

static uint64_t splitmix64(uint64_t *state) {
  uint64_t value = (*state += UINT64_C(0x9E3779B97F4A7C15));
  value = (value ^ (value >> 30)) * UINT64_C(0xBF58476D1CE4E5B9);
  value = (value ^ (value >> 27)) * UINT64_C(0x94D049BB133111EB);
  return value ^ (value >> 31);
}

static uint64_t rotate_left(uint64_t value, int shift) {
  return (value << shift) | (value >> (64 - shift));
}

static uint64_t next_random(void) {
  uint64_t *state = generator_state;
  uint64_t result = rotate_left(state[1] * 5, 7) * 9;
  uint64_t shifted = state[1] << 17;

  state[2] ^= state[0];
  state[3] ^= state[1];
  state[1] ^= state[2];
  state[0] ^= state[3];
  state[2] ^= shifted;
  state[3] = rotate_left(state[3], 45);
  return result;
}

static double uniform(void) {
  return (double)(next_random() >> 11) * (1.0 / 9007199254740992.0);
}

static void seed_generator(int seed) {
  uint64_t state = (uint64_t)(uint32_t)seed;
  for (int word = 0; word < 4; word++) {
    generator_state[word] = splitmix64(&state);
  }
}

void ufd_noise_experiment(int seed, int rounds, double p, double q) {
  const struct ufd_lattice *graph = ufd_lattice();
  uint64_t detectors_of[2][UFD_QUBITS];
  uint64_t syndrome[2] = {0, 0};

  if (rounds < 0) {
    rounds = 0;
  }
  if (rounds > noise.allocated) {
    for (int basis = 0; basis < 2; basis++) {
      free(noise.outcome[basis]);
      noise.outcome[basis] = calloc((size_t)rounds, sizeof(uint64_t));
      if (noise.outcome[basis] == NULL) {
        abort();
      }
    }
    noise.allocated = rounds;
  }
  noise.rounds = rounds;
  memset(noise.errors, 0, sizeof(noise.errors));

  /* stabilizers touching each qubit */
  memset(detectors_of, 0, sizeof(detectors_of));
  for (int basis = 0; basis < 2; basis++) {
    for (int detector = 0; detector < UFD_DETECTORS; detector++) {
      for (int corner = 0; corner < 4; corner++) {
        int qubit = graph->qubit[basis][detector][corner];
        if (qubit >= 0) {
          detectors_of[basis][qubit] |= UINT64_C(1) << detector;
        }
      }
    }
  }

  seed_generator(seed);
  for (int round = 0; round < rounds; round++) {
    for (int basis = 0; basis < 2; basis++) {
      uint64_t measured;
      for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
        if (uniform() < p) {
          noise.errors[basis][qubit] ^= 1;
          syndrome[basis] ^= detectors_of[basis][qubit];
        }
      }
      measured = syndrome[basis];
      if (round < rounds - 1) {
        for (int detector = 0; detector < UFD_DETECTORS; detector++) {
          if (uniform() < q) {
            measured ^= UINT64_C(1) << detector;
          }
        }
      }
      noise.outcome[basis][round] = measured;
    }
  }
}

void ufd_noise_round(int round, uint32_t *beats) {
  uint64_t outcome_x = ufd_noise_outcome(UFD_BASIS_X, round);
  uint64_t outcome_z = ufd_noise_outcome(UFD_BASIS_Z, round);

  beats[0] = (uint32_t)outcome_x;
  beats[1] = (uint32_t)(outcome_x >> 32);
  beats[2] = (uint32_t)outcome_z;
  beats[3] = (uint32_t)(outcome_z >> 32);
}

int ufd_noise_logical(int basis) {
  const struct ufd_lattice *graph = ufd_lattice();
  int parity = 0;

  basis &= 1;
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    parity ^= noise.errors[basis][qubit] & graph->logical[basis][qubit];
  }
  return parity;
}

int ufd_noise_rounds(void) {
  return noise.rounds;
}

uint64_t ufd_noise_outcome(int basis, int round) {
  if (round < 0 || round >= noise.rounds) {
    return 0;
  }
  return noise.outcome[basis & 1][round];
}

void ufd_noise_errors(int basis, uint8_t *errors) {
  memcpy(errors, noise.errors[basis & 1], UFD_QUBITS);
}

/* Uses the weights of the current configuration, with no predecoder, queue limit or step limit */
int ufd_global_decode(int basis) {
  const struct ufd_lattice *graph = ufd_lattice();
  struct ufd_decode_params params;
  struct ufd_cfg cfg;
  int flip = 0;

  basis &= 1;
  if (noise.rounds < 1) {
    return 0;
  }
  if (noise.rounds > global_rows_allocated) {
    free(global_rows);
    global_rows = calloc((size_t)noise.rounds, sizeof(uint64_t));
    if (global_rows == NULL) {
      abort();
    }
    global_rows_allocated = noise.rounds;
  }
  for (int round = 0; round < noise.rounds; round++) {
    global_rows[round] = ufd_noise_outcome(basis, round) ^ ufd_noise_outcome(basis, round - 1);
  }

  ufd_model_get_cfg(&cfg);
  memset(&params, 0, sizeof(params));
  params.basis = basis;
  params.layers = noise.rounds;
  params.open_top = 0;
  ufd_params_from_cfg(&params, &cfg);
  params.predecoder = 0;
  if (ufd_decoder_run(&global_decoder, &params, global_rows) != 0) {
    return -1;
  }

  for (int index = 0; index < global_decoder.correction_count; index++) {
    int dir = global_decoder.correction[index].dir;
    int detector = global_decoder.correction[index].vertex % UFD_LAYER_STRIDE;
    if (dir >= UFD_DIR_NW && dir <= UFD_DIR_SE) {
      flip ^= graph->logical[basis][graph->qubit[basis][detector][dir - UFD_DIR_NW]];
    }
  }
  return flip;
}

/* Last global decode, for the self-tests */
const struct ufd_decoder *ufd_global_decoder(void) {
  return &global_decoder;
}
