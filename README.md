# Domaso-DSP receive and transmit lanes

Domaso-DSP is one lane pair of a 1.6T optical-module DSP. The receive lane
`dm_lane` is a 107.52 GBd PAM4 receiver that takes 224 eight-bit ADC samples
per cycle at 480 MHz and delivers 448 decoded bits and 224 reliability flags
per cycle on an AXI4-Stream master. The transmit lane `dm_tx_lane` takes 448
Gray-coded bits per cycle on an AXI4-Stream slave and drives a 224-way
time-interleaved DAC with 224 eight-bit codes per cycle. The RTL is
hand-written SystemVerilog, and the testbenches check it against a C
reference model over DPI-C.

```
 adc_sample -> ingress -> FFE -+-> slicer -> delay line -+-> path -> decoder -> stream -> m_axis_*
 (224 x 8)     align      32   |   3 thr.    (MLSE       |   select  precode    FIFO
               offset     taps |   margin    latency)    |     |     inverse    gaps
               gain, LOS   ^   +-> MLSE, 4 states -------+     |     Gray       drops
                  |        |   |     ^ level table             |     PRBS31
                  |        |   |   level estimator <-----------+ late tap
                  |        |   +-------------------------+     |
                  |    adaptation <---- window RAM       |     |
                  |        ^              clock recovery <-----+ early/late tap -> pi_code
                  +--> link sequencer: LOS, lock test, search, training, MLSE enable, relock
 APB4 ------> dm_regs ------ shadowed fields, loop settings, interrupts ---> skew_trim, irq
                  ^
 ingress output -> TI-ADC calibration -> ingress offset and gain, skew_trim
 early, late tap -> monitor: histogram, SNR, disagreements, event counters

 s_axis_* -> stream in -> encoder -------------> FFE -----------> predistortion -> output -> dac_code
 (448)       underflow    stream, PRBS31,        8 taps           16 segments       squelch   (224 x 8)
             fill         pattern, Gray,         cursor           17 breakpoints    valid
                          1/(1+D) precoding      active/shadow    active/shadow
 APB4 ------> dm_tx_regs -- shadowed source, commits, underflow counter, interrupts ---> irq
```

## Release state

This is release 1.2. Release 1.0 was the receive lane alone. Release 1.1
added the transmit lane with its model, tests, proofs, synthesis and layout,
and a first redesign of the receive lane's own loops for a cold start (an
acquisition gear, a scale tracker that the slicer thresholds follow, the
host's alpha and scale taken with the commit at MLSE enable, alpha held at 0
on the slicer path, and an alpha dither that is off at reset).

Release 1.2 redesigns the own loops a second time and adds the eight-state
build. The single preset bank is a list of four presets whose reset values
are a generic family designed by MMSE for a Gaussian low-pass channel, the
sequencer ranks the presets at every acquisition start with the phase
turning and searches them best first with an early fail per bin, it holds
the active bank from the acquisition start to MLSE enable, and the clock
recovery detector works on the expected FFE outputs of the learned level
table. From the common cold-start setting the long profile now locks.

The build parameter `MLSE_STATES` selects the MLSE. At 4, the default, the
lane is the four-state lane described here. At 8 it decides on the two-tap
target 1+alphaD+betaD^2 with an eight-state reduced-state trellis, a
64-entry level table and a `beta` loop, on the same ports and register map.
Both builds are linted, elaborated, tested and measured for coverage in
`make ci`, and the eight-state trellis has proofs and mutants of its own.
The eight-state build meets its bit-exactness, block-invariant, throughput,
latency and host-loaded BER targets, and its units and MLSE block keep
208 ps of slack at full width apart from the sequencer.

Targets that are not met are listed under known issues with their best
figures. In both builds these are the own-loop BER ratios, the acquisition
BER limit and the jitter-transfer peak, and in the four-state build the
acquisition budget with a wrong first preset. The eight-state lane netlist
was not checked, because its synthesis needs more than this machine holds,
and the eight-state sequencer misses the slack target at full width.

## Features

The following units are built and tested in this release.

- Ingress with per-slice alignment, offset and gain correction, a rail flag
  for every slice whose raw code sits at +127 or -128, and a loss-of-signal
  detector with hysteresis whose settings are taken once per window.
- A 32-tap FFE at full parallelism with 10-bit coefficients, a selectable
  cursor, exact sums with rounding and saturation, and Booth-recoded partial
  products in a 4:2 compressor tree. It has active, shadow and staging
  banks and a list of four presets, published by index and read back
  through `PRESET_SEL`, with the commit arbiter and the host and adaptation ownership
  rules.
- A three-threshold slicer with margin-based reliability, a RAM delay line
  matched to the MLSE latency, and the run-time path select.
- A level estimator with a 16-entry table of expected FFE outputs per
  (current, previous) symbol pair, host access, initialisation from a scale
  and alpha, and sign-error learning from the final decisions while
  `LEVEL_CTRL.FREEZE` is 0 and always while alpha adapts.
- A four-state MLSE on a 1+alphaD target: sliding-block parallel Viterbi
  with blocks of 32 decided symbols, 16 warm-up and 16 traceback symbols,
  modulo path metrics, branch metrics one stage ahead, pointer-jumping
  traceback, merge-check counting and reliability flags from the survivor
  metric margin. The path select moves between the slicer and the MLSE per
  vector at run time.
- An eight-state build of the MLSE (`MLSE_STATES` 8) on the target
  1+alphaD+betaD^2: a reduced-state trellis whose state is the last symbol
  and the subset of the one before, with that symbol kept exactly on each
  survivor, four-way add-compare-select, 64 branch metrics a step computed a
  stage ahead, 14-bit modulo metrics, and the block geometry, tie rules,
  traceback, merge check and reliability flags of the four-state trellis.
  The level table has 64 entries, initialised with `beta` and learned with
  a larger step in the acquisition gear, and clock recovery, the lock test,
  the adaptation error and the SNR estimate use the two-tap target. `beta`
  adapts from the correlation of error signs two symbols apart, pulls tap
  C+2, is 0 on the slicer path and takes `ADAPT_INIT.BETA` at MLSE enable.
- A decoder with the optional 1/(1+D) mod-4 precoding inverse, Gray decode
  and a PRBS31 checker that runs 448 bits per cycle and never locks on an
  all-zero stream.
- An AXI4-Stream output FIFO with the sink contract, drop counting and gap
  marking.
- Clock recovery: a Mueller-Muller detector on the expected FFE outputs
  (the scaled levels on the early tap, the learned level table on the late
  tap) with exact Booth products of every position summed in a pipelined
  carry-save tree, a proportional-integral loop with a frequency integrator
  whose update is spread over two edges, a 19-bit phase accumulator, a
  phase-code step clamped to `MAX_STEP` and computed modulo 128, a phase
  turn of whole codes in preset ranking, and the manual code.
- An adaptation engine: delayed sign-error LMS on one rotating position per
  vector, with windows captured at the FFE input and held in a RAM until
  their decisions arrive, the main and first precursor taps held, the target
  scale by sign-sign LMS, and alpha from the error signs of adjacent
  positions, with tap C+1 pulled by every alpha step. Alpha steps only on
  MLSE decisions and is 0 on the slicer path. An acquisition gear raises the
  tap and target steps for a programmable time after MLSE enable, and an
  alpha dither on the rate of low-margin MLSE decisions can follow it
  (`ADAPT_CTRL.DITHER`, 0 at reset). `ADAPT_CTRL.ALPHA_EN` is 1 at reset.
- A link sequencer: wait for signal, a ranking of the four presets by the
  lock-test count over slots in which the phase code turns by
  `SEQ_RANK.STEP` at every update, a stepped frequency search over the
  ranked presets with an early fail once a window count passes
  `SEQ_EARLY.THRESH`, the last locked preset tried first after a relock, a
  hold of the active bank from the acquisition start to MLSE enable that
  refuses host commits with `PSLVERR`, a lock
  test on unreliable flags, on a registered bound around the target of each
  decision and on the proportional phase movement, phase lock, FFE training,
  MLSE enable with the level table initialised, locked, and relock on loss
  of signal, loss of lock, a timeout or a command. A scale tracker sets the
  target scale from the mean magnitude of the FFE output during ranking,
  search and phase lock, and the slicer thresholds follow the target scale
  (`SLICER_CFG.FOLLOW`), so no scale setting depends on the channel. Under
  host ownership the host's alpha and scale are taken with the commit at
  MLSE enable, and lock waits for the end of the acquisition gear.
- TI-ADC background calibration: offset, gain and timing skew of every
  slice estimated from one decimated sample per slice and vector, sign-step
  updates at vector boundaries, the common mode removed over the updating
  slices, per-slice override and freeze, pause on loss of signal, and a
  saturated slice, found from its corrected level or from the rail flag of
  its raw code, held together with its neighbours' trims.
- A monitor: a 256-bin histogram of FFE outputs over a programmable position
  subset in a RAM, an SNR estimate in dB from piecewise-linear base-2
  logarithms, slicer-versus-MLSE disagreement counts through a pipelined
  tree, and saturating counters of reliability, merge, relock and LOS events
  read as one set through a snapshot.
- An APB4 register file with shadowed fields and W1C interrupts, described
  for software in `sw/dm_lane_regs.h`.

The transmit lane has the following units.

- A stream input with `s_axis_tready` high whenever the lane is enabled and
  out of reset, and underflows counted only after the first beat of data
  mode, filled from the pattern, counted and flagged by a sticky interrupt.
- An encoder with the source selected at a vector boundary among the
  stream, a PRBS31 generator with a programmable seed that advances 448 bits
  per cycle by a constant state-advance matrix, and a repeating 64-bit
  pattern, then Gray encoding and optional 1/(1+D) mod-4 precoding as a
  pipelined alternating prefix sum with the carried symbol entering last.
- An 8-tap symbol FFE with a selectable cursor, 9-bit signed taps, an exact
  sum with rounding and saturation, and a window across vector boundaries.
- A DAC predistortion of 16 linear segments with 17 breakpoint codes,
  interpolated per position and saturated to the DAC range.
- Active and shadow FFE sets and predistortion tables, committed atomically
  at a vector boundary and reset by `presetn` only.
- An output register with a valid bit through the pipeline and squelch to
  code 0 while disabled, in reset and until the first valid vector.
- An APB4 register file in its own 4 KB space, described for software in
  `sw/dm_tx_regs.h`.

The transmit lane's datasheet is `doc/tx_lane.rst`, and its DAC model and
the loopback through the receive lane are described with the channel
profiles.

The datasheet is in `doc/`. It holds the interface with every port and
register, the architecture, the channel profiles used by the tests, the test
plan and the design review.

## Build and test

The test command is `make ci`, which runs `make lint`, `make elab`,
`make formal`, `make mutants`, `make test` and `make coverage` and fails if
any of them fails. CI calls it through `.ci/run`, which installs the Debian
packages it needs and checks that the HDL tools are present.

- `make lint`: Verilator `-Wall` and slang on both lanes at widths 224 and
  32, the receive lane in both of its builds.
- `make elab`: Yosys reads both lanes at both widths, the receive lane in
  both builds, and finds no latch,
  combinational loop, undriven or multiply driven net. It also runs
  `make boundary`, which lists every unit output that feeds another unit
  without a flip-flop and fails on one missing from
  `syn/boundary_exceptions.txt`.
