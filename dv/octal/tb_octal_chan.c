// =============================================================================
// tb_octal_chan.c : eight channels, data checks and digests
// =============================================================================
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dm_chan.h"
#include "dm_lane_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define OCTAL_LANES                 8
#define HISTORY                     8192
#define NOTE_CHARS                  160

// -----------------------------------------------------------------------------
// Lane state
// -----------------------------------------------------------------------------
typedef struct {
  dm_chan_t *chan;
  int        width;
  double     ppm;
  double     phase;
  uint64_t   rand_state[4];

  // Channel state before each cycle's step
  int64_t    stamp[HISTORY];
  int64_t    vectors[HISTORY];
  int64_t    offset[HISTORY];
  double     symbol_phase[HISTORY];

  // Slice mismatch of the channel
  double     mismatch_offset[DM_CHAN_SLICES];
  double     mismatch_gain[DM_CHAN_SLICES];
  double     mismatch_skew[DM_CHAN_SLICES];

  // Calibration ports as last read
  int        cal_offset[DM_CHAN_SLICES];
  int        cal_gain[DM_CHAN_SLICES];
  int        cal_trim[DM_CHAN_SLICES];

  // Decoded bits against the transmitter
  int        check;
  int        aligned;
  int        delta;
  double     centre;
  int64_t    bits;
  int64_t    errors;
  int64_t    skipped;

  // Port digest of the current window
  uint64_t   stream_hash;
  uint64_t   port_hash;
  int64_t    window_beats;
  int64_t    last_cycle;
  int        window_open;
} lane_t;

static lane_t lanes[OCTAL_LANES];
static FILE  *digest_file;
static int64_t digest_window = 1024;

#define HASH_START                  0xcbf29ce484222325ull

static lane_t *lane_at(int lane) {
  if (lane < 0 || lane >= OCTAL_LANES) {
    fprintf(stderr, "tb_octal: lane %d out of range\n", lane);
    abort();
  }
  return &lanes[lane];
}

