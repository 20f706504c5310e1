// =============================================================================
// width_loops.c : settled own-loop state at two lane widths
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"
#include "dm_chan.h"
#include "dm_lane_regs.h"

#define LANES_MAX      224
#define FREQ_STEP_MAX  3500
#define CURSOR         8
#define RESET_CYCLES   4
#define HISTORY        4096
#define HISTORY_MASK   (HISTORY - 1)
#define DELTA_RANGE    8
#define SCALE_LIMIT    64
#define LOCK_LIMIT     200000
#define SETTLE         120000
#define BITS           4000000
#define PI             3.14159265358979323846

// -----------------------------------------------------------------------------
// Cold-start settings
// -----------------------------------------------------------------------------
#define COLD_MARGIN    25
#define COLD_LOS_LOW   16
#define COLD_LOS_HIGH  24

static const int cold_preset[DM_BT_TAPS] = {
  0, 0, 0, 0, 0, 0, 2, -18, 150, -22, 3, -1, 0, 0, 0, 0,
  0, 0, 0, 0, 0, 0, 0,   0,   0,   0, 0,  0, 0, 0, 0, 0,
};

typedef struct {
  int    profile;
  int    lanes;
  double snr_db;
  int    jitter;
  int    track_shift;
  long   settle;
  long   bits;
  int    cold;
  int    preset_profile;
  int    kp;
  int    ki;
  int    dither;
  unsigned seed;
  long   every;
} settings_t;

typedef struct {
  uint32_t addr;
  uint32_t value;
} write_t;

static write_t writes[128];
static int     write_count;
static write_t overrides[16];
static int     override_count;

static void queue(uint32_t addr, uint32_t value) {
  writes[write_count].addr  = addr;
  writes[write_count].value = value;
  write_count++;
}