- `make formal`: SymbiYosys proofs of the FFE bank swap and ownership,
  sequencer progress, output stream order and path select at small sizes,
  and of the transmit lane's commits, bank timing, stream order, underflow
  count and output flow.
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`,
  each applied to a copy of the tree and run against its test.
- `make test`: the C model self-tests, the unit testbenches, the lane tests
  and the eight-lane test. The tests that measure a target of the
  requirements run on the full-width lane (`dv/tests/tests.list`), and the
  others on the lane built at width 32 (`dv/tests/tests_w32.list`), as the
  test plan explains. The transmit lane's tests follow the same split
  (`dv/tests/tx_tests.list` and `dv/tests/tx_tests_w32.list`), and the
  loopback from the transmit lane through the DAC, channel and ADC models
  into the receive lane runs at width 32 (`dv/tests/loopback.list`, also
  `make loopback`). The eight-state build has its own full-width and
  width-32 testbenches and lists (`dv/tests/tests_s8.list` and
  `dv/tests/tests_s8_w32.list`, results named `s8/` and `s8w32/`). The
  lane at width 32 is also built with the RAM macros and a macro model that
  gives no defined word for a read of the address written in the same cycle
  (`dv/tests/tests_w32m.list`, results named `w32m/`). Tests
  listed in `dv/tests/known_issues.list` are reported but do not fail the
  target.
- `make coverage`: merges the line, branch and cover-point counts that the
  unit tests and the width-32 lane tests leave, and reports them per unit
  with the exclusions of `dv/coverage/exclusions.txt`.

Outside CI, `make synth` synthesizes and times every unit on its own at full
width (one unit with `make synth-unit-<name>`), and `make synth-acs`, `make
synth-mlse` and `make synth-ffe` time one ACS step, one MLSE block and one
FFE position. `make boundary-timing`, which `make synth` also runs, maps the
lane at width 32 with every unit kept and times every path through the unit
outputs listed in `syn/boundary_exceptions.txt`. `make pnr` lays out the
units one by one (one with `make pnr-<name>`). `make netlist-test` runs the
flow's synthesis step on the lane at width 32 and runs the bit-exact test
`bitexact_p0` on that netlist, comparing the ports with the bit-true model.
`make netlist-test MLSE_STATES=8` does the same for the eight-state lane
with `bitexact_mlse_p0`, and `make netlist-test-tx` for the transmit lane
with `tx_stream`. The transmit units are in `make synth` and `make pnr` as
`tx_<name>`.
`make xcheck` synthesizes every unit of the layout list at its layout width,
and the adaptation engine and the calibration whole, and simulates each
netlist in Icarus from unknown values through reset. `make xcheck-lane`
does so for the lane at width 32 in the build that `MLSE_STATES` selects. `make acq-model` sweeps
the closed-loop acquisition of the bit-true model, `make alpha-model` gives, per
profile in the double-precision model, the BER against alpha and against the
sampling phase with the rest points of the loops, and runs the bit-true
closed loop at both widths, `make snr-points` reruns the
double-precision search for the alpha and SNR point of each profile
(`dv/tests/cases/snr_points.txt`), `make snr-points-8` does the same for
the eight-state receiver with alpha and beta
(`dv/tests/cases/snr_points_8.txt`), and `make mlse-scale` checks the MLSE
branch-metric clip at those points. `make octal` builds and runs only the
eight-lane test. `make synth-mlse-shared` times the logic that the MLSE
blocks share at width 32, with the block stubbed. The eight-state build is
selected by `MLSE_STATES=8` in `make synth`, `make synth-acs`,
`make synth-mlse`, `make synth-mlse-shared`, `make synth-bm` (the branch
metrics of one step, squared and, for an area comparison, absolute) and
`make synth-unit-<name>`, by `ACQ_STATES=8` in `make acq-model` and by
`JITTER_STATES=8` in `make jitter-model`.

The full-width lane testbenches of both builds and the eight-lane
testbench link the MLSE block as a Verilator library built once per build
from the RTL, and
`dv/sim/sim.vlt` keeps the MLSE stages and steps out of inlining. The tools are
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy and the
OpenROAD flow scripts with ASAP7, as installed on the build machine.

## Measured results

Each figure below names the target that measured it, and comes from one
`.ci/run` on a clean clone unless the row says otherwise. Rows marked w32
ran on the lane built at width 32. The data-path tests load coefficients and
the level table from the host. The loop tests start from the cold-start
settings of the datasheet, the same on every profile, and then leave the
lane to the sequencer. Under host ownership they also load the shadow bank
with the 1+alphaD design of the profile, which the sequencer commits at MLSE
enable. The acquisition and own-loop BER rows come from the cold-start
settings. The eight-lane row gives the figures of release 1.0, measured
with the preset, slicer scale and margin of each channel's own design. From
the cold-start settings its two long-profile lanes do not lock, a known
issue. In every single-lane test the scoreboard compares
`pi_code`, every observation point, every beat and every register read with
the bit-true model in every cycle, and no test showed a mismatch. The
transmit tests compare every DAC code, `s_axis_tready`, `irq` and every APB
response with the transmit lane's bit-true model in every cycle. The
eight-lane test has no bit-true model and checks each lane against its own
transmitter and against an undisturbed run. The figures of the four-state
tests come from one `.ci/run` on a clean clone of f43fdaa, which passed in
40 min 9 s on eight cores with 131 tests passed and the 10 failures of the
known-issues list. The four-state build is unchanged since then apart from
`MLSE_CTRL.STATES`, the `LEVEL_WIDE` range and the gear limit of
`MU_TARGET` (see the known issues). The figures of the eight-state build,
the mutants and the coverage come from one `.ci/run` on a clean clone of
9a05a12, which ran 51 min 27 s on eight cores shared with other jobs. Its
lint, elab and formal stages passed, and 157 tests passed with the 13
failures of the known-issues list. Its mutant stage failed on m113 and its
coverage stage on the line coverage of the level estimator (81.0 %, from
the new constant functions of the 64-entry table). After that run, m113 was
proved equivalent by eqy and run alone with `dv/mutants/run.sh m113`
(rc 0), the constant functions were excluded and `make coverage` was run
again on the counts of that run (passed), and `s8w32/dither_tie` was added
and passed.
A `.ci/run` on a clean clone of d1f1e76, the eight-state tree before the
closure work, passed in 43 min 17 s on eight cores with 158 tests passed,
the 13 known-issue failures, 94 mutants killed, 15 equivalent and 3 listed,
and coverage of 98.4 % line and 98.2 % branch. A `.ci/run` on 1dc21b8,
with the closure work merged, passed lint, elab and the tests apart from
the two MLSE unit testbenches, whose file lists missed the new stage
checker, so their mutants were undecided and coverage lacked their counts.
It also had the time-out of `mlse_modulo8`. The file lists were fixed and
both unit tests passed alone, and `make formal` now reports that proof as
a known issue. A `.ci/run` on a clean clone of 55e37cc, the tree of this
release apart from README changes, passed in 107 min 50 s on eight cores
with no other job running, with 166 tests passed and the 13 known-issue
failures (the three `s8/ber_loops_*` ones at their 900 s time-out), 94
mutants killed, 15 equivalent and 3 listed, and coverage of 98.9 % line
and 98.6 % branch. A run on 039840d, which differs from it in documents
alone, took 64 min 45 s on eight cores shared with a layout run, with the
same results. CI was not run on two cores (103 min 26 s for release
1.1). CI takes longer than the half hour it aims at on eight cores.

| Figure | Result | Target |
|---|---|---|
| Throughput, 10,049 cycles with commits, publishes and register writes | 224.00 symbols per cycle, no bubble, no vector lost or repeated | `make test` (throughput) |
| Throughput through 68 path switches between slicer and MLSE | 2,697 beats in 2,697 cycles, no symbol lost, repeated or shifted | `make test` (path_switch) |
| Throughput through relocks | 8 relocks, 4,423 beats in 4,423 cycles, 224.00 symbols per cycle, no symbol lost or repeated | `make test` (throughput_relock) |
| Latency, ADC port to output beat, `tready` high, slicer path | 63 cycles (requirement at most 64) | `make test` (latency) |
| Latency, ADC port to output beat, `tready` high, MLSE path | 63 cycles (requirement at most 64) | `make test` (latency_mlse) |
| Bit-exactness against the bit-true model, three channel profiles | Every FFE output, decision and beat equal, slicer and MLSE path | `make test` (bitexact_p0 to p2, bitexact_mlse_p0 to p2) |
| Decoded bits against the transmitter, three profiles | 0 errors in 1.35 million symbols each on the slicer path and 0.83 million on the MLSE path | `make test` (bitexact_p0 to p2, bitexact_mlse_p0 to p2) |
| Acquisition from the cold-start settings, random phase, host ownership, 17 runs over the three profiles at -150 to +150 ppm, each profile at its BER point | 16 runs locked within 15,772 cycles of the lane enable (requirement 60,000), BER after lock 1.2e-4 to 6.1e-4 over 10^6 symbols (requirement below 1e-3). `acq_short_0` did not lock within 60,000 cycles, a known issue | `make test` (acq_*) |
| Acquisition from the cold-start settings at the phase, offset and seed of the worst runs of the release 1.1 sweep, adaptation ownership | Locked at 24,566 (short), 28,852 (long) and 29,078 cycles (jittery), BER after lock 3.9e-4, 1.6e-3 and 1.1e-3, so the long and jittery runs miss the 1e-3 limit, a known issue | `make test` (acq_at_*) |
| False lock at the reset lock-test settings, w32 | Short and jittery profiles at -150 ppm and the long profile at +150 ppm locked at 11,186, 11,220 and 13,524 cycles, BER after lock 1.1e-4, 7.1e-5 and 8.9e-5 | `make test` (w32/false_lock_p0 to p2) |
| Slips after lock, w32 | +150 ppm step: loss of lock after 1,066 cycles, locked again 10,727 cycles later. Half-UI jump: 1,170 and 10,209 cycles. One-UI jump: lock kept (a known issue). BER after each 1.0e-4 to 1.2e-4 | `make test` (w32/slip_freq, w32/slip_jump) |
| Closed loop at +150 and -150 ppm, w32 | 51 UI wraps in 10,417 cycles each way, no slip, largest `pi_code` step 32 with `MAX_STEP` 32 (the preset ranking turns the phase by `MAX_STEP`), and 1 with `MAX_STEP` 1, BER 1.0e-4 and 1.1e-4 | `make test` (w32/cdr_wrap) |
| Taps and phase with adaptation and a detector offset, w32, 40,960 cycles | Mean phase moved 2.42 codes after 3 time constants, no tap at a limit in 41,666 updates, BER 1.9e-4 | `make test` (w32/drift) |
| Alpha dither with every decision a tie (`MLSE_CFG.MARGIN` 0 after lock), jittery profile, w32 | Alpha read 12 to 20/256 around its centre of 16/256 over 4 decisions, 0 low-margin flags in 35,500 MLSE vectors | `make test` (w32/dither_tie) |
| `BA` at its limits by host relocks under adaptation ownership, jittery profile, eight-state w32 | Locked at 24,120 cycles. With `ADAPT_INIT.BETA` 127 and `MU_TARGET` 0, MLSE mode 9,269 cycles after the relock and `BA` at 32,767 in 663 cycles. With `ADAPT_INIT.BETA` -128, MLSE mode 8,771 cycles after the relock and `BA` at -32,768 in 315 cycles, beta -36/256 after 20,000 cycles. No model mismatch | `make test` (s8w32/beta_bounds) |
| Full-length Viterbi check of the eight-state trellis with `MLSE_CFG.SHIFT` 1, w32 | 2,998 blocks compared, 97 overlap-deficit events, 14 merge events, 0 blocks that differ from the full-length run, branch metrics at 2047 in 3,085 decided vectors | `make test` (s8w32/mlse_shift1) |
| Loss of signal and return, w32 | Locked again 11,377 cycles after the return, BER 1.4e-4 before and 1.2e-4 after, but two relocks where the test expects one, a known issue | `make test` (w32/los_relock) |
| Bank hold, w32, both ownerships | A host commit in wait for signal, preset ranking, frequency search, phase lock and FFE training, and in the cycle of a preset load, refused with `PSLVERR` with `STATUS.SEQ_BANK` 1 and the active bank unchanged. The host's set reaches the active bank through the sequencer's commit at MLSE enable | `make test` (w32/bank_hold) |
| Preset list, w32 | Reset values of the four presets equal to the generated family, publish to each index and readback, a publish in the cycle of a load of the same index (the load takes the old set), a lock with each preset, early fail | `make test` (w32/preset_list) |
| `ADAPT_CTRL.MU` and `GEAR_MU` written while updates run, w32 | 0 taps off the step taken with the `MU` of the cycle before the update, every tap equal to the model in every cycle | `make test` (w32/adapt_mu_write) |
| MLSE blocks against a full-length Viterbi run, w32 | 2,998 blocks, 264 overlap-deficit events, 0 other blocks different; `MLSE_MERGES` 11, equal to the model | `make test` (w32/mlse_viterbi) |
| Backpressure within the sink contract, w32 | 21 stall cycles, no drop | `make test` (w32/backpressure_in) |
| Backpressure past the contract, w32 | 338 drops, `OUT_DROPS` 338, gaps on the right beats | `make test` (w32/backpressure_out) |
| Calibration from random slice mismatches, w32, datasheet settings and cycles (292,000; long profile 1,314,000) | Residual offset, gain and skew: short 0.74 LSB, 0.46 %, 1.7/1024 UI; long 0.52 LSB, 0.77 %, 4.9/1024 UI; jittery 0.86 LSB, 0.42 %, 1.9/1024 UI (limits 1.0 LSB, 1.0 %, 4/1024 UI and 10/1024 UI on the long profile) | `make test` (w32/cal_conv_p0 to p2) |
| BER with calibration on against the double-precision model with an ideal ADC, w32, 2x10^6 symbols | Ratio 1.08 short, 1.17 long, 1.07 jittery (test limit 2) | `make test` (w32/cal_conv_p0 to p2) |
| One ADC slice stuck at full scale with calibration running, w32, short profile 6 dB above its BER point | Lock kept, BER 1.6e-2 while stuck and 0 over 201,280 symbols after, the slice's values and its neighbours' trims held | `make test` (w32/cal_sat_slice) |
| One slice with its gain corrected down by 4 % and a 3 LSB offset, stuck at +127 and then -128, w32 | Flagged at both rails from its raw code, its values and its neighbours' trims held | `make test` (w32/cal_sat_rail) |
| Eight lanes at width 32 on one clock, each with its own channel, 112,500 cycles, an undisturbed and a disturbed run | Every lane locked 8,624 cycles after its enable. BER against the transmitter after lock 8.8e-5 to 1.5e-4, PRBS31 BER to the end 8.9e-5 to 1.2e-4. Calibration residuals after 32,768 cycles: offset 0.41 to 0.75 LSB, gain 0.35 to 1.05 %, skew 2.6 to 7.0/1024 UI. Six lanes relocked 7,749 to 8,809 cycles after a reset, a signal return or a command, and every lane's port digests equalled the undisturbed run up to its own disturbance | `make test` (octal/eight_lanes) |
| Monitor SNR against a double-precision 10 log10(S/E) of the same samples, w32 | Largest difference 0.0027 dB over 59 results (datasheet bound 0.01 dB) | `make test` (w32/mon_snr) |
| Transmit throughput, 3,000 cycles with 62 commits, 53 source changes and register writes | 224.000 symbols per cycle, no gap | `make test` (tx/tx_throughput) |
| Transmit latency, accepted beat to its DAC codes | 14 cycles for all 430 beats (requirement at most 16) | `make test` (tx/tx_latency) |
| DAC output against the linear target `y/4` over a PRBS31 run, DAC model at its default figures, random per-code error left out | Fitted table 0.247 LSB RMS, 0.721 LSB peak, ratio level mismatch 0.9969. Identity table 6.154 LSB RMS, 12.742 LSB peak, 0.9263 (requirement 0.5 LSB RMS, 1 LSB peak, at least 0.98) | `make test` (tx/tx_dac_linearity) |
| Transmit lane against its bit-true model, w32, 18 tests over every source, precoding, cursor, commits, underflows, enables and both resets | Every DAC code, `s_axis_tready`, `irq` and APB response equal in every cycle. Five of the tests also check codes and register timing computed from the datasheet without the model | `make test` (tx32/*) |
| Loopback, transmit lane through the DAC, channel and ADC models into the receive lane, both at width 32, PRBS31, default SNR of each profile | 0 errors in 1,280,384 bits on every profile, with precoding off and with precoding on at both ends | `make test` (loopback/loopback_p0 to p2, loopback_precode_p0 to p2) |
| Loopback BER at each profile's BER point, precoding off, 4,000,384 bits each | Short, long, jittery: nonlinear DAC with fitted table 1.107e-4, 8.524e-5, 8.274e-5. Ideal DAC 1.077e-4, 8.374e-5, 7.974e-5. Nonlinear DAC with the identity table 1.230e-4, 1.077e-4, 9.099e-5 | `make test` (loopback/loopback_ber_p0 to p2) |
| Loopback BER at each profile's BER point, precoding on at both ends, nonlinear DAC with fitted table, 4,000,384 bits each | Short, long, jittery: 2.050e-4, 7.299e-5, 1.585e-4, that is 2.05, 0.73 and 1.59 times the double-precision model without precoding (limit 3 times, the BER target of 1.5 doubled for the precoding) | `make test` (loopback/loopback_ber_precode_p0 to p2) |
| Loopback on the long profile at its default SNR with a programmed transmit pre-emphasis (taps -6, 109, -13 at cursor 1), a second set (-4, 116, -8) committed while data flows and the receive design reloaded for it | 0 errors in 1,290,240 bits, PRBS31 lock 69 cycles after the receive lane enable, every transmit port equal to the bit-true model in 20,755 cycles | `make test` (loopback/loopback_ffe_p1) |
| Lint, Verilator `-Wall` and slang, both lanes at widths 224 and 32 | Clean, two waivers on the receive lane and one on the transmit lane (the `dm_pkg` parameters it does not use), each with its reason | `make lint` |
| Elaboration, both lanes at widths 224 and 32 | No latch, loop, undriven or multiply driven net | `make elab` |
| Unit outputs feeding another unit without a flip-flop, receive lane at width 32 | 56, each listed with its depth, none unlisted | `make boundary` |
| Setup paths through those 56 outputs (1,075 bits), lane at width 32 mapped by the flow's synthesis step with every unit kept, slow corner, 2,080 ps, before placement, run outside `.ci/run` on f3e5d66 | Worst slack +473 ps (sequencer state through `seq.scale_init` into the adaptation engine), none below 208 ps. The MLSE block is reduced to its input registers, and no exception path reaches past them | `make boundary-timing` |
| Formal proofs at small sizes | 14 of 15 unbounded, and `mlse_modulo8` runs past the 600 s limit, a known issue. Receive lane: MLSE table, y window and `MLSE_CFG` per vector at width 32 with eight states (k-induction 4), FFE bank swap (k-induction 8), ownership (4), sequencer progress (3), output stream order and path select (PDR). Transmit lane at width 32: commits against a model of the APB writes and underflow count and output flow (PDR), stream order and fill through the encoder (k-induction 8), FFE set and predistortion table of each slot, at one or two positions per proof (k-induction 6 to 8) | `make formal` |
| Mutants, deliberate one-line faults on copies of the RTL, each on the cheapest test that catches it | 112 rows: 94 killed, 15 proved equivalent by eqy, 3 survived and listed (m021 and m040 waived, m103 open). Twelve rows (m105 to m116) were drawn with seed 2614 over the lines of the eight-state build, and four of them (m105, m111, m113, m115) are proved equivalent, m113 at width 32 only. Rows m072 and m076 left the table with their lines. No rows were drawn over the preset ranking, early fail and bank hold | `make mutants` |
| Coverage of the RTL, bound checkers left out, unit tests and w32 lane tests of both lanes | Line 98.4 %, branch 98.3 %, with the width-32 runs of both builds, every unit at or above 91.1 % (clock recovery lines), 48 points excluded with their reasons in `dv/coverage/exclusions.txt`, all 60 cover points of the test plan hit, among them the `LEVEL_WIDE` writes of both builds, every eight-state survivor, a branch metric at 2047, a merge event of the eight-state build and `BA` at both limits. `w32/cal_conv_p1` and `w32/los_relock` fail as known issues and leave no counts | `make coverage` |
| Full-width lane testbench, measured on a loaded machine | 29 MB of C++ and a 49 MB MLSE block library, against 638 MB before the library and the configuration file. 867 cycles per CPU second on bitexact_p0, against 170 | `make build/lane/sim`, `make build/test/bitexact_p0.res` |
| Bit-exact lane test on the netlist of the flow's synthesis step, w32, short profile | 6,109 beats and 41 APB reads equal to the bit-true model over 6,190 cycles, `pi_code`, `skew_trim` and `irq` equal in every cycle, 0 bit errors in 6,006 beats against the transmitter. Netlist of 1,959,279 cells (synthesis 13.8 min, 4.5 GB), 175 MB of C++, 982 cycles per CPU second on a loaded machine. Run on 8844cb0, before the late-tap select became a flop | `make netlist-test` |
| Reset from unknown values, every unit netlist at its layout width and the adaptation engine and calibration whole at width 32, in Icarus with the PDK cell models, 16 reset cycles, 2,000 cycles after, two stimuli | Every control output known in every cycle (`m_axis_tvalid` and the tuser status bits, `pready`, `pslverr`, `irq`, `pi_code`, `skew_trim`, valids, strobes, states) in the 17 runs that have one, except the monitor, which fails on the current tree (see the known issues). The MLSE stage, ACS step, FFE position and calibration sums have no control output. Run unit by unit with `make xcheck-<name>`, with seeds 1 and 2 on the other units, whose sources have not changed since, seeds 1 and 2 on the sequencer and the slicer after their last change, seed 1 on the three adaptation runs after their last change and on the calibration sums. The calibration engine and the whole calibration were run again after the correction state gained its reset, with no input held during reset, `xcheck-tical_engine` with seeds 1 and 2 and `xcheck-tical_whole` with seed 1. The eight-state level estimator ran with `make xcheck-level8` and seed 1 (35,043 cells, 1,141 flops), and `xcheck-mlse_stage8` was not run | `make xcheck` |
| Transmit lane from unknown values, netlist of the flow's synthesis step at width 32 (77,227 cells, 5,680 flops) and each transmit unit at `LANES` 32, in Icarus, 16 reset cycles, 2,000 after, both stimuli | `s_axis_tready`, `pready`, `pslverr`, `irq` and every `dac_code` bit known in every cycle, `dac_code` 0 (squelched), in all 7 runs. The random APB traffic never sets the lane enable, so the lane stays stopped in these runs | `make xcheck-tx_lane`, `make xcheck-tx_<name>` |
| Bit-exact transmit lane test on the netlist of the flow's synthesis step, w32 (`tx_stream`, seed 311) | 3,679 cycles and 954 APB accesses, every port equal to the bit-true model in every cycle. Netlist synthesis 5 min 15 s, 0.5 GB. Run in a clone with the transmit testbench merged, before a fix to how the rule reads its usage files | `make netlist-test-tx` |
| MLSE, one block with the shared logic (`LANE_WIDTH` 32) | 1,113,293 cells, 133,000.6 um2, worst slack +285 ps at the slow corner, synthesis 118 s at 2.7 GB and timing 143 s at 6.4 GB, run outside `.ci/run` on 7e35838 | `make synth-mlse` |
| FFE, one position, levels flattened into the slice | 15,623 cells, 1,734.3 um2, worst slack +1,123 ps | `make synth-ffe` |
| MLSE add-compare-select step | 892 ps register to register, so the block length is 32 | `make synth-acs` |

The BER targets are measured at the SNR where the double-precision model
gives a BER of 1e-4, over the same 2,000,096 symbols for the lane and the
model. The model designs its FFE by MMSE for the target 1+alphaD on
unquantized samples and runs a full-length Viterbi on that target with the
design's level table, and alpha is the value with the lowest BER on a grid
of 1/16 (`make snr-points`, `dv/tests/cases/snr_points.txt`). The lane is
loaded from the host with the same design (10-bit taps, level table and
`ALPHA` fields). The last two columns give, at the same SNR, the model's
BER at alpha 0 and that of its slicer path, which show what the MLSE on
1+alphaD gains (`make snr-points`, 6x10^6 symbols).

| Profile | SNR (dB) | alpha | Lane BER, MLSE path | Model BER | Ratio (requirement at most 1.5) | Model BER at alpha 0 | Slicer BER | Target |
|---|---|---|---|---|---|---|---|---|
| short | 19.21 | 0.125 | 1.080e-4 | 1.032e-4 | 1.05 | 1.238e-4 | 1.301e-4 | `make test` (ber_p0) |
| long | 23.91 | 0.625 | 8.975e-5 | 9.275e-5 | 0.97 | 3.174e-3 | 3.644e-3 | `make test` (ber_p1) |
| jittery | 20.94 | 0.250 | 1.002e-4 | 9.225e-5 | 1.09 | 2.117e-4 | 2.433e-4 | `make test` (ber_p2) |

The same measurement with the lane's own loops running is given below. The
lane starts from the cold-start settings under adaptation ownership, with
the acquisition gear and the scale tracker at their reset values and the
alpha dither off, and the test measures from 120,000 cycles after lock. The
ratio compares the lane's BER with the model's BER at its 1e-4 point over
6x10^6 symbols (`make snr-points`, `dv/tests/cases/snr_points.txt`), which
the test checks against the limit of 1.5. The last column but one gives the
model run on the lane's own samples with the design at the profile's alpha,
which the test also prints and checks.

| Profile | Model alpha | Lane alpha after the run | Lane BER, MLSE path | Model BER at its point | Ratio (requirement at most 1.5) | Model on the lane's samples | Target |
|---|---|---|---|---|---|---|---|
| short | 32/256 | 32/256 | 1.697e-4 | 1.001e-4 | 1.70 | 2.345e-4 | `make test` (ber_loops_p0), a known issue |
| long | 160/256 | 180/256 | 4.315e-3 | 9.950e-5 | 43.4 | 3.433e-3 | `make test` (ber_loops_p1), a known issue |
| jittery | 64/256 | 69/256 | 2.645e-4 | 9.983e-5 | 2.65 | 8.952e-4 | `make test` (ber_loops_p2), a known issue |

The acquisition sweep of the bit-true model runs 204 acquisitions per
profile at full width (180 with the sampling phase uniform over the UI and
the offset uniform over -150 to +150 ppm, 5 at each end of the range, and 2
at each of 0, +-1, +-3 and +-10 ppm), at the BER point of each profile,
under adaptation ownership, from the cold-start settings with every other
register at its reset value (`make acq-model`). The columns R, E and F give
the ranking time, the longest early-failed search of one wrong preset and
the number of runs whose first-ranked preset failed. A missed run is one
without a lock within 60,000 cycles or with a BER after lock of 1e-3 or more.

| Profile | Runs | Missed | No lock | Median | 90 % | 99 % | Worst lock (cycles) | R | E | F | Target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| short | 204 | 24 | 0 | 26,034 | 28,545 | 29,627 | 55,366 | 2,048 | 5,026 | 7 | `make acq-model` |
| long | 204 | 77 | 5 | 26,414 | 49,978 | no lock | no lock | 2,048 | 5,009 | 0 | `make acq-model` |
| jittery | 204 | 33 | 2 | 32,875 | 36,168 | 57,867 | no lock | 2,048 | 9,911 | 138 | `make acq-model` |

The budget of a wrong first preset, `R + 3 E + 43,552`, is 2,048 + 3 x
9,911 + 43,552 = 75,333 cycles on the jittery profile, above the 60,000 of
the target, because its 0.237-baud preset ranks first in about 60 % of the
runs and never locks. The same sweep with the symbol detector of release 1.1
missed 17, 74 and 26 runs with every run locked, and with the tracking
gains that keep the jitter transfer within 1 dB (`CDR_GAIN` 6 and 16) it
missed 64, 31 and 57 runs with 29 jittery runs not locked. With
`ADAPT_CTRL.DITHER` at 1 it missed 71, 39 and 55 runs, so the dither stays
off at reset.

The full-width jitter transfer of the bit-true closed loop, with 0.05 UI of
sinusoidal jitter swept from 2.5e-7 to 1e-4 cycles per symbol after lock
(`make jitter-model`), peaks at 4.40 dB (short), at least 3.56 dB (long, with
loss of lock at the peak) and 3.37 dB (jittery) with the reset tracking
gains (`KP_TRK` 5, `KI_TRK` 13), against the required 1 dB. Gains of 6 and
16 peak at -0.04, 0.82 and -0.39 dB, but their integral step rounds to 0 for
phase errors below about 0.09 UI, so the frequency integrator stops and the
phase rests up to 0.1 UI off, and acquisition misses more runs, as above.

Coverage is collected on the width-32 lane and the unit testbenches, with
the bound checkers left out (`make coverage`). The branch figure counts both
arms of every if, case arm and conditional operator. The figures per unit
are given below.

| Unit | Line | Branch |
|---|---|---|
| Ingress | 100.0 % | 100.0 % |
| FFE | 100.0 % | 100.0 % |
| Slicer and path select | 100.0 % | 100.0 % |
| Level estimator | 100.0 % | 97.6 % |
| MLSE | 100.0 % | 100.0 % |
| Decoder | 100.0 % | 100.0 % |
| Output stream | 100.0 % | 100.0 % |
| Register file | 100.0 % | 100.0 % |
| Clock recovery | 91.1 % | 97.3 % |
| Adaptation | 96.2 % | 94.4 % |
| Link sequencer | 98.2 % | 97.6 % |
| TI-ADC calibration | 100.0 % | 99.2 % |
| Monitor | 98.5 % | 99.1 % |
| RAM wrapper | 100.0 % | 100.0 % |
| Lane top | 100.0 % | 100.0 % |
| Transmit lane | 100.0 % | 100.0 % |
| Total (804 line and 1,297 branch points, 48 excluded) | 98.4 % | 98.3 % |

Area and worst setup slack per unit at the ASAP7 slow corner, 2.08 ns, data
pins only, each unit synthesized alone at `LANE_WIDTH` 224 with 20 % port
delays. The replicated FFE position and MLSE block are timed once and
multiplied. The rows come from one run of `make synth` on 7e35838 and
`make synth-mlse` on the same tree, apart from the adaptation engine, the
sequencer, the clock recovery, the register file and the FFE shared logic,
which were synthesized again on their own after their last change (`make
synth-unit-adapt`, `-seq`, `-cdr`, `-regs` and `-ffe_shared`). The register
file and the FFE shared logic ran with copies of their wrappers that drive
the new preset ports, which the committed wrappers drive since. No other
unit's sources have changed since that run. The total is the sum of the
rows.

| Unit | Cells | Area (um2) | Worst slack (ps) | How |
|---|---|---|---|---|
| Ingress | 177,837 | 23,063.3 | +1,055 | whole unit |
| FFE, shared logic | 62,273 | 8,650.4 | +1,173 | position stubbed |
| FFE, 224 positions | 3,499,552 | 388,483.2 | +1,123 | one position times 224 |
| Slicer and delay line | 70,935 | 20,003.4 | +794 | whole unit |
| Level estimator | 13,948 | 1,413.7 | +667 | whole unit |
| MLSE, shared logic | 27,771 | 7,282.1 | +1,364 | block stubbed |
| MLSE, 7 blocks | 7,722,316 | 909,953.8 | +285 | one block times 7 |
| Decoder | 15,097 | 2,502.0 | +901 | whole unit |
| Output stream | 16,689 | 2,522.9 | +1,253 | whole unit |
| Register file | 23,321 | 2,983.0 | +1,054 | whole unit |
| Clock recovery | 308,886 | 39,963.9 | +458 | whole unit |
| Adaptation | 55,448 | 7,415.3 | +270 | whole unit |
| Link sequencer | 36,168 | 3,834.0 | +322 | whole unit |
| TI-ADC calibration | 91,481 | 10,695.5 | +414 | whole unit |
| Monitor | 31,529 | 5,819.0 | +842 | whole unit |
| Total in the lane | 12,153,251 | 1,434,585.5 | +270 | sum of the rows |

The transmit units were synthesized the same way at `LANE_WIDTH` 224, each
alone (`make synth-unit-tx_<name>`, part of `make synth`). The FFE and the
predistortion keep a copy of the tap multiples or the table for every group
of 32 positions, so that no net fans out to the whole width.

| Unit | Cells | Area (um2) | Worst slack (ps) | How |
|---|---|---|---|---|
| Transmit stream input | 1,515 | 260.8 | +1,433 | whole unit |
| Encoder with PRBS31 | 15,317 | 2,303.8 | +1,118 | whole unit |
| Transmit FFE | 247,432 | 31,012.0 | +1,065 | whole unit |
| Predistortion | 233,013 | 26,495.8 | +879 | whole unit |
| DAC output register | 4,181 | 904.4 | +1,455 | whole unit |
| Transmit register file | 4,171 | 579.6 | +815 | whole unit |
| Total in the transmit lane | 505,629 | 61,556.4 | +815 | sum of the rows |

The area figures are synthesis estimates, and the timing figures are before
placement, on data pins only. Every row keeps at least 10 % of the period
(208 ps) of setup slack.

### Eight-state build

The eight-state build (`MLSE_STATES` 8) was measured with its own lists.
Every lane test below compares `pi_code`, every observation point, beat and
register read with the eight-state bit-true model in every cycle, and none
showed a mismatch. The host-loaded tests load the two-tap design of the
profile's eight-state point (`make snr-points-8`,
`dv/tests/cases/snr_points_8.txt`): its taps, its 64-entry table and its
alpha and beta.

| Figure | Result | Target |
|---|---|---|
| Throughput, eight-state build | 10,030 beats in 10,030 cycles, 224.00 symbols per cycle | `make test` (s8/throughput) |
| MLSE enable and disable in mid-traffic | 2,710 beats in 2,710 cycles, 68 path changes, no symbol lost, repeated or shifted | `make test` (s8/path_switch) |
| Latency, ADC port to output beat, MLSE path | 63 cycles (requirement at most 64), as in the four-state build | `make test` (s8/latency_mlse) |
| Bit-exactness, adaptation frozen, three profiles | Every FFE output, decision and beat equal to the model. 0 decoded bit errors in 3,000 MLSE beats per profile | `make test` (s8/bitexact_mlse_p0 to p2) |
| Blocks against the full-length reduced-state run, long profile 6 dB below its point, w32 | 49,998 blocks, 1,752 overlap-deficit events (187 of them merge events), 45 events that differ from the full-length run, 0 other blocks different | `make test` (s8w32/block_invariant) |
| Acquisition from the cold-start settings, host ownership, one run per profile | Locked at 15,296 (short, -150 ppm), 12,630 (long, +63 ppm) and 10,748 cycles (jittery, -21 ppm), BER after lock 1.6e-4, 2.4e-4 and 1.4e-4 | `make test` (s8/acq_*) |
| Precoding with bursts across a block boundary, a vector boundary and at a block's last position, w32 | 4 bit errors per burst, flags checked on 1,068 beats | `make test` (s8w32/precode_mlse) |
| Relock under host ownership with a two-tap set, w32 | Locked at 10,744 cycles and again 9,797 cycles after the relock | `make test` (s8w32/host_relock) |

The BER of the eight-state build is measured at the SNR where the
eight-state double-precision model gives 1e-4, over 2,000,096 symbols for
the lane and the model, with the lane loaded from the host.

| Profile | SNR (dB) | alpha | beta | Lane BER | Model BER | Ratio (requirement at most 1.5) | Target |
|---|---|---|---|---|---|---|---|
| short | 19.21 | 0.125 | 0 | 1.067e-4 | 1.045e-4 | 1.02 | `make test` (s8/ber_p0) |
| long | 23.65 | 0.750 | 0.1875 | 9.325e-5 | 9.550e-5 | 0.98 | `make test` (s8/ber_p1) |
| jittery | 20.90 | 0.3125 | 0.0625 | 9.875e-5 | 9.725e-5 | 1.02 | `make test` (s8/ber_p2) |

With its own loops from the cold-start settings, measured from 120,000
cycles after lock against the model's BER at its point, the lane gives
1.777e-4 (short, ratio 1.78), 2.832e-4 (long, alpha 179/256, beta 44/256,
ratio 2.85) and 2.225e-4 (jittery, ratio 2.23), which miss the
requirement (`make test`, s8/ber_loops_p0 to p2, known issues).

The eight-state trellis gains little SNR over the four-state one, and costs
about 2.9 times its area. The SNR gain at 1e-4 is from the double-precision
models (`make snr-points-8`), and the area is one MLSE block with its shared
logic at `LANE_WIDTH` 32, at the slow corner before placement
(`make synth-mlse`, `make synth-mlse MLSE_STATES=8`).

| Profile | Four-state SNR (dB) | Eight-state SNR (dB) | Gain (dB) |
|---|---|---|---|
| short | 19.21 | 19.21 | 0.00 |
| long | 23.91 | 23.65 | 0.26 |
| jittery | 20.94 | 20.90 | 0.04 |

| Build | Cells | Area (um2) | Worst slack (ps) | ACS step (ps) |
|---|---|---|---|---|
| Four states | 1,144,508 | 136,696.7 | +346 | 956 (`make synth-acs`) |
| Eight states | 3,357,294 | 390,592.0 | +268 | 1,019 (`make synth-acs MLSE_STATES=8`) |

The eight-state row needed 7.9 GB in synthesis and 17.6 GB in timing. The
four-state row was rerun on this tree, and its 956 ps step is the worst
path of the step (low-margin flag), 933 ps from path metric to path metric,
where the 892 ps of the table above comes from an earlier tree.

`make synth MLSE_STATES=8` prints the unit table of the eight-state lane
under the conditions of the unit table above. A unit whose synthesis
wrapper has a `STATES` parameter gets an eight-state run of its own, and
every other unit keeps its four-state row. The seven MLSE blocks take one
eight-state block of `make synth-mlse MLSE_STATES=8` less the logic that
the blocks share at width 32. That share is 26,543 cells and 8,699.1 um2 in
the eight-state build and 10,105 cells and 3,007.2 um2 in the four-state
build (`make synth-mlse-shared`, block stubbed, on 282b7d8). The lane top
is always synthesized in the four-state build, so the eight-state run
leaves out `make boundary` and `make boundary-timing`.

The rows that differ between the builds are listed below. Every unit ran
alone at `LANE_WIDTH` 224 with `make synth-unit-<name>`, with
`MLSE_STATES=8` added for the eight-state columns. The eight-state unit
runs on 282b7d8 gave exactly the figures of the runs on ad11d13, as only
the checkers have changed in between. The eight-state block run is the one
behind the MLSE area table above, and no MLSE source has changed since
ad11d13. The adaptation engine and the sequencer ran after their last
change, on 9747853 (adaptation in both builds) and ab3dfbf (eight-state
sequencer). The four-state sequencer row is that of the unit table above.

| Unit | Four states: cells | Area (um2) | Slack (ps) | Eight states: cells | Area (um2) | Slack (ps) | Target | Commit |
|---|---|---|---|---|---|---|---|---|
| Register file | 23,440 | 2,980.3 | +1,057 | 24,323 | 3,054.1 | +1,069 | `make synth-unit-regs` | 282b7d8 |
| Level estimator | 14,190 | 1,430.9 | +667 | 40,841 | 4,417.5 | +453 | `make synth-unit-level` | 282b7d8 |
| MLSE, shared logic | 27,771 | 7,282.1 | +1,364 | 44,183 | 12,971.8 | +1,387 | `make synth-unit-mlse_shared` | 282b7d8 |
| MLSE, 7 blocks | 7,722,316 | 909,953.8 | +285 | 23,315,257 | 2,673,250.3 | +268 | `make synth-mlse` | 7e35838 (four states), between ad11d13 and 3b5b998 (eight states) |
| Clock recovery | 308,957 | 39,980.4 | +460 | 536,594 | 61,285.4 | +418 | `make synth-unit-cdr` | 282b7d8 |
| Adaptation | 61,772 | 8,255.6 | +276 | 82,783 | 10,595.6 | +220 | `make synth-unit-adapt` | 9747853 |
| Link sequencer | 36,168 | 3,834.0 | +322 | 44,067 | 4,675.1 | +152 | `make synth-unit-seq` | unit table above (four states), ab3dfbf (eight states) |
| Monitor | 31,633 | 5,831.2 | +797 | 32,429 | 5,907.9 | +797 | `make synth-unit-monitor` | 282b7d8 |
| Sum of the rows | 8,226,247 | 979,548.3 | +276 | 24,120,477 | 2,776,157.7 | +152 | | |

Apart from the sequencer, every eight-state row keeps more than 208 ps of
setup slack. The sequencer's worst path runs from the proportional phase
input through the lock test's running count, at +152 ps, a known issue. The
eight-state block is 3,330,751 cells and 381,892.9 um2, about three times
the four-state one, so the seven blocks account for most of the growth.
On a machine shared with other jobs, the eight-state clock recovery
needed 18 min and 1.4 GB in synthesis and 6 min and 2.2 GB in timing, the
four-state one 13 min and 1.1 GB and 3 min and 2.0 GB, and every other
unit run on 282b7d8 less than 3 min and 0.7 GB.

The closed loop of the eight-state bit-true model was run at full width
from the cold-start settings like the four-state sweep above
(`make acq-model ACQ_STATES=8`, 204 runs per profile, seed 1001).

| Profile | Runs | Missed | No lock | Median | 90 % | 99 % | Worst lock (cycles) | R | E | F | Target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| short | 204 | 35 | 1 | 26,262 | 28,674 | 51,634 | no lock | 2,048 | 9,927 | 2 | `make acq-model ACQ_STATES=8` |
| long | 204 | 191 | 26 | 26,462 | no lock | no lock | no lock | 2,048 | 8,345 | 0 | `make acq-model ACQ_STATES=8` |
| jittery | 204 | 82 | 0 | 25,571 | 28,177 | 29,120 | 31,840 | 2,048 | 5,079 | 2 | `make acq-model ACQ_STATES=8` |

Most missed runs lock but count a BER of 1e-3 or more over the 2x10^6 bits
after lock, which fall in the settling of alpha and beta. The four-state
sweep on the same code missed 5, 141 and 45 runs, against the 24, 77 and
33 of the table above, which was measured on an earlier tree. The
difference was not traced.

The jitter transfer of the eight-state closed loop with the reset gains
peaks at 4.85 dB (short) and 4.44 dB (jittery), against 4.47 and 3.47 dB for
the four-state loop on the same code. The long profile loses lock during
the sweep in both builds, after peaks of 3.28 dB (eight states) and
2.10 dB (four states) below that frequency (`make jitter-model`,
`make jitter-model JITTER_STATES=8`). The peak sits at the same frequency in
both builds, because the MLSE pipeline has the same depth.

## Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 for each unit behind its
synthesis wrapper, from `syn/config.mk` and `syn/constraint.sdc`, in a
folder of its own under `build/pnr/` (one unit with `make pnr-<name>`),
outside CI. At full width the lane is about 11.7 million cells, so each unit
is laid out at a reduced width below about 40,000 cells. The MLSE block
repeats one stage of branch metrics and two ACS steps (`dm_mlse_stage`) 32
times, and the stage is laid out on its own. The adaptation engine and the
calibration are split the same way. Their tap accumulators
(`dm_adapt_taps`) and per-slice sums (`dm_tical_measure`) are laid out on
their own, and the rest of each unit runs with that part replaced by a stub.
The stub of the sums passes sample bits to its outputs, so no input of the
calibration engine is constant. The calibration has no setting below 87,438
cells, so its two runs hold 44,959 and 44,190 cells after the flow's
synthesis, above the 40,000 of one run. Timing is checked at the slow
(WC) and fast (BC) corners with a 2,080 ps clock, 3 ps shorter than the
480 MHz period.

Every input has a maximum delay of 416 ps and a minimum of 0 ps, and every
output a maximum of 416 ps and a minimum of -75 ps, with the reasons given
in the SDC. A neighbouring unit runs from the same balanced lane tree, so it
launches and captures at the clock arrival of this unit's registers. After
CTS, `syn/cts_ports.tcl` therefore refers the port delays to the clock pin
of the register with the median insertion delay and then runs the timing
repair of the CTS step. Delays taken at the clock port put the neighbour one
insertion delay early and asked for a hold buffer on every input. Hold is
repaired to 10 ps of slack, because routing moved repaired paths by up to
7 ps. Routing took up to 9.3 ps of that margin, in the register file
(+0.7 ps at the fast corner), the transmit FFE (+2.0 ps) and the
predistortion (+1.1 ps).

`syn/pnr_table.sh` reads the flow's reports and prints the table below. It
stops at a missing report or field. Otherwise it prints the row of every
unit and then fails if any unit has an unrouted net, a router DRC violation,
or a setup or hold slack at either corner that is negative or not a number,
naming the unit and the criterion on the error output. The report rounds
slack to 0.1 ps, so -0.0 ps counts as negative. `make pnr` first runs
`make pnr-gate`, which fails unless the script fails the hand-written report
sets in `dv/tests/cases/pnr/` with a negative hold slack and with router DRC
violations and passes the clean one.

Every layout run is listed in the following table (slack in ps).
Every four-state run routed every net, and the cell counts leave out tap
cells.

| Unit | Size | Cells | Core area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Command |
|---|---|---|---|---|---|---|---|---|---|---|
| Ingress | `dm_ingress_wrap`, `LANES` 32 | 33,309 | 10,610.0 | 42.6 % | +972.4 | +22.9 | +1,319.5 | +4.3 | 0 | `make pnr-ingress` |
| FFE, shared logic | `dm_ffe_wrap`, `LANES` 32, position stubbed | 10,569 | 3,078.6 | 42.1 % | +707.2 | +45.3 | +1,216.0 | +3.6 | 0 | `make pnr-ffe_shared` |
| FFE, one position | `dm_ffe_slice_wrap` | 22,710 | 6,063.4 | 47.1 % | +966.2 | +10.1 | +1,536.2 | +6.8 | 0 | `make pnr-ffe_position` |
| Slicer, delay line (7 RAM macros) and path select | `dm_slicer_wrap`, `LANES` 32 | 15,398 | 8,338.2 | 43.2 % | +940.0 | +23.2 | +1,292.5 | +3.2 | 0 | `make pnr-slicer` |
| Level estimator | `dm_level_est_wrap`, `LANES` 32 | 8,914 | 2,296.8 | 42.7 % | +338.2 | +48.3 | +1,057.3 | +6.9 | 0 | `make pnr-level` |
| Level estimator, eight states | `dm_level_est_wrap`, `LANES` 32, `STATES` 8 | 35,579 | 9,738.7 | 41.1 % | +135.3 | - | - | +10.1 | stopped | `make pnr-level8` |
| MLSE, shared logic | `dm_mlse_wrap`, `LANES` 32, block stubbed | 2,976 | 1,534.8 | 43.6 % | +1,188.6 | +27.3 | +1,456.7 | +11.3 | 0 | `make pnr-mlse_shared` |
| MLSE, one stage | `dm_mlse_stage_wrap` | 35,115 | 10,532.3 | 39.6 % | +36.1 | +5.4 | +1,104.6 | +3.4 | 0 | `make pnr-mlse_stage` |
| MLSE, one stage, eight states | `dm_mlse_stage_wrap`, `STATES` 8 | 99,859 | - | 42 % | -12.8 | - | - | +10.0 | not reached | `make pnr-mlse_stage8` |
| MLSE, one ACS step | `dm_mlse_acs_wrap` | 10,057 | 2,959.9 | 41.5 % | +891.3 | +13.4 | +1,534.1 | +6.2 | 0 | `make pnr-mlse_acs` |
| Decoder | `dm_decoder_wrap`, `LANES` 32 | 4,656 | 1,868.6 | 43.1 % | +1,041.3 | +25.8 | +1,340.8 | +9.2 | 0 | `make pnr-decoder` |
| Output stream | `dm_stream_out_wrap`, `LANES` 32 | 3,017 | 1,004.8 | 43.3 % | +788.7 | +51.4 | +1,049.8 | +8.3 | 0 | `make pnr-stream` |
| Register file | `dm_regs_wrap`, `LANES` 32 | 27,340 | 18,312.6 | 18.1 % | +260.8 | +41.8 | +807.9 | +0.7 | 0 | `make pnr-regs` |
| Clock recovery | `dm_cdr_wrap`, `LANES` 32 | 19,699 | 6,181.7 | 41.3 % | +198.1 | +34.2 | +1,040.1 | +9.6 | 0 | `make pnr-cdr` |
| Adaptation, window RAM (4 RAM macros), error and target | `dm_adapt_wrap`, `LANES` 32, tap accumulators stubbed | 20,330 | 8,303.7 | 40.6 % | +163.0 | +42.1 | +964.7 | +5.8 | 0 | `make pnr-adapt` |
| Adaptation, tap accumulators | `dm_adapt_taps_wrap` | 22,894 | 6,715.0 | 39.8 % | +49.8 | +27.3 | +727.4 | +9.3 | 0 | `make pnr-adapt_taps` |
| Link sequencer | `dm_seq_wrap`, `LANES` 32 | 34,509 | 9,526.7 | 39.5 % | +110.6 | +53.5 | +726.6 | +1.0 | 0 | `make pnr-seq` |
| TI-ADC calibration, engine and rounding | `dm_tical_wrap`, `LANES` 32, sums stubbed | 44,452 | 12,945.4 | 40.5 % | +241.1 | +23.6 | +1,100.2 | +7.6 | 0 | `make pnr-tical_engine` |
| TI-ADC calibration, per-slice sums | `dm_tical_measure_wrap`, `LANES` 32 | 44,624 | 13,173.8 | 41.2 % | +63.1 | +23.5 | +878.7 | +8.9 | 0 | `make pnr-tical_measure` |
| Monitor and its histogram RAM (2 RAM macros) | `dm_monitor_wrap`, `LANES` 32 | 38,785 | 14,319.5 | 41.3 % | +802.9 | +42.6 | +1,280.5 | +2.8 | 0 | `make pnr-monitor` |
| Transmit stream input | `dm_tx_stream_in_wrap`, `LANES` 32 | 522 | 102.5 | 61.2 % | +1,030.2 | +21.2 | +1,149.0 | +11.2 | 0 | `make pnr-tx_stream_in` |
| Transmit encoder with PRBS31 | `dm_tx_encoder_wrap`, `LANES` 32 | 2,224 | 746.6 | 43.7 % | +1,144.6 | +22.9 | +1,420.5 | +10.9 | 0 | `make pnr-tx_encoder` |
| Transmit FFE | `dm_tx_ffe_wrap`, `LANES` 32 | 34,818 | 11,230.7 | 40.4 % | +721.2 | +31.0 | +1,382.0 | +2.0 | 0 | `make pnr-tx_ffe` |
| Predistortion | `dm_tx_predist_wrap`, `LANES` 32 | 33,437 | 9,632.4 | 40.3 % | +514.6 | +4.0 | +1,366.2 | +1.1 | 0 | `make pnr-tx_predist` |
| DAC output register | `dm_tx_out_wrap`, `LANES` 32 | 1,713 | 321.4 | 66.8 % | +1,208.0 | +17.5 | +1,448.9 | +8.8 | 0 | `make pnr-tx_out` |
| Transmit register file | `dm_tx_regs_wrap`, `LANES` 32 | 5,186 | 1,453.4 | 45.4 % | +156.6 | +58.2 | +711.7 | +6.1 | 0 | `make pnr-tx_regs` |

Every unit of both lanes is in the table, and every four-state run meets
the criteria above. The slicer and the sequencer were laid out on the RTL of
this release, at commits 25e106e and f185e7c, with the gate above. The
slicer's RTL has changed since only in comments. Their hold slack at the
fast corner (+3.2 and +1.0 ps) is positive but thin. The adaptation engine was laid out again after the
own-loop changes, but not after the eight-state timing changes to the tap
accumulators. The rows of the register file and the calibration engine
were laid out before the own-loop changes and have not been laid out again,
a known issue. The flows of the transmit FFE and predistortion took 35 min
each with 7 threads and peaked at 12.0 and 11.3 GB. The DAC output register runs with `HOLD_BUFFER_PERCENT` at 100 in
`syn/config.mk`, because the hold repair of the CTS step stopped at its
buffer limit at the default of 40. The register file runs at 15 % utilization, because its 5,348 ports
need a die edge of 514 um. The calibration runs are above the 40,000 cells
of one run, as explained above, and their detailed routing peaked at 12.0
GB.

The two eight-state rows pass `STATES` 8 to the same wrappers, with the
same `syn/config.mk` and SDC. The stage wrapper carries the survivor bits
(`last_in`, `last`) as ports of its own, which the four-state stage leaves
unloaded and tied low. The four-state stage row was laid out before these
ports existed. Neither eight-state run reached the end of detailed routing
on this tree, with three threads on a loaded machine, so their rows give
the flow's figures after global routing. The setup column holds the worst
setup slack of both corners and the hold column the worst hold slack of
both corners. The level estimator was stopped in the second iteration of
detailed routing after 43 min, with 11,879 violations left by the first
iteration and 7.7 GB at its peak. The eight-state stage was stopped after
40 min in the timing repair of global routing, which had held a worst
setup slack of -12.8 ps for 400 iterations. Its row gives the cells after
synthesis, the utilization after CTS and the hold slack after the hold
repair of the CTS step. The worst path runs from the survivor bits of the
previous stage (`last_in`) through the metric pick of the even ACS step
and the odd step into a low-margin flag, so the eight-state stage misses
timing at the slow corner. No settings change was tried.

## Known issues

- Eight-state build, own loops: the own-loop BER misses 1.5 times the
  eight-state model's BER at its point, with 1.78 (short), 2.85 (long) and
  2.23 (jittery), and `s8/ber_loops_p0` does not lock within 60,000 cycles
  from its phase and relocks twice after lock. The three tests are listed in
  `dv/tests/known_issues.list`. The bit-true closed loop at full width gives
  1.80, 2.96 and 2.49 (`build/model/run_loops --states 8`, seed 1, 0 ppm).
  Alpha and beta settle within a few steps of the model's picks on the long
  profile (179 and 44 against 192 and 48), so most of the loss is elsewhere
  than in the target, and it was not traced. With the alpha and beta dither
  in turn the ratios are 2.62, 4.19 and 5.91, so the dither stays off at
  reset in this build too. Beta early in MLSE enable is driven negative
  while alpha is still low, because the correlation rule rests at -0.125
  with alpha held at 0.25.
- Eight-state build, acquisition: `make acq-model ACQ_STATES=8` misses 35,
  191 and 82 of 204 runs, and 1 short and 26 long runs do not lock. With
  `LEVEL_CTRL.STEP` 5 and no gear step the long profile never locked, which
  is why the table learns with two more step bits in the acquisition gear.
- Eight-state build, jitter transfer: 4.85 dB (short) and 4.44 dB
  (jittery), and the long profile loses lock during the sweep, against
  1 dB.
- Eight-state build, closure: the lane checker sees only the merge half of
  an overlap-deficit event, since the other half needs the full-length run
  of the model, so `c_mlse8_overlap_deficit` counts merge events and
  `s8w32/mlse_viterbi` and `s8w32/block_invariant` check the full event
  count against the model. The new cover points are tied off in the
  full-width lanes, which link the MLSE block as a library. `make synth
  MLSE_STATES=8` was not run whole. Its rows were run one by one as the
  table of the eight-state build gives, and `make boundary` and `make
  boundary-timing` have no eight-state version. Some four-state rows of
  that table differ from the unit table above because of RTL changes since
  its run. `make boundary-timing` was not run on this tree.
- Eight-state build, netlist checks: `make netlist-test MLSE_STATES=8` was
  stopped in the flow's synthesis step after 59 min at an 18.3 GB peak,
  still mapping the eighth kept module with the MLSE blocks ahead, so the
  eight-state lane netlist has no bit-exact run. The three `bitexact_mlse`
  tests it would run pass on the RTL at width 32. `make xcheck-lane
  MLSE_STATES=8` was not run, because there is no netlist. From the Icarus
  size of the four-state lane (about 11 KB per cell) the eight-state lane
  of about 4.2 million cells would need some 46 GB, and the four-state lane
  has no whole-lane run either. The reset check from unknown values stands
  unit by unit (`make xcheck`). Of the eight-state units only the level
  estimator was run (`make xcheck-level8`, seed 1, passed).
- Eight-state build, layout: neither eight-state run finished. `make
  pnr-mlse_stage8` (99,859 cells after synthesis) stopped at -12.8 ps of
  setup at WC in the repair after global routing, on the path from the
  survivor bit of the launch register through both ACS steps of the stage
  into the low-margin flag, so two eight-state steps do not fit one cycle
  and the stage needs a register between them. `make pnr-level8` met setup
  and hold at both corners after global routing (+135.3 ps setup at WC,
  +10.1 ps hold at BC) and was stopped in detailed routing with 11,879
  violations after the first iteration, on a machine shared with other
  jobs. The four-state stage wrapper gained the survivor ports and was not
  laid out again.
- Eight-state build, modulo compare proof: `mlse_modulo8` checks the
  eight-state ACS step at the product widths (14-bit metrics, 11-bit
  branch metrics), because the RTL has no parameter for a smaller metric
  width, and it runs past the 600 s limit of `make formal`. One pair
  compare of one state proves in about a second, but two in one solver
  call did not finish in a minute, so the proof needs to be split per
  compare. `make formal` reports it as a known issue and does not fail on
  it. In simulation, `dm_mlse_stage_checker` compares both ACS steps of
  every stage with exact metrics whenever the input spread is within the
  bound, in the width-32 lanes and the MLSE unit tests (the full-width
  lanes link the block as a library). No mutant was run against the new
  assertions.
- Eight-state build, overlap-deficit event: the event is defined against
  the trellis state of the full-length run at the end of the warm-up, so it
  is counted in the model and not in the RTL, and it is exact. A
  block-local test (17 exact starts that must reach one state) predicts
  every event on the channel profiles, but misses 30 of 4,231 state events
  on uniformly random `y` and lets 231 of 209,728 random entry states reach
  another state (`model/mlse8`), so it is reported and not used.
- Eight-state build, assertions: no concurrent assertion checks that tap
  C+2 takes only its late update and the beta pull, or that the dither
  never steps alpha and beta in one cycle. A pull decided in the cycle of a
  reload lands on tap C+1 or C+2 of the new cursor, in both builds.
- Eight-state build, timing: the error signs are compared with targets
  formed from registers for all 64 symbol triples, and the tap accumulators
  add the step of an update one edge late from the registered error sign,
  with the pending step added back wherever the taps are read. At full
  width before placement at the slow corner (`make synth-unit-adapt
  MLSE_STATES=8`) the adaptation engine has 82,783 cells, 10,595.6 um2 and
  +220 ps, on the path from the registered L beta through the target sums
  and the error sign into `LA`. Its shadow word output now arrives at
  1,533 ps (927 ps before), and `make boundary-timing` was not run since.
  The late step is in both builds, and the four-state engine has 61,772
  cells, 8,255.6 um2 and +276 ps (`make synth-unit-adapt`).
  The sequencer keeps its lock-test bounds per symbol pair (`make
  synth-unit-seq MLSE_STATES=8`, 44,067 cells, 4,675.1 um2), and its worst
  path, from the CDR proportional term into the running count of the lock
  test, has +152 ps, below the 208 ps of the requirement.
- Eight-state build, pull after a reload: the copy of the main tap that
  sizes the pull of tap C+1 and C+2 lags the reload by one cycle, so a pull
  in the cycle after a reload would use the old main tap where the model
  uses the new one. No run hit it.
- Four-state build, visible changes: `MLSE_CTRL` now reads 0x400 (`STATES`
  4) and the range 0xB00 to 0xBFC is mapped (`LEVEL_WIDE`), so software that
  compared whole `MLSE_CTRL` reads or expected `PSLVERR` there sees a
  difference. The acquisition gear now subtracts `GEAR_TARGET` from
  `MU_TARGET` limited to 8, as the datasheet gives it. Before, a
  `MU_TARGET` above 8 was not limited in the gear. No test wrote one, and
  the model always followed the datasheet.
- `make synth-acs` and `make synth-mlse` reuse the results of an earlier
  run unless they are deleted first. `make synth-mlse MLSE_STATES=8` needs
  17.6 GB in timing.
- The acquisition target is missed from the common cold-start setting.
  With the preset list, the ranking and the early fail the long profile
  locks, and the six `acq_long_*` runs and `w32/false_lock_p1` pass again,
  but `make acq-model` misses 24, 77 and 33 of 204 runs on the short, long
  and jittery profiles, most with a BER after lock between 1e-3 and 3e-3
  and 5 long and 2 jittery runs without a lock in 60,000 cycles. The
  budget with a wrong first preset is 75,333 cycles on the jittery profile,
  above 60,000, because the phase-averaged lock-test count ranks its
  0.237-baud preset first in about 60 % of the runs and that preset never
  locks there. `acq_at_long_p148` and `acq_at_jittery_p150` lock but miss
  the BER limit after lock, and `acq_short_0` no longer locks within 60,000
  cycles. The last two passed in release 1.1, so they are regressions, and
  all three are listed in `dv/tests/known_issues.list`. No lane test was
  added at the worst run of this sweep.
- `acq_rank_fail` sets the seed, phase and offset of a model run whose
  first-ranked preset fails, but in the lane test the first preset locks,
  because the test's channel does not repeat the sweep's run. It is listed
  as a known issue, so no lane test shows a failed first preset, and the
  early fail is reached only in `w32/preset_list`.
- `w32/los_relock` sees two relocks around the signal loss where it expects
  one, a regression listed as a known issue. The lane locks again 11,377
  cycles after the return with a BER of 1.2e-4. The cause was not traced.
- The own-loop BER misses the requirement of at most 1.5 times the model's
  BER at its 1e-4 point: 1.70 (short), 43.4 (long, alpha 180/256 and scale
  100 after the run) and 2.65 (jittery). `ber_loops_p0` to `p2` are listed
  in `dv/tests/known_issues.list`, and so are `w32/cal_conv_p1` (two relocks
  in its BER window) and the eight-lane test (its two long-profile lanes do
  not lock at width 32 within 60,000 cycles).
- The jitter transfer peaks at 3.4 to 4.4 dB at full width with the reset
  tracking gains, against the required 1 dB (`make jitter-model`). Gains
  that meet the 1 dB (`KP_TRK` 6, `KI_TRK` 16) leave the frequency
  integrator stuck below a phase error of about 0.09 UI, because the
  integral step rounds to 0, and cost acquisition runs, so they are not the
  reset values. A linear fit to the measured curves puts the effective
  loop delay at 61 cycles, and a delay of about 20 cycles would be needed
  for 1 dB with the profiles' jitter tracked. Neither the remainder of the
  integral step nor the loop delay was changed.
- The alpha dither stays off at reset, because the acquisition sweep misses
  more runs with it (71, 39 and 55).
- The clock recovery detector on the learned levels has 308,886 cells and
  39,963.9 um2 at full width against 108,819 cells and 13,774.1 um2 for the
  symbol detector (`make synth-unit-cdr`, +458 ps of slack).
- `SEQ_RANK.STEP` is taken in the cycle before an update edge by the RTL
  and the datasheet and in the update-edge cycle by the bit-true model. The
  two differ only when `STEP` is written next to an update edge during a
  ranking, which no test does.
- `rtl/seq/dm_seq.sv` has 719 lines with the ranking split out, above the
  600 lines of logic after which a module is split.
- No mutant rows were drawn over the ranking, the early fail, the bank hold
  and the level-table detector. Row m072
  left the table because its line left the clock recovery unit, and row m076
  because its line left the branch metric unit when the table came to be
  indexed by entry. Mutant m103
  (reset value of the calibration engine's skew sum) survives and is listed
  as open in `dv/mutants/survivors.tsv`. Two eqy runs were made, the second
  with the skew sum and the trim step it feeds left unmatched, and the
  second ran past the 30-minute limit of `dv/mutants/run.sh` undecided.
- Layout after the changes: `make pnr-cdr`
  was stopped by the machine in detailed routing at 15.3 GB, after global
  routing had reached +159.7 ps. `make pnr-tical_engine` was stopped in
  detailed routing at 12.3 GB to leave the memory to CI. The register file,
  the FFE
  shared logic and the clock recovery were not laid out after their
  changes, and `make netlist-test` was not rerun. Since the eight-state
  layouts stopped before the end of detailed routing, `make pnr` fails on
  `level8` and `mlse_stage8`. The synthesis rows of the
  changed units are `make synth-unit-regs` 23,321 cells and +1,054 ps and
  `make synth-unit-ffe_shared` 62,273 cells and +1,173 ps.
- `make xcheck-monitor` fails on the current tree, and failed the same way
  before this release's RAM changes. Seven bits of the SNR signal sum stay
  unknown through reset in Icarus, so `csr_snr_signal` and `csr_snr_db` are
  unknown from cycle 81 (toggle stimulus) and 446 (slow stimulus). The RTL
  resets the sum. ASAP7 has no flop with a synchronous reset, so synthesis
  folds the reset into the adder, and for these bits the gates reduce to
  `NOR(!q, q)` with reset low, which is 0 in silicon and unknown in the
  simulation. The adder could take a cleared operand instead of the
  register being cleared, which was not done.
- The sequencer checker's slot assertions of the ranking (`a_rank_*`) are
  skipped after any change of the sequencer settings during a ranking, so
  a ranking shortened by a `SEQ_RANK` write is checked by its order
  assertions and the model compare alone.
- The transmit lane's bank-timing proofs check one or two of the 32
  positions each (a proof over four positions gave no answer in 600 s), hold
  precoding off, and check PRBS31 vectors for presence only. The chain from
  beat to DAC is proved in parts joined at the unit boundaries. The lane
  tests compare every position with the bit-true model in every cycle.
- No transmit test reaches `UNDERFLOWS` saturation at 2**32 - 1. It is
  excluded from coverage with that reason.
- The predistortion figures keep every target `y/4` within the reach of the
  DAC model (about 100.5 LSB at code 127 with its default figures), because
  no table can reach targets beyond it.
- The loopback programs a transmit FFE on the long profile only. When the
  second set is committed while data flows, the receive design is reloaded
  for it, because the first set's design gave 2 bit errors in the 10,000
  cycles after the commit.
- The transmit register file keeps +156.6 ps of setup slack at the slow
  corner after layout, with `paddr` reaching `pslverr` through logic in
  1,211 ps. It meets the layout criteria, and its synthesis slack is +815 ps.
- `make alpha-model` shows in the double-precision model that the gap
  between the BER-minimising alpha and the alpha that minimum-MSE
  adaptation with the main and first precursor taps held settles at differs
  between the profiles: +0.06 (short), +0.28 (long) and +0.13 (jittery).
  One common bound or bias on alpha can therefore fit one profile at most.
  The rate of MLSE decisions whose add-compare-select margin is below
  0.125 L^2 is lowest within +0.02 to +0.05 of the BER minimum on every
  profile, so a dither of alpha on that rate is the criterion built into the
  adaptation engine, off at reset. A double-precision simulation of such a dither rests at
  0.144, 0.641 and 0.267 with BERs of 1.02e-4, 1.01e-4 and 9.97e-5, but at
  a step of 1/64 per 2,000 cycles it needs about 74,000 cycles on the long
  profile, beyond the acquisition budget, so the acquisition gear brings
  alpha near its rest point first. That simulation is not part of the target. The same target shows that the Mueller-Muller detector on
  target levels moves the phase by about -0.06 UI per unit of alpha on the
  long profile, while a detector on the learned level table stays within
  0.016 UI over alpha 0 to 1 on every profile, which is why the detector now
  works on the level table.
- With the symbol detector of release 1.1, the difference between the
  full-width and width-32 own-loop BER of the long profile was measured with the bit-true closed loop (`make
  alpha-model`). With the sinusoidal jitter of the profile switched off the
  full-width BER is 1.28e-4 against 1.49e-4 at width 32. With it on, the
  full-width phase swings 0.059 UI at the jitter frequency (0.02 UI in the
  channel), with 0.042 UI RMS against 0.017 UI at width 32. The jitter
  period is 446 cycles at full width and 3,125 at width 32, near the
  resonance of the tracking loop with its delay of about 53 cycles, because
  the loop gains are set per cycle. Tracking gains lowered by 2 and 4 times
  at full width give 2.3e-4 and 1.7e-4. Alpha (about 0.85) and the static
  phase are the same at both widths. The gains are not changed.
- The design's level table is computed from the sampled pulse and leaves
  jitter out. The alpha of each profile is the best on a grid of 1/16 over
  2x10^6 symbols, and the BER is flat near it, so another seed could pick a
  neighbouring value.
- Before the cold-start settings the loop tests other than `ber_loops_*`
  used design scales of up to 125 for the preset. The branch metric clips
  `|y - T|` at 127, so alpha costs BER at such scales, and the 1+alphaD
  designs keep adjacent levels at most 144 apart.
- The lock test judges early-tap decisions against the slicer's scale
  (the tracked `L` at the reset values of `SLICER_CFG.FOLLOW` and
  `SEQ_CTRL.TRACK`, `SLICER_CFG.SCALE` otherwise) and late-tap decisions
  against the target scale and alpha. A preset or a host-owned shadow set
  whose levels are about 20 % off that scale stops the acquisition. `MLSE_CFG.MARGIN` stays at its reset value in the loop tests, apart from `w32/dither_tie`, which sets it to 0 after lock.
- A phase jump of exactly one UI leaves the eye and the detector unchanged.
  The lane stays locked and one symbol is lost, which only the PRBS31 error
  count shows (`slip_jump`).
- The MLSE stage meets setup at the slow corner by only 36.1 ps after
  routing, on the chain of two ACS steps into the path-metric register. The
  tap accumulators of the adaptation engine meet it by 49.8 ps. Both split
  units, the adaptation engine and the calibration, are timed with the port
  budget of 416 ps on each side of the split, while their paths through the
  split were timed only together, by `make synth-unit-adapt` and `make
  synth-unit-tical` before placement.
- The FFE wrappers feed their launch flops straight from ports and the FFE
  shared logic drives about 1,600 outputs straight from flops, so their
  layouts carry up to 3,673 hold buffers that the lane would not need. The
  port constraints assume that the clock reaches a neighbouring unit at
  this unit's median insertion, within about 45 ps. The skew of a lane tree
  between units has not been analysed.
- The detailed router peaked near 10 GB on the 35,115-cell MLSE stage and at
  12.0 GB on the 44,624-cell calibration sums, so two layouts of that size
  do not fit beside other jobs in 24 GB.
- `make netlist-test` was not rerun on the release sources. A run on
  78a8af7 was stopped after 70 minutes in the flow's synthesis step, which
  took 13.8 minutes on an idle machine, to leave the cores to CI. Its row
  above is from 8844cb0, before the own-loop changes.
- The eight-state lane has no netlist result. `make netlist-test
  MLSE_STATES=8` was started on the sources of e75bd8f and stopped after
  59 minutes in the flow's synthesis step, on a machine shared with other
  jobs, during the ABC mapping of the kept modules (the eighth of them,
  `dm_level_est`, was being mapped). Synthesis had peaked at 18.3 GB and
  used 52 minutes of CPU, against 13.8 minutes and 4.5 GB for the whole
  four-state step on an idle machine. The same test on the RTL lane at width 32
  (`make build/test/s8w32/bitexact_mlse_p0.res`) passes, with 3,856 beats
  and 212 APB accesses equal to the eight-state model and 0 bit errors in
  3,002 beats against the transmitter, and so do `bitexact_mlse_p1` and
  `bitexact_mlse_p2`. From the MLSE block figures of the eight-state build
  the lane at width 32 holds about 4.2 million cells, which at 11 KB per
  cell would need about 46 GB in Icarus, so `make xcheck-lane
  MLSE_STATES=8` was not run.
- The bit-exact netlist test (`make netlist-test`) compares only the lane
  ports, runs without timing, and has been run on `bitexact_p0` only. Cells
  are modelled from the flow's Liberty files by Yosys, and the register-file
  macro by a model in `dv/netlist` that returns an unknown word when the
  word being written is read, which the PDK leaves unspecified. The netlist
  test was not run again since that model changed. A fault planted
  by hand in one compressor bit of the FFE slice (an XOR made an OR) was not
  caught by `bitexact_p0`, and whether that bit is redundant was not
  checked.
- The reset check from unknown values (`make xcheck`) covers the unit
  netlists at their layout widths only. The width-32 lane netlist (about 2
  million cells) is too large for Icarus here: its elaboration exceeded 4 GB
  12 s after parsing, and the unit runs take about 11 KB per cell, about 21
  GB for the lane. The sequencer's state stays unknown after a single reset
  cycle in the gate-level simulation, because synthesis folds the reset into
  next-state logic, so the datasheet asks for four cycles. Random inputs do
  not reach the sequencer's deeper states in the check's window, and `rst_n`
  and `presetn` are only released together.
- The calibration correction state is reset by `rst_n` to offset 0, gain
  512 and trim 0, so a lane reset with `CAL_CTRL.ENABLE` at 1 restarts the
  calibration from those values rather than keeping its corrections. It was
  kept through `rst_n` before, and `make xcheck-tical_engine` then failed
  from X pessimism in the netlist's load of constant bits. With seed 2 the
  level sum of the engine then stayed unknown at the first update, so the
  engine's data pipeline is reset as well, which changes no value the lane
  uses. The netlist grew from 46,190 to 46,828 cells with the same 1,903
  flops. The calibration's synthesis row is from after this change, and its
  layout rows predate it.
- The fast-corner ASAP7 library has an extra non-unate arc on XOR, XNOR and
  half-adder cells that the slow-corner library lacks, and STA drops it with
  warning STA-1111.
- CI misses the half hour on eight cores. The measured results give its
  time for this tree, and for release 1.1 on two cores (19 and 59 minutes
  on release 1.0).
  `make mutants` takes the largest share, since 24 of the mutants build
  the width-32 receive lane again and 12 the transmit lane, one after
  another.
- Mutant m064 (reset value of the calibration engine's product-valid stage)
  is proved equivalent by eqy for resets of any length, now that the
  engine's data pipeline is reset. Mutant m021 (reset value of the path bit
  of the late tap) and m040 (reset value of the sequencer's MLSE route flag)
  are waived with their reasons in `dv/mutants/survivors.tsv`.
- `dm_ffe_coef` relies on the APB spacing of host strobes. A host commit
  pending after losing to the sequencer's shadow commit would take effect
  under adaptation ownership if an owner change came in the next cycle,
  which APB cannot produce. The formal proof assumes that spacing.
- The full-width lane and eight-lane testbenches link the MLSE block from a
  library, so its internals cannot be reached by hierarchical references
  there, and the MLSE cover point is counted from the width-32 lane and the
  MLSE unit test only.
- Verilator 5.052 does not count an if or case arm that ends in a return
  from a function. Such arms are excluded from coverage and are not
  measured. A test that stops on an error leaves no coverage counts, and
  `make coverage` then fails unless the test is a listed known issue.
- A width-32 lane has one MLSE block and 32 FFE positions per vector.
  Effects across several blocks or positions are covered only by the
  full-width bit-exactness and BER tests.
- The eight-lane test runs eight lanes at width 32, because eight full-width
  lanes do not fit the build machine's memory and time. Its calibration runs
  32,768 cycles, far fewer than the convergence table asks, so it checks that
  every residual falls to 0.7 of its start or stays within the table's limit
  without growing.
- The ingress checker asserts the LOS window length and the cycle of every
  LOS change, but not the levels and counts a window is judged with. Those
  are checked by the ingress unit test and against the model.
- The calibration unit test runs at its default width of 64 in `make test`.
  In the lane tests, that a manual slice is left out of the common-mode
  removal is checked only within a loose bound, because rounding is
  correlated across slices. The calibration convergence tests run at width
  32 only.
- The lane's monitor tests do not cover early-tap gaps during a histogram
  collection or SNR windows above 2**24 samples. The bit-true model accepts
  a span of values for `MON_MERGES`, `MON_RELOCKS` and `MON_LOS_EVENTS` and a
  read lag for `HIST_STATUS` and `HIST_DATA`, so only the `mon_*` tests check
  those exactly.
- In MLSE enable the clock recovery detector rests for 128 cycles while the
  FFE output moves to the MLSE target, so the loop runs on its frequency
  integrator alone for that time.
- A `MLSE_CFG.SHIFT` below 3 lets the branch metric reach its cap of 2047
  and raises the BER at large level scales.
- The MLSE result waits in a 13-stage flop delay (about 8,800 flops at full
  width) to match the 50-cycle path. A RAM through the wrapper would be
  smaller. The delay line holds 142,688 bits at full width, because it
  carries `y` as well as the decisions.
- The level estimator has no unit testbench. Its exactness is checked by the
  lane tests against the model. An `INIT` followed by a table write in the
  next cycle cannot be produced from APB, so that priority case is covered
  only by the bound checker.
- An ownership change refused because a commit is pending can be reached
  from the APB port (a host commit in the cycle of the sequencer's shadow
  commit), but no lane test produces it. The FFE unit test and the formal
  ownership proof cover the rule at the unit.
- A `SEQ_LOCK.DRIFT` write takes effect one cycle later than other sequencer
  settings, because the lock test registers it.
