// =============================================================================
// dm_bt.h : bit-true transaction model of the receive lane
// =============================================================================
#ifndef DM_BT_H
#define DM_BT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DM_BT_LANES_MAX       224
#define DM_BT_SLICES          32
#define DM_BT_TAPS            32
#define DM_BT_TDATA_WORDS     ((2 * DM_BT_LANES_MAX + 31) / 32)
#define DM_BT_TUSER_WORDS     ((DM_BT_LANES_MAX + 3 + 31) / 32)

// Cycle of vector v at each point, counted from its ADC cycle
#define DM_BT_AT_INGRESS      4
#define DM_BT_AT_FFE_OUT      9
#define DM_BT_AT_EARLY_TAP    10
#define DM_BT_AT_MLSE_OUT     59
#define DM_BT_AT_LATE_TAP     60
#define DM_BT_AT_DECODER      62
#define DM_BT_AT_STREAM       63

// Status bits of a beat, above the reliability flags in m_axis_tuser
#define DM_BT_BEAT_LOCK       0x1
#define DM_BT_BEAT_MLSE       0x2
#define DM_BT_BEAT_GAP        0x4

// Commit sources, as in COEF_STATUS.LAST_SOURCE
#define DM_BT_SRC_NONE        0
#define DM_BT_SRC_SEQ_PRESET  1
#define DM_BT_SRC_SEQ_SHADOW  2
#define DM_BT_SRC_HOST        3
#define DM_BT_SRC_ADAPT       4

// Index of the cursor word on the bank write ports (0..31 are taps)
#define DM_BT_CURSOR_INDEX    32

// FFE preset list
#define DM_BT_PRESETS         4
#define DM_BT_BANK_PRESET(i)  (4 + (i))

// Choices where the specification allows more than one reading
#define DM_BT_OPT_ADAPT_WR_FREE          0x1  // adaptation writes ignore adapt_enable
#define DM_BT_OPT_BYPASS_INGRESS         0x2  // samples go to the FFE unchanged
#define DM_BT_OPT_STREAM_LATE            0x4  // stream sees CTRL one cycle later
#define DM_BT_OPT_PRBS_CYCLE             0x8  // PRBS_EN and BURST act on the vector
                                              // at the checker, not on vector t + 2
#define DM_BT_OPT_COPY_SAME_CYCLE        0x10 // a commit copies a shadow write of
                                              // its own cycle

// Calibration and monitor. Without these bits their register ranges complete
// with PSLVERR and the calibration can never be enabled, as in a lane built
// without the units.
#define DM_BT_OPT_TICAL                  0x20 // calibration registers mapped
#define DM_BT_OPT_MONITOR                0x40 // monitor registers mapped

// Monitor counters, in snapshot order
#define DM_BT_MON_VECTORS       0
#define DM_BT_MON_LOW_REL       1
#define DM_BT_MON_MLSE_VECTORS  2
#define DM_BT_MON_DISAGREE      3
#define DM_BT_MON_MERGES        4
#define DM_BT_MON_RELOCKS       5
#define DM_BT_MON_LOS_EVENTS    6
#define DM_BT_MON_COUNTERS      7

// Histogram states, as in HIST_STATUS.STATE
#define DM_HIST_IDLE            0
#define DM_HIST_CLEAR           1
#define DM_HIST_COLLECT         2
#define DM_HIST_FLUSH           3
#define DM_HIST_DONE            4

typedef struct dm_bt dm_bt_t;

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
// lanes is a multiple of 32 from 32 to 224. The model starts in cycle 0 with
// every register and bank at its reset value and the lane pipeline empty.
dm_bt_t *dm_bt_create(int lanes);
void     dm_bt_free(dm_bt_t *m);
int      dm_bt_lanes(const dm_bt_t *m);
void     dm_bt_set_options(dm_bt_t *m, uint32_t options);

// MLSE_STATES of the build, 4 (the default) or 8. Call once right after
// dm_bt_create, before cycle 0. Any other value leaves the model unchanged.
void     dm_bt_set_states(dm_bt_t *m, int states);
int      dm_bt_states(const dm_bt_t *m);