// -----------------------------------------------------------------------------
// Bit vector helpers
// -----------------------------------------------------------------------------
static unsigned vec_get(const svBitVecVal *v, int lsb, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((v[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static void vec_put(svBitVecVal *v, int lsb, int width, unsigned value) {
  for (int i = 0; i < width; i++) {
    int      bit  = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1u) v[bit >> 5] |= mask;
    else v[bit >> 5] &= ~mask;
  }
}

static int sign_extend(unsigned value, int width) {
  unsigned sign = 1u << (width - 1);
  return (int)((value ^ sign) - sign);
}

// -----------------------------------------------------------------------------
// Random numbers, one stream per lane
// -----------------------------------------------------------------------------
static uint64_t split(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint64_t rotate(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

unsigned tb_octal_rand(int lane) {
  uint64_t *s      = lane_at(lane)->rand_state;
  uint64_t  result = rotate(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotate(s[3], 45);
  return (unsigned)(result >> 32);
}

static double rand_signed(int lane, double limit) {
  return limit * (2.0 * ((double)tb_octal_rand(lane) + 0.5) / 4294967296.0 - 1.0);
}

// -----------------------------------------------------------------------------
// Register header
// -----------------------------------------------------------------------------
typedef struct {
  const char *name;
  unsigned    value;
} name_t;

static const name_t addresses[] = {
    {"CTRL", DM_CTRL},                 {"DP_CTRL", DM_DP_CTRL},
    {"UPDATE", DM_UPDATE},             {"STATUS", DM_STATUS},
    {"IRQ_STATUS", DM_IRQ_STATUS},     {"LOS_THRESH", DM_LOS_THRESH},
    {"SLICER_CFG", DM_SLICER_CFG},     {"PRBS_ERRORS", DM_PRBS_ERRORS},
    {"PRBS_BEATS", DM_PRBS_BEATS},     {"OUT_DROPS", DM_OUT_DROPS},
    {"COEF_CMD", DM_COEF_CMD},         {"SHADOW_CURSOR", DM_SHADOW_CURSOR},
    {"STAGING_CURSOR", DM_STAGING_CURSOR},
    {"SHADOW_COEF", DM_SHADOW_COEF(0)}, {"STAGING_COEF", DM_STAGING_COEF(0)},
    {"CDR_GAIN", DM_CDR_GAIN},         {"ADAPT_INIT", DM_ADAPT_INIT},
    {"SEQ_CTRL", DM_SEQ_CTRL},         {"SEQ_FREQ", DM_SEQ_FREQ},
    {"SEQ_STATUS", DM_SEQ_STATUS},     {"SEQ_RELOCKS", DM_SEQ_RELOCKS},
    {"SEQ_CMD", DM_SEQ_CMD},           {"SEQ_LOCK_TIME", DM_SEQ_LOCK_TIME},
    {"CAL_CTRL", DM_CAL_CTRL},         {"CAL_STATUS", DM_CAL_STATUS},
    {"CAL_SATURATED", DM_CAL_SATURATED}, {"CAL_UPDATES", DM_CAL_UPDATES},
    {"CAL_VALUE", DM_CAL_VALUE(0)},    {"PRBS_CFG", DM_PRBS_CFG},
    {"PRBS_CTRL", DM_PRBS_CTRL},       {"IRQ_ENABLE", DM_IRQ_ENABLE},
    {"LOS_TIME", DM_LOS_TIME},
};

int tb_octal_addr(const char *name) {
  for (size_t i = 0; i < sizeof(addresses) / sizeof(addresses[0]); i++)
    if (!strcmp(addresses[i].name, name)) return (int)addresses[i].value;
  return -1;
}

// -----------------------------------------------------------------------------
// Channels
// -----------------------------------------------------------------------------
// Row of a profile in the SNR point file, 0 when it is not listed
static int read_point(int profile, double *snr_db, double *alpha) {
  FILE *file = fopen("dv/tests/cases/snr_points.txt", "r");
  char  line[256];
  int   found = 0;
  if (!file) return 0;
  while (fgets(line, sizeof(line), file)) {
    int    number;
    char   name[64];
    double snr;
    double value;
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %63s %lf %lf", &number, name, &snr, &value) == 4 && number == profile) {
      *snr_db = snr;
      *alpha  = value;
      found   = 1;
    }
  }
  fclose(file);
  return found;
}

// SNR of the profile at which the float MLSE receiver gives a BER of 1e-4
double tb_octal_snr_point(int profile) {
  double snr_db;
  double alpha;
  return read_point(profile, &snr_db, &alpha) ? snr_db : -1.0;
}

// alpha of the 1 + alpha D target at that point
double tb_octal_point_alpha(int profile) {
  double snr_db;
  double alpha;
  return read_point(profile, &snr_db, &alpha) ? alpha : -1.0;
}

int tb_octal_open(int lane, int profile, unsigned seed, int width, double snr_db) {
  lane_t  *l = lane_at(lane);
  uint64_t x = ((uint64_t)seed << 32) ^ 0x3c6ef372fe94f82bull;
  dm_chan_free(l->chan);
  memset(l, 0, sizeof(*l));
  for (int i = 0; i < 4; i++) l->rand_state[i] = split(&x);
  for (int i = 0; i < HISTORY; i++) l->stamp[i] = -1;
  l->stream_hash = HASH_START;
  l->port_hash   = HASH_START;
  l->chan = dm_chan_create(profile, seed, width);
  if (!l->chan) return -1;
  l->width = width;
  dm_chan_set_snr_db(l->chan, snr_db);
  for (int s = 0; s < DM_CHAN_SLICES; s++) {
    l->mismatch_gain[s] = 1.0;
    l->cal_gain[s]      = 512;
  }
  return 0;
}

void tb_octal_timing(int lane, double ppm, double phase) {
  lane_t *l = lane_at(lane);
  l->ppm    = ppm;
  l->phase  = phase;
  dm_chan_set_ppm(l->chan, ppm);
  dm_chan_set_phase_offset(l->chan, phase);
}

const char *tb_octal_profile_name(int profile) { return dm_chan_profile_name(profile); }

// Uniform slice mismatch within the given limits
void tb_octal_mismatch(int lane, double offset_lsb, double gain, double skew_ui) {
  lane_t *l = lane_at(lane);
  for (int s = 0; s < DM_CHAN_SLICES; s++) {
    l->mismatch_offset[s] = rand_signed(lane, offset_lsb);
    l->mismatch_gain[s]   = 1.0 + rand_signed(lane, gain);
    l->mismatch_skew[s]   = rand_signed(lane, skew_ui);
    dm_chan_set_slice_offset(l->chan, s, l->mismatch_offset[s]);
    dm_chan_set_slice_gain(l->chan, s, l->mismatch_gain[s]);
    dm_chan_set_slice_skew(l->chan, s, l->mismatch_skew[s]);
  }
}

void tb_octal_los(int lane, int on) { dm_chan_set_los(lane_at(lane)->chan, on); }

// One lane cycle at the commanded phase and trims
void tb_octal_step(int lane, int64_t cycle, int pi_code, const svBitVecVal *skew_trim,
                   svBitVecVal *samples) {
  lane_t *l    = lane_at(lane);
  int     slot = (int)(cycle % HISTORY);
  int     trim[DM_CHAN_SLICES];
  int8_t  value[224];

  l->stamp[slot]        = cycle;
  l->vectors[slot]      = dm_chan_vector_count(l->chan);
  l->offset[slot]       = dm_chan_symbol_offset(l->chan);
  l->symbol_phase[slot] = (double)l->vectors[slot] * l->width * l->ppm * 1e-6 +
                          dm_chan_phase_ui(l->chan) + l->phase;

  for (int s = 0; s < DM_CHAN_SLICES; s++) trim[s] = sign_extend(vec_get(skew_trim, 6 * s, 6), 6);
  dm_chan_step(l->chan, pi_code, trim, value);
  for (int p = 0; p < l->width; p++) vec_put(samples, 8 * p, 8, (uint8_t)value[p]);
}

// -----------------------------------------------------------------------------
// FFE design
// -----------------------------------------------------------------------------
static int design_coef[OCTAL_LANES][DM_CHAN_TAPS];
static int design_scale[OCTAL_LANES];

int tb_octal_design(int lane, int cursor) {
  return dm_chan_design_ffe(lane_at(lane)->chan, cursor, design_coef[lane], &design_scale[lane]);
}

int tb_octal_design_coef(int lane, int tap) { return design_coef[lane][tap & (DM_CHAN_TAPS - 1)]; }
int tb_octal_design_scale(int lane) { return design_scale[lane]; }

// 1 + alpha D design, kept apart from the full-response preset
static int target_coef[OCTAL_LANES][DM_CHAN_TAPS];
static int target_scale[OCTAL_LANES];

int tb_octal_design_target(int lane, int cursor, double alpha) {
  return dm_chan_design_target(lane_at(lane)->chan, cursor, alpha, target_coef[lane],
                               &target_scale[lane], NULL);
}

int tb_octal_target_coef(int lane, int tap) { return target_coef[lane][tap & (DM_CHAN_TAPS - 1)]; }
int tb_octal_target_scale(int lane) { return target_scale[lane]; }

// -----------------------------------------------------------------------------
// Decoded bits against the transmitter
// -----------------------------------------------------------------------------
static int bit_errors(lane_t *l, int64_t first, const svBitVecVal *data) {
  int errors = 0;
  for (int p = 0; p < l->width; p++) {
    int sent = dm_chan_tx_bits(l->chan, first + p);
    if (sent < 0) return -1;
    unsigned seen = vec_get(data, 2 * p, 2) ^ (unsigned)sent;
    errors += (int)(seen & 1u) + (int)(seen >> 1);
  }
  return errors;
}

void tb_octal_check(int lane, int on) {
  lane_t *l = lane_at(lane);
  l->check = on;
  if (on) {
    l->aligned = 0;
    l->bits    = 0;
    l->errors  = 0;
    l->skipped = 0;
  }
}

// Under clock recovery the rounded channel offset can toggle where the lock
// point sits near half a UI, so the first clean beat fixes the rounding
// centre along with the symbol delta.
static void check_beat(lane_t *l, int64_t vector, const svBitVecVal *data) {
  int     slot = (int)(vector % HISTORY);
  int64_t first;
  int     errors;

  if (vector < 0 || l->stamp[slot] != vector) {
    l->skipped++;
    return;
  }
  first = l->vectors[slot] * l->width + l->offset[slot];

  if (!l->aligned) {
    int best        = 0;
    int best_errors = 1 << 30;
    for (int delta = -8; delta <= 8; delta++) {
      errors = bit_errors(l, first + delta, data);
      if (errors >= 0 && errors < best_errors) {
        best_errors = errors;
        best        = delta;
      }
    }
    if (best_errors > l->width / 8) {
      l->skipped++;
      return;
    }
    l->aligned = 1;
    l->delta   = best;
    l->centre  = l->symbol_phase[slot] - (double)l->offset[slot];
  } else {
    first = l->vectors[slot] * l->width + (int64_t)floor(l->symbol_phase[slot] - l->centre + 0.5);
  }

  errors = bit_errors(l, first + l->delta, data);
  if (errors < 0) {
    l->skipped++;
    return;
  }
  l->bits += 2 * l->width;
  l->errors += errors;
}

long long tb_octal_bits(int lane) { return lane_at(lane)->bits; }
long long tb_octal_errors(int lane) { return lane_at(lane)->errors; }
long long tb_octal_skipped(int lane) { return lane_at(lane)->skipped; }

// -----------------------------------------------------------------------------
// Calibration residuals
// -----------------------------------------------------------------------------
void tb_octal_cal_value(int lane, int slice, unsigned word) {
  lane_t *l = lane_at(lane);
  l->cal_offset[slice & 31] = sign_extend(word & 0xffu, 8);
  l->cal_trim[slice & 31]   = sign_extend((word >> 8) & 0x3fu, 6);
  l->cal_gain[slice & 31]   = (int)((word >> 16) & 0x3ffu);
}

// RMS over the slices of what remains of the mismatch with the corrections
// as last read (kind 0 offset in LSB, 1 gain in percent, 2 skew in 1/1024 UI).
// The ingress output is (x + o/2) g/512, so an offset o cancels -2 times the
// channel offset and a gain g cancels 512 over the channel gain. Gain and
// skew are relative to their mean, as the calibration removes the common mode.
double tb_octal_cal_residual(int lane, int kind) {
  lane_t *l = lane_at(lane);
  double  value[DM_CHAN_SLICES];
  double  mean = 0.0;
  double  sum  = 0.0;
  for (int s = 0; s < DM_CHAN_SLICES; s++) {
    double gain = l->cal_gain[s] / 512.0;
    if (kind == 0) value[s] = (l->mismatch_offset[s] + l->cal_offset[s] / 2.0) * gain;
    else if (kind == 1) value[s] = 100.0 * l->mismatch_gain[s] * gain;
    else value[s] = 1024.0 * l->mismatch_skew[s] + l->cal_trim[s];
    mean += value[s] / DM_CHAN_SLICES;
  }
  if (kind == 0) mean = 0.0;
  for (int s = 0; s < DM_CHAN_SLICES; s++) sum += (value[s] - mean) * (value[s] - mean);
  return sqrt(sum / DM_CHAN_SLICES);
}

// -----------------------------------------------------------------------------
// Port digests
// -----------------------------------------------------------------------------
// One line per lane and window of cycles, and one per note, each led by the
// lane and the cycle it belongs to, so two runs can be compared lane by lane
// up to a given cycle.
static uint64_t fold(uint64_t hash, uint64_t value) {
  for (int i = 0; i < 8; i++) {
    hash ^= (value >> (8 * i)) & 0xffu;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

int tb_octal_digest_open(const char *path, long long window) {
  if (digest_file) fclose(digest_file);
  digest_file   = fopen(path, "w");
  digest_window = window > 0 ? window : 1024;
  return digest_file ? 0 : -1;
}

static void window_end(int lane, int64_t cycle) {
  lane_t *l = lane_at(lane);
  if (digest_file)
    fprintf(digest_file, "%d %lld window %016llx %016llx %lld\n", lane, (long long)cycle,
            (unsigned long long)l->stream_hash, (unsigned long long)l->port_hash,
            (long long)l->window_beats);
  l->stream_hash  = HASH_START;
  l->port_hash    = HASH_START;
  l->window_beats = 0;
  l->window_open  = 0;
}

// Outputs of one cycle, APB included. A beat is taken as accepted, since the
// sink holds m_axis_tready high.
void tb_octal_ports(int lane, int64_t cycle, int tvalid, const svBitVecVal *tdata,
                    const svBitVecVal *tuser, int pi_code, const svBitVecVal *skew_trim, int irq,
                    int apb_status, unsigned prdata) {
  lane_t *l     = lane_at(lane);
  int     words = (2 * l->width + 31) / 32;
  int     user  = (l->width + 3 + 31) / 32;

  if (tvalid) {
    l->stream_hash = fold(l->stream_hash, (uint64_t)cycle);
    for (int i = 0; i < words; i++) l->stream_hash = fold(l->stream_hash, tdata[i]);
    for (int i = 0; i < user; i++) l->stream_hash = fold(l->stream_hash, tuser[i]);
    l->window_beats++;
    if (l->check) check_beat(l, cycle - 63, tdata);
  }
  l->port_hash = fold(l->port_hash, ((uint64_t)pi_code << 1) | (uint64_t)(irq & 1));
  l->port_hash = fold(l->port_hash, ((uint64_t)(apb_status & 3) << 32) | prdata);
  for (int i = 0; i < 6; i++) l->port_hash = fold(l->port_hash, skew_trim[i]);
  l->last_cycle  = cycle;
  l->window_open = 1;
  if ((cycle + 1) % digest_window == 0) window_end(lane, cycle);
}

void tb_octal_note(int lane, long long cycle, const char *what, unsigned a, unsigned b, unsigned c,
                   unsigned d) {
  if (digest_file)
    fprintf(digest_file, "%d %lld note %s %08x %08x %08x %08x\n", lane, cycle, what, a, b, c, d);
}

// The last window of every lane ends with the lane's own script
void tb_octal_digest_close(void) {
  for (int i = 0; i < OCTAL_LANES; i++)
    if (lanes[i].window_open) window_end(i, lanes[i].last_cycle);
  if (digest_file) fclose(digest_file);
  digest_file = NULL;
}

// -----------------------------------------------------------------------------
// Comparison with the undisturbed run
// -----------------------------------------------------------------------------
typedef struct {
  char  **line;
  size_t  count;
} lines_t;

static int read_lines(const char *path, int lane, long long before, lines_t *out) {
  FILE  *file = fopen(path, "r");
  char   text[NOTE_CHARS];
  size_t size = 0;
  out->line   = NULL;
  out->count  = 0;
  if (!file) return -1;
  while (fgets(text, sizeof(text), file)) {
    int       owner;
    long long cycle;
    if (sscanf(text, "%d %lld", &owner, &cycle) != 2 || owner != lane || cycle >= before) continue;
    if (out->count == size) {
      size      = size ? 2 * size : 256;
      out->line = (char **)realloc(out->line, size * sizeof(char *));
    }
    out->line[out->count++] = strdup(text);
  }
  fclose(file);
  return 0;
}

static void free_lines(lines_t *lines) {
  for (size_t i = 0; i < lines->count; i++) free(lines->line[i]);
  free(lines->line);
}

// Lines of the lane before the given cycle must agree one for one. Returns
// the number of lines compared, or -1 with the first difference in the log.
long long tb_octal_compare(const char *reference, const char *run, int lane, long long before) {
  lines_t   expected;
  lines_t   seen;
  long long result;

  if (read_lines(reference, lane, before, &expected) != 0) {
    printf("ERROR   reference digest %s cannot be read\n", reference);
    return -1;
  }
  if (read_lines(run, lane, before, &seen) != 0) {
    printf("ERROR   digest %s cannot be read\n", run);
    free_lines(&expected);
    return -1;
  }

  result = (long long)expected.count;
  for (size_t i = 0; i < expected.count || i < seen.count; i++) {
    const char *a = i < expected.count ? expected.line[i] : "(none)\n";
    const char *b = i < seen.count ? seen.line[i] : "(none)\n";
    if (strcmp(a, b)) {
      printf("ERROR   lane %d differs from the undisturbed run at line %zu\n"
             "        undisturbed: %s        this run:    %s",
             lane, i, a, b);
      result = -1;
      break;
    }
  }
  free_lines(&expected);
  free_lines(&seen);
  return result;
}

#ifdef __cplusplus
}
#endif
