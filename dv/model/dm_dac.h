// =============================================================================
// dm_dac.h : static DAC model with compression and INL
// =============================================================================
#ifndef DM_DAC_H
#define DM_DAC_H

#ifdef __cplusplus
extern "C" {
#endif

#define DM_DAC_CODES            256
#define DM_DAC_POINTS           17

// Default figures of the verification DAC
#define DM_DAC_COMPRESSION      0.20
#define DM_DAC_BOW              1.50
#define DM_DAC_RANDOM_LSB       0.15
#define DM_DAC_SEED             0x0dac5eedu

typedef struct {
  double   compression;
  double   bow;
  double   random_lsb;
  unsigned seed;
  double   err[DM_DAC_CODES];
} dm_dac_t;

// -----------------------------------------------------------------------------
// Transfer
// -----------------------------------------------------------------------------
// Output in LSB for codes -128..127, where the ideal DAC gives the code
// itself. err is indexed by code + 128.
void   dm_dac_init(dm_dac_t *dac, double compression, double bow, double random_lsb,
                   unsigned seed);
void   dm_dac_ideal(dm_dac_t *dac);
double dm_dac_out(const dm_dac_t *dac, int code);
double dm_dac_out_static(const dm_dac_t *dac, int code);

// -----------------------------------------------------------------------------
// Predistortion fit
// -----------------------------------------------------------------------------
// Breakpoint codes B[0..16] of the transmit predistortion that bring the
// static transfer closest to the linear target y / 4, over every y whose
// target the DAC can reach. Each code is within the signed 9-bit range.
void   dm_dac_fit(const dm_dac_t *dac, int table[DM_DAC_POINTS]);

// Ratio level mismatch of four output levels, lowest first
double dm_dac_rlm(const double level[4]);

#ifdef __cplusplus
}
#endif

#endif