// -----------------------------------------------------------------------------
// Cycle protocol
// -----------------------------------------------------------------------------
// Every clock cycle t, in this order:
//   dm_bt_begin       rst_n and presetn as sampled at the end of cycle t
//   dm_bt_apb         the APB access whose access phase is in cycle t, if any
//   dm_bt_coef_port   FFE unit testbench only, bank port requests of cycle t
//   dm_bt_sample      the ADC vector of cycle t (vector number t)
//   queries           expected outputs of cycle t (port, taps, status)
//   dm_bt_end         m_axis_tready of cycle t, then the clock edge
// dm_bt_cycle returns the current cycle number t.
void     dm_bt_begin(dm_bt_t *m, int rst_n, int presetn);
void     dm_bt_sample(dm_bt_t *m, const int8_t *sample);   // NULL gives zeros
void     dm_bt_end(dm_bt_t *m, int tready);
int64_t  dm_bt_cycle(const dm_bt_t *m);

// Valid bit of vector v at a point d cycles from the ADC port (cycle v + d),
// from the rst_n history so far. Defined once cycle v + d has begun.
int      dm_bt_valid_at(const dm_bt_t *m, int64_t v, int d);

// -----------------------------------------------------------------------------
// APB
// -----------------------------------------------------------------------------
// One access completing in the current cycle. Returns the expected pready
// (0 while presetn is low, and then the access has no effect and must be
// presented again). prdata_mask has a 1 for every bit whose value the model
// predicts exactly in this cycle. Bits outside it depend on a latency the
// specification leaves open (status, counters, bank state after a commit);
// check them with dm_bt_read_ok. STATUS.LOS, STATUS.PRBS_LOCK and the PRBS
// counters have stated lags and are always exact. pslverr_known is 0 where
// the specification allows either response.
int      dm_bt_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata,
                   uint32_t strb, uint32_t *prdata, uint32_t *prdata_mask,
                   int *pslverr, int *pslverr_known);

// Tolerant check of a read seen in the current cycle (call after dm_bt_apb
// of the same access). Returns 1 when every bit of seen equals the model's
// value of that bit in some cycle of the last DM_BT_READ_LAG cycles.
#define DM_BT_READ_LAG 8
int      dm_bt_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen);

// Register outputs and interrupt line in the current cycle
int      dm_bt_irq(const dm_bt_t *m, int *known);
int      dm_bt_pi_code(const dm_bt_t *m);
int      dm_bt_skew_trim(const dm_bt_t *m, int slice);

// -----------------------------------------------------------------------------
// Coefficient bank ports (FFE unit testbench)
// -----------------------------------------------------------------------------
// Requests of the current cycle on dm_coef_if. adapt_index 0..31 is a tap,
// 32 the cursor. adapt_enable is the level of that signal in this cycle. The
// model's own adaptation engine and sequencer drive these ports otherwise,
// and stop doing so once a caller uses them.
void     dm_bt_coef_port(dm_bt_t *m, int adapt_wr, int adapt_index,
                         int adapt_data, int adapt_commit, int adapt_enable,
                         int seq_preset, int seq_shadow);

// Host requests of the current cycle on dm_coef_host_if, for a testbench
// that drives the FFE without the register file. The register file model
// issues the same requests itself from dm_bt_apb. Refusals are not applied
// here: the caller sends only what the register file would send.
void     dm_bt_host_port(dm_bt_t *m, int wr_shadow, int wr_staging,
                         int wr_index, int wr_data, int commit, int publish,
                         int owner_wr, int owner_req);

// Preset index of a sequencer load and the bank hold flag on dm_coef_if in
// the current cycle, and the publish index and readback select on
// dm_coef_host_if, for the same testbench. The index and the hold flag apply
// to this cycle only. The select stays until it is given again or PRESET_SEL
// is written.
void     dm_bt_seq_port(dm_bt_t *m, int seq_index, int seq_hold);
void     dm_bt_host_index(dm_bt_t *m, int publish_index, int preset_sel);

