// =============================================================================
// dm_float_dpi.c : DPI-C glue for the double-precision receiver
// =============================================================================
#include <math.h>
#include <stdint.h>
#include <stdlib.h>

#include "svdpi.h"

#include "dm_chan.h"
#include "dm_dpi.h"
#include "dm_float.h"

#define LANES_MAX 224
#define Y_BITS    10
#define ENTRY_MAX 32767
#define ENTRY_MIN (-32768)

static unsigned vec_get(const svBitVecVal *v, int lsb, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((v[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static int bit_errors(int seen, int sent) {
  int differ = seen ^ sent;
  return (differ & 1) + ((differ >> 1) & 1);
}

// -----------------------------------------------------------------------------
// Receiver on the testbench channel
// -----------------------------------------------------------------------------
// Each fed vector keeps the testbench tag (its lane cycle) and the index of
// its first transmitted symbol until the receiver has decided it.
typedef struct {
  int64_t tag;
  int64_t first;
} fed_vector_t;

static dm_float_t   *receiver;
static int           receiver_lanes;
static int           receiver_states;
static int           ideal_adc;
static fed_vector_t *fed;
static int64_t       fed_count;
static int           fed_size;

// The eight-state receiver decides on the MMSE design for 1 + alpha D +
// beta D^2 with its 64-entry table and is not trained.
static int open_receiver(int lanes, int cursor, double alpha, double beta, int states,
                         int precoder) {
  dm_chan_t *chan = dm_dpi_chan();
  int        failed;

  dm_float_free(receiver);
  free(fed);
  receiver = NULL;
  fed      = NULL;
  if (!chan || dm_chan_lanes(chan) != lanes) return -1;
  receiver = dm_float_create(lanes);
  if (!receiver) return -1;
  if (states == 8)
    failed = dm_float_design2(receiver, chan, cursor, alpha, beta);
  else
    failed = dm_float_design(receiver, chan, cursor, alpha);
  if (failed) return -1;
  dm_float_set_precoder(receiver, precoder);
  dm_float_train_clear(receiver);

  receiver_lanes  = lanes;
  receiver_states = states;
  fed_size        = dm_float_delay(receiver) + 4;
  fed             = (fed_vector_t *)calloc((size_t)fed_size, sizeof(*fed));
  fed_count       = 0;
  return fed ? 0 : -1;
}

int tb_float_open(int lanes, int cursor, double alpha, int precoder) {
  return open_receiver(lanes, cursor, alpha, 0.0, 4, precoder);
}

int tb_float_open8(int lanes, int cursor, double alpha, double beta, int precoder) {
  return open_receiver(lanes, cursor, alpha, beta, 8, precoder);
}

void tb_float_restart(void) {
  dm_float_reset(receiver);
  fed_count = 0;
}

// The receiver takes the channel's ideal-ADC reference instead of the ADC
// input, for a lane that calibrates its own slices
int tb_float_ideal_adc(int on) {
  dm_chan_t *chan = dm_dpi_chan();
  if (!chan || dm_chan_set_reference(chan, on)) return -1;
  ideal_adc = on != 0;
  return 0;
}

int tb_float_train_apply(void) { return dm_float_train_apply(receiver); }
int tb_float_delay(void) { return dm_float_delay(receiver); }

// Feeds the ADC input of the channel's last step, or its reference. With
// train set, the FFE output that step completes adds to the level training.
// Returns 1 when a vector was decided, with its tag and its bit errors
// against the source bits (-1 when a symbol has left the history).
int tb_float_feed(int64_t tag, int64_t first, int train, int64_t *decided_tag, int *errors) {
  dm_chan_t *chan = dm_dpi_chan();
  double     analog[LANES_MAX];
  double     y[LANES_MAX];
  int        sent[LANES_MAX];
  int        bits[LANES_MAX];
  int64_t    decided;

  *decided_tag = -1;
  *errors      = 0;
  if (!ideal_adc || dm_chan_last_reference(chan, analog)) dm_chan_last_analog(chan, analog);
  fed[fed_count % fed_size].tag   = tag;
  fed[fed_count % fed_size].first = first;
  fed_count++;

  int result = receiver_states == 8
                   ? dm_float_mlse8_step(receiver, analog, y, &decided, NULL, bits)
                   : dm_float_mlse_step(receiver, analog, y, &decided, NULL, bits);
  if (result >= 1 && train && receiver_states != 8) {
    int64_t start = fed[(fed_count - 2) % fed_size].first;
    for (int q = 0; q < receiver_lanes; q++) sent[q] = dm_chan_tx_symbol(chan, start + q);
    int previous = dm_chan_tx_symbol(chan, start - 1);
    if (previous >= 0) dm_float_train(receiver, y, sent, previous, receiver_lanes);
  }
  if (result < 2) return 0;

  const fed_vector_t *vector = &fed[decided % fed_size];
  *decided_tag = vector->tag;
  for (int q = 0; q < receiver_lanes; q++) {
    int expected = dm_chan_tx_bits(chan, vector->first + q);
    if (expected < 0) {
      *errors = -1;
      return 1;
    }
    *errors += bit_errors(bits[q], expected);
  }
  return 1;
}

// -----------------------------------------------------------------------------
// Level table of the lane from its early-tap y
// -----------------------------------------------------------------------------
static double  lane_sum[DM_FLOAT_LEVELS];
static int64_t lane_count[DM_FLOAT_LEVELS];

void tb_ber_level_clear(void) {
  for (int i = 0; i < DM_FLOAT_LEVELS; i++) {
    lane_sum[i]   = 0.0;
    lane_count[i] = 0;
  }
}

// y holds the lanes of one vector, position p being transmitted symbol
// first + p. Returns -1 when a symbol has left the history.
int tb_ber_level_add(int64_t first, const svBitVecVal *y) {
  dm_chan_t *chan     = dm_dpi_chan();
  int        previous = dm_chan_tx_symbol(chan, first - 1);
  if (previous < 0) return -1;
  for (int p = 0; p < receiver_lanes; p++) {
    int current = dm_chan_tx_symbol(chan, first + p);
    if (current < 0) return -1;
    unsigned raw   = vec_get(y, Y_BITS * p, Y_BITS);
    int      value = (int)(raw ^ (1u << (Y_BITS - 1))) - (1 << (Y_BITS - 1));
    lane_sum[4 * current + previous] += value;
    lane_count[4 * current + previous]++;
    previous = current;
  }
  return 0;
}

int64_t tb_ber_level_count(int index) { return lane_count[index & (DM_FLOAT_LEVELS - 1)]; }

// Entry in 1/64 LSB, rounded and saturated to 16 bits
int tb_ber_level_entry(int index) {
  index &= DM_FLOAT_LEVELS - 1;
  if (!lane_count[index]) return 0;
  double entry = floor(64.0 * lane_sum[index] / (double)lane_count[index] + 0.5);
  if (entry > ENTRY_MAX) entry = ENTRY_MAX;
  if (entry < ENTRY_MIN) entry = ENTRY_MIN;
  return (int)entry;
}

// -----------------------------------------------------------------------------
// Two-tap design for the lane
// -----------------------------------------------------------------------------
// Integer form of the MMSE design for 1 + alpha D + beta D^2, quantized by
// the rules of the one-tap design of the channel model: 10-bit taps with a
// main tap of 256 unless another tap would pass 500, the largest table entry
// 400 or the largest step between adjacent current levels 144. The level
// scale is the least-squares gain of the table against -3, -1, +1 and +3.
#define DESIGN_TAP_LIMIT 500.0
#define DESIGN_Y_PEAK    400.0
#define DESIGN_Y_STEP    144.0

static int    design2_coef[DM_CHAN_TAPS];
static int    design2_scale;
static double design2_table[DM_FLOAT_LEVELS64];

static double largest_step64(const double *table) {
  double step = 0.0;
  for (int a = 0; a < 3; a++)
    for (int rest = 0; rest < 16; rest++)
      step = fmax(step, fabs(table[16 * (a + 1) + rest] - table[16 * a + rest]));
  return step;
}

int tb_chan_design_target2(int cursor, double alpha, double beta) {
  static const double level[4] = {-3.0, -1.0, 1.0, 3.0};
  dm_chan_t *chan = dm_dpi_chan();
  double     real[DM_CHAN_TAPS];
  double     quantized[DM_CHAN_TAPS];
  double     scale;
  double     largest = 0.0;
  double     peak    = 0.0;
  double     gain    = 0.0;

  if (!chan || dm_chan_design_target2_real(chan, cursor, alpha, beta, real, &scale)) return -1;
  for (int k = 0; k < DM_CHAN_TAPS; k++) largest = fmax(largest, fabs(real[k]));
  double factor = 256.0;
  if (largest * factor > DESIGN_TAP_LIMIT) factor = DESIGN_TAP_LIMIT / largest;

  // Limits on y, with the taps scaled by factor / 64
  if (dm_chan_design_levels64(chan, cursor, real, design2_table)) return -1;
  for (int i = 0; i < DM_FLOAT_LEVELS64; i++)
    peak = fmax(peak, fabs(design2_table[i]) * factor / 64.0);
  if (peak > DESIGN_Y_PEAK) factor *= DESIGN_Y_PEAK / peak;
  double step = largest_step64(design2_table) * factor / 64.0;
  if (step > DESIGN_Y_STEP) factor *= DESIGN_Y_STEP / step;

  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    double value = floor(real[k] * factor + 0.5);
    if (value > 511.0) value = 511.0;
    if (value < -512.0) value = -512.0;
    design2_coef[k] = (int)value;
    quantized[k]    = value / 64.0;
  }
  if (dm_chan_design_levels64(chan, cursor, quantized, design2_table)) return -1;
  for (int a = 0; a < 4; a++) gain += level[a] * design2_table[16 * a];
  design2_scale = (int)floor(gain / 20.0 + 0.5);
  return 0;
}

int tb_chan_design2_coef(int tap) { return design2_coef[tap & (DM_CHAN_TAPS - 1)]; }
int tb_chan_design2_scale(void) { return design2_scale; }

// Entry in 1/64 y LSB, rounded and saturated to 16 bits
int tb_chan_design2_entry(int index) {
  double entry = floor(64.0 * design2_table[index & (DM_FLOAT_LEVELS64 - 1)] + 0.5);
  if (entry > ENTRY_MAX) entry = ENTRY_MAX;
  if (entry < ENTRY_MIN) entry = ENTRY_MIN;
  return (int)entry;
}