// -----------------------------------------------------------------------------
// Programming
// -----------------------------------------------------------------------------
// The same sequence as the acquisition sweep: the slicer preset at most at
// scale 64 or the cold-start settings, adaptation ownership, and at a
// reduced width every CDR gain shift lowered by log2 of the width ratio.
// track_shift is added to both tracking shifts, so 1 halves the tracking
// gains.
static int program(const settings_t *s, const int *coef, int scale) {
  double   mean  = 2.0 * dm_chan_profile_lsb_per_level(s->profile);
  uint32_t ctrl  = DM_CTRL_OUT_EN | DM_CTRL_PRBS_EN | DM_CTRL_COEF_OWNER;
  uint32_t margin = (uint32_t)(0.375 * scale + 0.5);

  write_count = 0;
  for (int k = 0; k < DM_BT_TAPS; k++) queue(DM_STAGING_COEF(k), (uint32_t)coef[k] & DM_COEF_MASK);
  queue(DM_STAGING_CURSOR, CURSOR);
  queue(DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
  if (s->cold) {
    queue(DM_SLICER_CFG, (DM_SLICER_CFG_RESET & ~DM_SLICER_CFG_MARGIN_MASK) |
                             (uint32_t)COLD_MARGIN << DM_SLICER_CFG_MARGIN_LSB);
  } else {
    queue(DM_ADAPT_INIT, (uint32_t)scale);
    queue(DM_SLICER_CFG, (uint32_t)scale | margin << DM_SLICER_CFG_MARGIN_LSB);
  }
  queue(DM_DP_CTRL, DM_DP_CTRL_THR_DERIVED);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  if (s->cold)
    queue(DM_LOS_THRESH, (uint32_t)COLD_LOS_LOW | (uint32_t)COLD_LOS_HIGH << DM_LOS_THRESH_HIGH_LSB);
  else
    queue(DM_LOS_THRESH, (uint32_t)(mean / 4.0) | (uint32_t)(mean / 2.0) << DM_LOS_THRESH_HIGH_LSB);
  queue(DM_CTRL, ctrl);
  queue(DM_SEQ_CTRL, DM_SEQ_CTRL_AUTO | DM_SEQ_CTRL_MLSE | (s->cold ? DM_SEQ_CTRL_TRACK : 0u));
  if (s->dither >= 0)
    queue(DM_ADAPT_CTRL, (DM_ADAPT_CTRL_RESET & ~DM_ADAPT_CTRL_DITHER) |
                             (s->dither ? DM_ADAPT_CTRL_DITHER : 0u));

  int shift = (int)floor(log2((double)LANES_MAX / s->lanes) + 0.5);
  if (s->lanes != LANES_MAX) {
    uint32_t step = (uint32_t)((FREQ_STEP_MAX * s->lanes + LANES_MAX / 2) / LANES_MAX);
    queue(DM_SEQ_FREQ, step | (DM_SEQ_FREQ_RESET & ~0xFFFFu));
  }
  int kp_acq = (int)((DM_CDR_GAIN_RESET & DM_CDR_GAIN_KP_ACQ_MASK) >> DM_CDR_GAIN_KP_ACQ_LSB);
  int ki_acq = (int)((DM_CDR_GAIN_RESET & DM_CDR_GAIN_KI_ACQ_MASK) >> DM_CDR_GAIN_KI_ACQ_LSB);
  int kp = s->kp >= 0 ? s->kp
                      : (int)((DM_CDR_GAIN_RESET & DM_CDR_GAIN_KP_TRK_MASK) >> DM_CDR_GAIN_KP_TRK_LSB);
  int ki = s->ki >= 0 ? s->ki
                      : (int)((DM_CDR_GAIN_RESET & DM_CDR_GAIN_KI_TRK_MASK) >> DM_CDR_GAIN_KI_TRK_LSB);
  int tracking = shift - s->track_shift;
  if (kp - tracking < 0 || ki - tracking > 31 || ki_acq - shift < 0) return -1;
  uint32_t gain = (uint32_t)(kp_acq - shift < 0 ? 0 : kp_acq - shift) | (uint32_t)(ki_acq - shift) << 8 |
                  (uint32_t)(kp - tracking) << 16 | (uint32_t)(ki - tracking) << 24;
  queue(DM_CDR_GAIN, gain);
  for (int i = 0; i < override_count; i++) queue(overrides[i].addr, overrides[i].value);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  queue(DM_CTRL, ctrl | DM_CTRL_LANE_EN);
  return 0;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
// The phase statistics are taken over the BER window. The lane phase is the
// unwrapped PI code in UI, and its component at the sinusoidal jitter
// frequency is fitted by least squares against the symbol index.
static int run(const settings_t *s) {
  dm_chan_t *chan  = dm_chan_create(s->profile, s->seed, s->lanes);
  dm_bt_t   *model = dm_bt_create(s->lanes);
  if (!chan || !model) return -1;
  dm_chan_set_snr_db(chan, s->snr_db);

  // sinusoidal jitter frequency of the profile table, in cycles per symbol
  double sj_freq = s->profile == DM_CHAN_JITTERY ? 2.0e-5 : 1.0e-5;
  if (!s->jitter) dm_chan_set_sj(chan, 0.0, 0.0);

  int coef[DM_CHAN_TAPS], scale = 0;
  dm_chan_t *design = s->preset_profile >= 0 ? dm_chan_create(s->preset_profile, s->seed, s->lanes) : chan;
  if (!design || dm_chan_design_ffe(design, CURSOR, coef, &scale)) return -1;
  if (scale > SCALE_LIMIT) {
    if (dm_chan_design_ffe_scaled(design, CURSOR, SCALE_LIMIT, coef) < 0) return -1;
    scale = SCALE_LIMIT;
  }
  if (design != chan) dm_chan_free(design);
  if (s->cold && s->preset_profile < 0) memcpy(coef, cold_preset, sizeof(cold_preset));
  if (program(s, coef, scale)) {
    fprintf(stderr, "width_loops: tracking shift out of range\n");
    return -1;
  }

  static int64_t chan_vector[HISTORY];
  static int64_t symbol_offset[HISTORY];
  int8_t   samples[LANES_MAX];
  uint32_t tdata[DM_BT_TDATA_WORDS];
  int64_t  enable = -1, lock = -1, bits = 0, errors = 0;
  int      next_write = 0, delta = 0, aligned = 0;

  // phase statistics over the window
  double sum = 0.0, square = 0.0, fit[5] = {0};
  int64_t samples_seen = 0;
  double alpha_sum = 0.0;
  double trace_sum = 0.0;

  for (int64_t cycle = 0;; cycle++) {
    int reset = cycle < RESET_CYCLES;
    dm_bt_begin(model, !reset, !reset);
    if (!reset && next_write < write_count) {
      uint32_t prdata, mask;
      int      err, known;
      dm_bt_apb(model, 1, writes[next_write].addr, writes[next_write].value, 0xF, &prdata, &mask,
                &err, &known);
      if (err) fprintf(stderr, "width_loops: write to 0x%03x refused\n", writes[next_write].addr);
      if (++next_write == write_count) enable = cycle;
    }

    chan_vector[cycle & HISTORY_MASK]   = dm_chan_vector_count(chan);
    symbol_offset[cycle & HISTORY_MASK] = dm_chan_symbol_offset(chan);
    dm_chan_step(chan, dm_bt_pi_code(model), NULL, samples);
    dm_bt_sample(model, samples);

    int state = dm_bt_seq_state(model);
    if (state == 6 && lock < 0 && enable >= 0) lock = cycle;
    if (lock < 0 && enable >= 0 && cycle - enable > LOCK_LIMIT) {
      fprintf(stderr, "width_loops: no lock\n");
      return 1;
    }
    int window = lock >= 0 && cycle >= lock + s->settle;

    // mean phase after lock, every `every` cycles
    if (s->every > 0 && lock >= 0) {
      trace_sum += dm_chan_phase_ui(chan);
      if ((cycle - lock) % s->every == s->every - 1) {
        double phase = trace_sum / (double)s->every;
        printf("trace %8lld  phase %+.4f UI  alpha %3d  L %3d  F %6d  taps C-2 %4d C+1 %4d C+2 %4d\n",
               (long long)(cycle - lock), phase - floor(phase + 0.5), dm_bt_target_alpha(model),
               dm_bt_target_scale(model), dm_bt_cdr_freq(model),
               (int)floor(dm_bt_adapt_acc(model, CURSOR - 2) / 65536.0 + 0.5),
               (int)floor(dm_bt_adapt_acc(model, CURSOR + 1) / 65536.0 + 0.5),
               (int)floor(dm_bt_adapt_acc(model, CURSOR + 2) / 65536.0 + 0.5));
        trace_sum = 0.0;
      }
    }

    if (window) {
      double phase = dm_chan_phase_ui(chan);
      double n     = (double)dm_chan_vector_count(chan) * s->lanes;
      double c = cos(2.0 * PI * sj_freq * n), v = sin(2.0 * PI * sj_freq * n);
      sum += phase;
      square += phase * phase;
      fit[0] += v * v;
      fit[1] += v * c;
      fit[2] += c * c;
      fit[3] += v * phase;
      fit[4] += c * phase;
      alpha_sum += dm_bt_target_alpha(model);
      samples_seen++;
    }

    int64_t vector;
    int     status;
    if (dm_bt_port(model, &vector, &status, tdata, NULL) && (status & DM_BT_BEAT_LOCK) &&
        cycle - vector < HISTORY) {
      int64_t first = chan_vector[vector & HISTORY_MASK] * s->lanes + symbol_offset[vector & HISTORY_MASK];
      if (!aligned) {
        int best = 1 << 30;
        for (int d = -DELTA_RANGE; d <= DELTA_RANGE; d++) {
          int count = 0;
          for (int p = 0; p < s->lanes && count < best; p++) {
            int sent = dm_chan_tx_bits(chan, first + d + p);
            int seen = (int)(tdata[(2 * p) >> 5] >> ((2 * p) & 31) & 3);
            count += sent < 0 ? 2 : __builtin_popcount((unsigned)(sent ^ seen));
          }
          if (count < best) best = count, delta = d;
        }
        aligned = best <= 2 * s->lanes / 16;
      }
      if (aligned && window) {
        for (int p = 0; p < s->lanes; p++) {
          int sent = dm_chan_tx_bits(chan, first + delta + p);
          int seen = (int)(tdata[(2 * p) >> 5] >> ((2 * p) & 31) & 3);
          errors += sent < 0 ? 2 : __builtin_popcount((unsigned)(sent ^ seen));
        }
        bits += 2 * s->lanes;
      }
    }
    dm_bt_end(model, 1);
    if (bits >= s->bits) break;
  }

  // sine fit of the phase about its mean
  double mean = sum / (double)samples_seen;
  double rms  = sqrt(fmax(square / (double)samples_seen - mean * mean, 0.0));
  double det  = fit[0] * fit[2] - fit[1] * fit[1];
  double sine = 0.0, cosine = 0.0;
  if (sj_freq > 0.0 && det > 0.0) {
    sine   = (fit[2] * fit[3] - fit[1] * fit[4]) / det;
    cosine = (fit[0] * fit[4] - fit[1] * fit[3]) / det;
  }
  double wrapped = mean - floor(mean + 0.5);

  printf("width %3d jitter %-3s track_shift %d  lock %6lld  alpha %.4f  L %d  phase %+.4f UI  "
         "phase_rms %.4f UI  sj_fit %.4f UI at %+6.1f deg  BER %.3e (%lld bits)\n",
         s->lanes, s->jitter ? "on" : "off", s->track_shift, (long long)(lock - enable),
         alpha_sum / (double)samples_seen / 256.0, dm_bt_target_scale(model), wrapped, rms,
         hypot(sine, cosine), atan2(cosine, sine) * 180.0 / PI, (double)errors / (double)bits,
         (long long)bits);
  printf("taps   %3d jitter %-3s track_shift %d ", s->lanes, s->jitter ? "on" : "off", s->track_shift);
  for (int k = 0; k < DM_BT_TAPS; k++) printf(" %d", (int)floor(dm_bt_adapt_acc(model, k) / 65536.0 + 0.5));
  printf("\n");
  dm_bt_free(model);
  dm_chan_free(chan);
  return 0;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  settings_t s = {DM_CHAN_LONG, LANES_MAX, 23.91, 1, 0, SETTLE, BITS, 0, -1, -1, -1, -1, 1, 0};
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!strcmp(argv[i], "--profile")) s.profile = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "--lanes")) s.lanes = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "--snr")) s.snr_db = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "--jitter")) s.jitter = !strcmp(argv[i + 1], "on");
    else if (!strcmp(argv[i], "--track-shift")) s.track_shift = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "--settle")) s.settle = atol(argv[i + 1]);
    else if (!strcmp(argv[i], "--bits")) s.bits = atol(argv[i + 1]);
    else if (!strcmp(argv[i], "--start")) s.cold = !strcmp(argv[i + 1], "cold");
    else if (!strcmp(argv[i], "--preset-profile")) s.preset_profile = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "--gain")) {
      if (sscanf(argv[i + 1], "%d,%d", &s.kp, &s.ki) != 2 || s.kp < 0 || s.ki < 0) {
        fprintf(stderr, "width_loops: bad gains %s\n", argv[i + 1]);
        return 2;
      }
    }
    else if (!strcmp(argv[i], "--dither")) s.dither = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "--seed")) s.seed = (unsigned)strtoul(argv[i + 1], NULL, 0);
    else if (!strcmp(argv[i], "--every")) s.every = atol(argv[i + 1]);
    else if (!strcmp(argv[i], "--reg") && override_count < 16) {
      unsigned addr, value;
      if (sscanf(argv[i + 1], "%x=%x", &addr, &value) != 2) {
        fprintf(stderr, "width_loops: bad register write %s\n", argv[i + 1]);
        return 2;
      }
      overrides[override_count].addr  = addr;
      overrides[override_count].value = value;
      override_count++;
    }
    else {
      fprintf(stderr, "width_loops: unknown option %s\n", argv[i]);
      return 2;
    }
  }
  if (argc % 2 == 0 || s.lanes < 32 || s.lanes > LANES_MAX || s.lanes % 32) {
    fprintf(stderr, "usage: width_loops [--profile N] [--lanes N] [--snr DB] [--jitter on|off] "
                    "[--track-shift N] [--settle CYCLES] [--bits N] [--start cold|design]\n"
                    "                   [--preset-profile N] [--gain KP_TRK,KI_TRK] [--dither 0|1] "
                    "[--seed N] [--every CYCLES] [--reg ADDR=VALUE (hex)]\n");
    return 2;
  }
  return run(&s) ? 1 : 0;
}