// Bank state. bank: 0 active, 1 shadow, 2 staging, 3 the preset that
// PRESET_SEL selects, DM_BT_BANK_PRESET(i) preset i. coef holds 32
// signed taps. Returns the cursor. Requests are arbitrated at the edge ending
// their cycle t: the winner copies the banks as they were during cycle t and
// drives vector t + 2 on, and a loser stays pending for the next edge. After
// dm_bt_end the active bank is the set of vector dm_bt_cycle() + 2.
int      dm_bt_bank(const dm_bt_t *m, int bank, int16_t *coef);
int      dm_bt_owner(const dm_bt_t *m);          // effective owner this cycle
int      dm_bt_pending(const dm_bt_t *m);        // a commit waits this cycle
int      dm_bt_last_source(const dm_bt_t *m);
int      dm_bt_commit_count(const dm_bt_t *m);

// -----------------------------------------------------------------------------
// Observation points, current cycle
// -----------------------------------------------------------------------------
// Each returns the expected valid bit of the point in the current cycle and,
// when valid, fills the arrays (lanes entries) and *vector.
int      dm_bt_ffe_out(const dm_bt_t *m, int64_t *vector, int16_t *y);
int      dm_bt_early_tap(const dm_bt_t *m, int64_t *vector, int16_t *y,
                         uint8_t *sym, uint8_t *rel);
int      dm_bt_late_tap(const dm_bt_t *m, int64_t *vector, int16_t *y,
                       uint8_t *sym, uint8_t *rel, int *mlse);
int      dm_bt_mlse_out(const dm_bt_t *m, int64_t *vector, uint8_t *sym,
                        uint8_t *rel);

// -----------------------------------------------------------------------------
// Per-vector results
// -----------------------------------------------------------------------------
// Results of vector v, kept for the last 256 vectors. Each returns 1 when v
// was accepted by the lane (valid at the ingress output) and is computed,
// 0 otherwise. y and the slicer decisions exist once vector v + 1 has been
// sampled. The MLSE, the path select and the decoder of vector v run at the
// start of cycle v + 10, once the table of cycle v + 9 and the enable of
// cycle v + 10 are known.
int      dm_bt_vector_y(const dm_bt_t *m, int64_t v, int16_t *y);
int      dm_bt_vector_decision(const dm_bt_t *m, int64_t v, uint8_t *sym,
                               uint8_t *rel);
// MLSE result of vector v and its number of merge events. Returns 1 when the
// MLSE decided v, judged on the rst_n history up to cycle v + 58 or up to the
// current cycle, whichever is earlier.
int      dm_bt_vector_mlse(const dm_bt_t *m, int64_t v, uint8_t *sym,
                           uint8_t *rel, int *merge_events);
// Decoded beat before lock gating: tdata and rel as packed 32-bit words
// (DM_BT_TDATA_WORDS and DM_BT_TUSER_WORDS), mlse bit.
int      dm_bt_vector_beat(const dm_bt_t *m, int64_t v, uint32_t *tdata,
                           uint32_t *rel, int *mlse);
// Corrected ingress samples of vector v (lanes entries)
int      dm_bt_vector_ingress(const dm_bt_t *m, int64_t v, int8_t *c);

// -----------------------------------------------------------------------------
// Output stream, current cycle
// -----------------------------------------------------------------------------
// Expected m_axis_tvalid. When 1, *vector is the vector number of the beat on
// the port and *status its DM_BT_BEAT_* bits. tdata and tuser (may be NULL)
// receive the packed port words, tuser with lock-gated flags and status.
int      dm_bt_port(const dm_bt_t *m, int64_t *vector, int *status,
                    uint32_t *tdata, uint32_t *tuser);
int      dm_bt_occupancy(const dm_bt_t *m);
int      dm_bt_out_active(const dm_bt_t *m);
uint32_t dm_bt_out_drops(const dm_bt_t *m);

