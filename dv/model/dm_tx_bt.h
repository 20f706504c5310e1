// =============================================================================
// dm_tx_bt.h : bit-true transaction model of the transmit lane
// =============================================================================
#ifndef DM_TX_BT_H
#define DM_TX_BT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DM_TX_BT_LANES_MAX           224
#define DM_TX_BT_TDATA_WORDS         14
#define DM_TX_BT_LATENCY             14
#define DM_TX_BT_FFE_LAG             6
#define DM_TX_BT_PD_LAG              10
#define DM_TX_BT_TAPS                8
#define DM_TX_BT_PD_POINTS           17

// Register offsets
#define DM_TX_REG_ID                 0x000
#define DM_TX_REG_CTRL               0x004
#define DM_TX_REG_ENC_CTRL           0x008
#define DM_TX_REG_UPDATE             0x00C
#define DM_TX_REG_STATUS             0x010
#define DM_TX_REG_IRQ_STATUS         0x014
#define DM_TX_REG_IRQ_ENABLE         0x018
#define DM_TX_REG_INFO               0x01C
#define DM_TX_REG_UNDERFLOWS         0x020
#define DM_TX_REG_UNDERFLOW_CTRL     0x024
#define DM_TX_REG_PRBS_SEED          0x030
#define DM_TX_REG_PATTERN_LO         0x038
#define DM_TX_REG_PATTERN_HI         0x03C
#define DM_TX_REG_COMMIT             0x040
#define DM_TX_REG_COMMIT_STATUS      0x044
#define DM_TX_REG_FFE_SHADOW_CURSOR  0x048
#define DM_TX_REG_FFE_ACTIVE_CURSOR  0x04C
#define DM_TX_REG_FFE_SHADOW_COEF    0x080
#define DM_TX_REG_FFE_ACTIVE_COEF    0x0A0
#define DM_TX_REG_PD_SHADOW          0x100
#define DM_TX_REG_PD_ACTIVE          0x180

#define DM_TX_BT_SOURCE_STREAM       0
#define DM_TX_BT_SOURCE_PRBS         1
#define DM_TX_BT_SOURCE_PATTERN      2

typedef struct dm_tx_bt dm_tx_bt_t;

// -----------------------------------------------------------------------------
// Ports of one cycle
// -----------------------------------------------------------------------------
// tdata word w holds s_axis_tdata bits 32w+31..32w, and dac[p] is the code of
// position p. Both use the first lanes positions only.
typedef struct {
  int      rst_n, presetn, tvalid;
  uint32_t tdata[DM_TX_BT_TDATA_WORDS];
  int      psel, penable, pwrite;
  uint32_t paddr, pwdata, pstrb;
} dm_tx_bt_in_t;

typedef struct {
  int      tready;
  int8_t   dac[DM_TX_BT_LANES_MAX];
  uint32_t prdata;
  int      pready, pslverr, irq;
} dm_tx_bt_out_t;

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
// lanes is a multiple of 32 from 32 to 224, otherwise NULL is returned. The
// model starts in cycle 0 with every register at its reset value and no slot
// in flight.
dm_tx_bt_t *dm_tx_bt_new(int lanes);
void        dm_tx_bt_free(dm_tx_bt_t *m);
int         dm_tx_bt_lanes(const dm_tx_bt_t *m);

// -----------------------------------------------------------------------------
// Cycle
// -----------------------------------------------------------------------------
// One call per clock cycle. in holds the inputs of the cycle, as sampled at
// its closing edge. out receives the outputs of the same cycle: tready,
// prdata, pready and pslverr from this cycle's inputs, dac and irq from
// flip-flops. The model then moves to the next cycle.
void        dm_tx_bt_cycle(dm_tx_bt_t *m, const dm_tx_bt_in_t *in, dm_tx_bt_out_t *out);

// Number of cycles run so far
int64_t     dm_tx_bt_cycles(const dm_tx_bt_t *m);

// -----------------------------------------------------------------------------
// Scoreboard access
// -----------------------------------------------------------------------------
// The queries below describe the vector that the last dm_tx_bt_cycle put on
// dac. valid is 0 when it was squelched, and then y and symbol return 0 and
// -1. y is the FFE output of position pos in quarter DAC codes, so the linear
// target of the predistortion is y / 4. symbol is the level index sent (0
// to 3), bits the source bits (MSB << 1) | LSB before precoding, or -1, and
// slot the stream-input cycle of the vector.
int         dm_tx_bt_out_valid(const dm_tx_bt_t *m);
int64_t     dm_tx_bt_out_slot(const dm_tx_bt_t *m);
int         dm_tx_bt_y(const dm_tx_bt_t *m, int pos);
int         dm_tx_bt_symbol(const dm_tx_bt_t *m, int pos);
int         dm_tx_bt_bits(const dm_tx_bt_t *m, int pos);

// Register value as a read in the next cycle would return it, without side
// effects. Returns 0 for an unmapped address.
uint32_t    dm_tx_bt_peek(const dm_tx_bt_t *m, uint32_t addr);

// -----------------------------------------------------------------------------
// Symbol coding
// -----------------------------------------------------------------------------
// Gray bits (MSB << 1) | LSB to level index, and the precoder step
// p[n] = (s[n] - p[n-1]) mod 4
int         dm_tx_bt_gray(int bits);
int         dm_tx_bt_precode(int symbol, int previous);

// Predistortion of one y through a table of 17 breakpoint codes
int         dm_tx_bt_predist(const int *table, int y);

#ifdef __cplusplus
}
#endif

#endif
