/* Readout signal generator and the calibration that matches it */
#include <math.h>
#include <string.h>

#include "ufd_rdo_model_int.h"

#define SAMPLE_MAX 32767
#define SAMPLE_MIN (-32768)
#define COEF_TARGET 2000.0
#define COEF_MASK 0xFFFu
#define OFFSET_MASK 0x0FFFFFFFu
#define TWO_PI 6.283185307179586

struct qubit_signal {
  double centre[3][2];
  double sigma;
  int feedback_enables;
};

static struct qubit_signal signals[2][RDO_DATA_QUBITS];
static double leak_chance;
static int initialized;

static int spare_valid;
static double spare_normal;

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

static double uniform_between(double low, double high) {
  return low + (high - low) * uniform();
}

/* Box-Muller, keeping the second value of each pair */
static double normal(void) {
  double radius;
  double angle;
  double u;

  if (spare_valid) {
    spare_valid = 0;
    return spare_normal;
  }
  do {
    u = uniform();
  } while (u <= 0.0);
  radius = sqrt(-2.0 * log(u));
  angle = TWO_PI * uniform();
  spare_normal = radius * sin(angle);
  spare_valid = 1;
  return radius * cos(angle);
}

static int clip_sample(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > SAMPLE_MAX) {
    return SAMPLE_MAX;
  }
  if (rounded < SAMPLE_MIN) {
    return SAMPLE_MIN;
  }
  return (int)rounded;
}

void rdo_gen_init(int seed, double spread, double leak_probability) {
  uint64_t state = (uint64_t)(uint32_t)seed ^ UINT64_C(0x52444F47454E3031);

  for (int word = 0; word < 4; word++) {
    generator_state[word] = splitmix64(&state);
  }
  spare_valid = 0;
  leak_chance = leak_probability;

  for (int kind = 0; kind < 2; kind++) {
    for (int qubit = 0; qubit < RDO_DATA_QUBITS; qubit++) {
      struct qubit_signal *entry = &signals[kind][qubit];
      double middle_i = uniform_between(-1500.0, 1500.0);
      double middle_q = uniform_between(-1500.0, 1500.0);
      double half_i = uniform_between(2500.0, 5000.0);
      double half_q = uniform_between(-0.3, 0.3) * half_i;
      double half_length = sqrt(half_i * half_i + half_q * half_q);

      entry->centre[0][0] = middle_i - half_i;
      entry->centre[0][1] = middle_q - half_q;
      entry->centre[1][0] = middle_i + half_i;
      entry->centre[1][1] = middle_q + half_q;

      /* leaked well off the 0-1 axis, on positive Q */
      entry->centre[RDO_STATE_LEAKED][0] = middle_i + uniform_between(-0.5, 0.5) * half_i;
      entry->centre[RDO_STATE_LEAKED][1] = middle_q + uniform_between(3.5, 4.5) * half_length;

      entry->sigma = spread * half_length;
      entry->feedback_enables = kind == RDO_KIND_MEASURE ? 0x6 : (int)(next_random() & 0x7u);
    }
  }
  initialized = 1;
}

static void ensure_initialized(void) {
  if (!initialized) {
    rdo_gen_init(1, 0.3, 0.0);
  }
}

static int valid_qubit(int kind, int qubit) {
  int qubits = kind == RDO_KIND_DATA ? RDO_DATA_QUBITS : RDO_MEASURE_QUBITS;
  return (kind == RDO_KIND_MEASURE || kind == RDO_KIND_DATA) && qubit >= 0 && qubit < qubits;
}

/* Line a I + b Q + c through a point, with a and b scaled up to the coefficient range */
static void scaled_line(double normal_i, double normal_q, double point_i, double point_q,
                        uint32_t *coefficient_word, uint32_t *offset_word) {
  double largest = fmax(fabs(normal_i), fabs(normal_q));
  long a = lround(normal_i * COEF_TARGET / largest);
  long b = lround(normal_q * COEF_TARGET / largest);
  long c = -lround((double)a * point_i + (double)b * point_q);

  *coefficient_word = ((uint32_t)a & COEF_MASK) | (((uint32_t)b & COEF_MASK) << 16);
  *offset_word = (uint32_t)c & OFFSET_MASK;
}

void rdo_gen_cal_entry(int kind, int qubit, uint32_t *words) {
  const struct qubit_signal *entry;
  double middle_i;
  double middle_q;
  double half_i;
  double half_q;
  double away_i;
  double away_q;
  double near;
  double far;
  double threshold;

  ensure_initialized();
  memset(words, 0, RDO_CAL_WORDS * sizeof(uint32_t));
  if (!valid_qubit(kind, qubit)) {
    return;
  }
  entry = &signals[kind][qubit];

  /* f0: perpendicular bisector of the 0 and 1 centres */
  middle_i = 0.5 * (entry->centre[0][0] + entry->centre[1][0]);
  middle_q = 0.5 * (entry->centre[0][1] + entry->centre[1][1]);
  half_i = entry->centre[1][0] - middle_i;
  half_q = entry->centre[1][1] - middle_q;
  scaled_line(half_i, half_q, middle_i, middle_q, &words[0], &words[1]);

  /* f1: across the axis towards the leaked centre, halfway between it and the nearer of 0 and 1 */
  away_i = entry->centre[RDO_STATE_LEAKED][0] - middle_i;
  away_q = entry->centre[RDO_STATE_LEAKED][1] - middle_q;
  near = fabs(half_i * away_i + half_q * away_q);
  far = away_i * away_i + away_q * away_q;
  threshold = 0.5 * (near + far) / far;
  scaled_line(away_i, away_q, middle_i + threshold * away_i, middle_q + threshold * away_q,
              &words[2], &words[3]);

  words[3] |= 1u << RDO_CAL_LEAK_EN_BIT;
  words[3] |= (uint32_t)entry->feedback_enables << RDO_CAL_FEEDBACK_EN_BIT;
}

int rdo_gen_state(void) {
  ensure_initialized();
  if (uniform() < leak_chance) {
    return RDO_STATE_LEAKED;
  }
  return (int)(next_random() >> 63);
}

void rdo_gen_result(int kind, int qubit, int state, int *i, int *q) {
  const struct qubit_signal *entry;

  ensure_initialized();
  if (!valid_qubit(kind, qubit) || state < 0 || state > RDO_STATE_LEAKED) {
    *i = 0;
    *q = 0;
    return;
  }
  entry = &signals[kind][qubit];
  *i = clip_sample(entry->centre[state][0] + entry->sigma * normal());
  *q = clip_sample(entry->centre[state][1] + entry->sigma * normal());
}