// -----------------------------------------------------------------------------
// Status and counters
// -----------------------------------------------------------------------------
int      dm_bt_los(const dm_bt_t *m);
int      dm_bt_prbs_locked(const dm_bt_t *m);
uint32_t dm_bt_prbs_errors(const dm_bt_t *m);
uint32_t dm_bt_prbs_beats(const dm_bt_t *m);
uint32_t dm_bt_mlse_merges(const dm_bt_t *m);
uint32_t dm_bt_mlse_vectors(const dm_bt_t *m);
int      dm_bt_level_entry(const dm_bt_t *m, int index);   // accumulator E[i]
int      dm_bt_level_entries(const dm_bt_t *m);            // 16, or 64 with 8 states

// -----------------------------------------------------------------------------
// Loops, current cycle
// -----------------------------------------------------------------------------
// Sequencer state and last relock cause as in SEQ_STATUS, clock recovery
// phase PH (19 bits) and signed frequency F, target L and alpha, adaptation
// accumulator CA[k] and cursor. lock_count is the lock-test count of the
// last cycle, before it joins its window. window_count and window_drift are
// the count and D of the last window ended.
int      dm_bt_seq_state(const dm_bt_t *m);
int      dm_bt_seq_cause(const dm_bt_t *m);
int      dm_bt_seq_bin(const dm_bt_t *m);
uint32_t dm_bt_seq_relocks(const dm_bt_t *m);
uint32_t dm_bt_seq_lock_time(const dm_bt_t *m);
int      dm_bt_seq_hold(const dm_bt_t *m);
int      dm_bt_seq_preset(const dm_bt_t *m);           // last preset loaded
int      dm_bt_seq_last(const dm_bt_t *m);             // last locked, -1 for none
int      dm_bt_seq_order(const dm_bt_t *m, int position);
int      dm_bt_seq_score(const dm_bt_t *m, int preset);
int      dm_bt_seq_lock_count(const dm_bt_t *m);
int64_t  dm_bt_seq_window_count(const dm_bt_t *m);
int64_t  dm_bt_seq_window_drift(const dm_bt_t *m);
int      dm_bt_cdr_phase(const dm_bt_t *m);
int      dm_bt_cdr_freq(const dm_bt_t *m);
int      dm_bt_target_scale(const dm_bt_t *m);
int      dm_bt_target_alpha(const dm_bt_t *m);
int      dm_bt_target_beta(const dm_bt_t *m);              // BA >> 8, 0 with 4 states
uint32_t dm_bt_adapt_updates(const dm_bt_t *m);
int      dm_bt_adapt_acquire(const dm_bt_t *m);
int32_t  dm_bt_adapt_acc(const dm_bt_t *m, int tap);
int      dm_bt_adapt_cursor(const dm_bt_t *m);

// -----------------------------------------------------------------------------
// TI-ADC calibration and monitor, current cycle
// -----------------------------------------------------------------------------
// Calibration port values per slice (offset, gain, trim), saturation status,
// decision level L, updates made and the period counter t. The monitor gives
// its live counters (DM_BT_MON_*), the snapshot copies, the result set of the
// SNR estimate with its nominal dB value, and the histogram.
int      dm_bt_cal_offset(const dm_bt_t *m, int slice);
int      dm_bt_cal_gain(const dm_bt_t *m, int slice);
int      dm_bt_cal_trim(const dm_bt_t *m, int slice);
int      dm_bt_cal_saturated(const dm_bt_t *m, int slice);
int      dm_bt_cal_level(const dm_bt_t *m);
uint32_t dm_bt_cal_updates(const dm_bt_t *m);
int      dm_bt_cal_period(const dm_bt_t *m);
uint32_t dm_bt_mon_counter(const dm_bt_t *m, int index);
uint32_t dm_bt_mon_snapshot(const dm_bt_t *m, int index);
int      dm_bt_mon_snr_db(const dm_bt_t *m);
uint64_t dm_bt_mon_snr_signal(const dm_bt_t *m);
uint64_t dm_bt_mon_snr_error(const dm_bt_t *m);
uint32_t dm_bt_mon_snr_windows(const dm_bt_t *m);
uint32_t dm_bt_mon_hist(const dm_bt_t *m, int bin);
int      dm_bt_mon_hist_state(const dm_bt_t *m);

// -----------------------------------------------------------------------------
// Arithmetic kernels (also used by the self-test)
// -----------------------------------------------------------------------------
int      dm_bt_correct(int x, int offset, int gain);
int      dm_bt_ffe_round(int64_t sum);
int      dm_bt_slice(int y, int thr_lo, int thr_mid, int thr_hi, int margin,
                     int *rel);
void     dm_bt_derived_thresholds(int scale, int *lo, int *mid, int *hi);
int      dm_bt_gray(int level);   // (MSB << 1) | LSB

// Level estimator. The wide entry is index 16a + 4a' + a'' of the 64-entry
// table of the eight-state build.
int      dm_bt_level_init_entry(int scale, int alpha, int index);
int      dm_bt_level_init_wide(int scale, int alpha, int beta, int index);
int      dm_bt_level_round(int entry);                  // T from E
int      dm_bt_level_learn(int entry, int y, int step);

// MLSE. y holds the 64 steps of one block (warm-up, decided, traceback) and
// table the rounded levels T. A deficit block is a merge failure or a block
// whose warm-up does not fix the relative metrics at its decided start. The
// second test starts one exact chain from each state ahead of step 0 (the
// others infinite) and runs it through step 15.
int      dm_bt_mlse_bm(int y, int level, int shift);
void     dm_bt_mlse_block(const int16_t y[64], const int16_t table[16], int shift,
                          int margin, uint8_t sym[32], uint8_t rel[32],
                          int *merge_event);
int      dm_bt_mlse_deficit(const int16_t y[64], const int16_t table[16], int shift);

// Loops. round_shift is round(z / 2**k). The detector forms d = L level(a)
// with table NULL (early tap) and d = table[4 a[p] + a[p-1]] otherwise (late
// tap). It takes carry as y[-1], d[-1] and the symbol a[-1] (0..3) and leaves
// the vector's own there. cdr_update applies one update edge to F and PH. The
// adaptation kernels give the target t, one tap accumulator step and the
// coefficient written.
int64_t  dm_bt_round_shift(int64_t value, int shift);
int64_t  dm_bt_cdr_detect(const int16_t *y, const uint8_t *sym, int lanes,
                          const int16_t *table, int scale, int carry[3], int offset);
// Eight-state build: d = table[16 a[p] + 4 a[p-1] + a[p-2]] on the late tap,
// with carry[3] the symbol a[-2]
int64_t  dm_bt_cdr_detect_wide(const int16_t *y, const uint8_t *sym, int lanes,
                               const int16_t *table, int scale, int carry[4], int offset);
void     dm_bt_cdr_update(int64_t sum, int kp, int ki, int period, int max_step,
                          int *freq, int32_t *phase);
int      dm_bt_freq_preset(int bin, int step);
int      dm_bt_adapt_target(int scale, int alpha, int sym, int sym_prev);
int      dm_bt_adapt_target_beta(int scale, int alpha, int beta, int sym, int sym_prev,
                                 int sym_prev2);
int32_t  dm_bt_adapt_step(int32_t acc, int sign, int sample, int mu);
int      dm_bt_adapt_coef(int32_t acc);

// Monitor. mon_target is t = round(L (256 a + alpha a') / 256) from symbols
// 0..3, mon_bin the histogram bin of y, mon_db the nominal SNR in 1/256 dB,
// and mon_db_ok whether a dB value is within 0.01 dB of the exact ratio.
int      dm_bt_mon_target(int scale, int alpha, int sym, int sym_prev);
int      dm_bt_mon_bin(int y, int base, int shift);
int      dm_bt_mon_db(uint64_t signal, uint64_t error);
int      dm_bt_mon_db_ok(uint64_t signal, uint64_t error, int db);

// Full-length run over n symbols on exact metrics, all 0 at the start, with
// the traceback from the best end state
void     dm_bt_viterbi(const int16_t *y, int64_t n, const int16_t table[16],
                       int shift, uint8_t *sym);

#ifdef __cplusplus
}
#endif

#endif
