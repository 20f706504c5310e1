# Domaso-DSP receive lane

Domaso-DSP is one receive lane of a 1.6T optical-module DSP. It is a
107.52 GBd PAM4 receiver that takes 224 eight-bit ADC samples per cycle at
480 MHz and delivers 448 decoded bits and 224 reliability flags per cycle on
an AXI4-Stream master. The RTL is hand-written SystemVerilog, and the
testbench checks it against a C reference model over DPI-C.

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
```

## Features

The following units are built and tested in this release.

- Ingress with per-slice alignment, offset and gain correction, and a
  loss-of-signal detector with hysteresis whose settings are taken once per
  window.
- A 32-tap FFE at full parallelism with 10-bit coefficients, a selectable
  cursor, exact sums with rounding and saturation, and Booth-recoded partial
  products in a 4:2 compressor tree. Active, shadow, staging and preset banks
  with the commit arbiter and the host and adaptation ownership rules.
- A three-threshold slicer with margin-based reliability, a RAM delay line
  matched to the MLSE latency, and the run-time path select.
- A level estimator with a 16-entry table of expected FFE outputs per
  (current, previous) symbol pair, host access, initialisation from a scale
  and alpha, and sign-error learning from the final decisions.
- A four-state MLSE: sliding-block parallel Viterbi with blocks of 32
  decided symbols, 16 warm-up and 16 traceback symbols, modulo path metrics,
  branch metrics one stage ahead, pointer-jumping traceback, merge-check
  counting and reliability flags from the survivor metric margin. The path
  select moves between the slicer and the MLSE per vector at run time.
- A decoder with the optional 1/(1+D) mod-4 precoding inverse, Gray decode
  and a PRBS31 checker that runs 448 bits per cycle and never locks on an
  all-zero stream.
- An AXI4-Stream output FIFO with the sink contract, drop counting and gap
  marking.
- Clock recovery: a Mueller-Muller detector on the target levels summed
  over every position through pipelined adder trees, a proportional-integral
  loop with a frequency integrator, a 19-bit phase accumulator, a phase-code
  step clamped to `MAX_STEP` and computed modulo 128, and the manual code.
- An adaptation engine: delayed sign-error LMS on one rotating position per
  vector, with windows captured at the FFE input and held in a RAM until
  their decisions arrive, the main and first precursor taps held, target
  scale and alpha by sign-sign LMS, and shadow-bank commits under
  adaptation ownership.
- A link sequencer: wait for signal, a stepped frequency search with a lock
  test on unreliable flags and on the proportional phase movement, phase
  lock, FFE training, MLSE enable with the level table initialised, locked,
  and relock on loss of signal, loss of lock, a timeout or a command.
- TI-ADC background calibration: offset, gain and timing skew of every
  slice estimated from one decimated sample per slice and vector, sign-step
  updates at vector boundaries, the common mode removed over the updating
  slices, per-slice override and freeze, pause on loss of signal, and a
  saturated slice held together with its neighbours' trims.
- A monitor: a 256-bin histogram of FFE outputs over a programmable position
  subset in a RAM, an SNR estimate in dB from piecewise-linear base-2
  logarithms, slicer-versus-MLSE disagreement counts through a pipelined
  tree, and saturating counters of reliability, merge, relock and LOS events
  read as one set through a snapshot.
- An APB4 register file with shadowed fields and W1C interrupts, described
  for software in `sw/dm_lane_regs.h`.

The datasheet is in `doc/`. It holds the interface (`interface.rst`), the
architecture, the channel profiles used by the tests and the design review.

## Build and test

The test command is `make ci`, which runs `make lint`, `make elab`,
`make mutants` and `make test` and fails if any of them fails. CI calls it
through `.ci/run`. `make synth` synthesizes and times every unit on its own
at full width (one unit with `make synth-unit-<name>`), and `make synth-acs`,
`make synth-mlse` and `make synth-ffe` time one ACS step, one MLSE block and
one FFE position, all outside CI. `make acq-model` runs the bit-true model
closed loop against the channel model at nine corners of profile and
offset. `make octal` builds and runs only the eight-lane test, which
`make test` also runs (eight lanes at width 32, each with its own channel
and APB port). `make snr-points`
reruns the double-precision search for the SNR points of the BER tests,
which are kept in `dv/tests/cases/snr_points.txt`. The tools are Verilator 5.052, slang, Yosys with read_slang, eqy
and the OpenROAD flow scripts with ASAP7, as installed on the build machine.

Layout is to run the same RTL at `LANE_WIDTH = 32` from the same
configuration. It has not been run in this release (see known issues).

## Measured results

Each figure below names the target that measured it. The data-path tests
load coefficients and the level table from the host. The loop tests program
the preset, the slicer thresholds and margin from the channel's FFE design
and then leave the lane to the sequencer. In every single-lane test the
scoreboard compares `pi_code`, every observation point, every beat and every
register read with the bit-true model in every cycle, and no loop test showed
a mismatch. The eight-lane test has no bit-true model and checks each lane
against its own transmitter and against an undisturbed run. One `.ci/run`
on a clean clone took 78 minutes on eight cores.

| Figure | Result | Target |
|---|---|---|
| Throughput, 10,049 cycles with commits, publishes and register writes | 224.00 symbols per cycle, no bubble, no vector lost or repeated | `make test` (throughput) |
| Throughput through 68 path switches between slicer and MLSE | 2,697 beats in 2,697 cycles, no symbol lost, repeated or shifted | `make test` (path_switch) |
| Latency, ADC port to output beat, `tready` high, slicer path | 63 cycles (requirement at most 64) | `make test` (latency) |
| Latency, ADC port to output beat, `tready` high, MLSE path | 63 cycles (requirement at most 64) | `make test` (latency_mlse) |
| Bit-exactness against the bit-true model, three channel profiles | Every FFE output, decision and beat equal, slicer and MLSE path | `make test` (bitexact_p0 to p2, bitexact_mlse_p0 to p2) |
| Decoded bits against the transmitter, three profiles | 0 errors in 1.35 million symbols each on the slicer path and 0.83 million on the MLSE path | `make test` (bitexact_p0 to p2, bitexact_mlse_p0 to p2) |
| Acquisition from cold start, random phase, 17 runs over the three profiles at -150 to +150 ppm | Every run locked within 29,114 cycles of the lane enable (requirement 60,000), BER after lock at most 5.9e-4 over 10^6 symbols | `make test` (acq_*) |
| Closed loop at +150 and -150 ppm | 54 UI wraps each, no slip, no `pi_code` step above `MAX_STEP`, BER 1.7e-4 | `make test` (cdr_wrap) |
| Throughput through relocks | 8 relocks, 4,423 beats in 4,423 cycles, no symbol lost or repeated | `make test` (throughput_relock) |
| Taps and phase with adaptation and a detector offset, 10 adaptation time constants (40,960 cycles) | Mean phase moved 1.70 codes over the last 7 time constants, no tap at a limit, held taps unchanged, BER 1.5e-4 | `make test` (drift) |
| Loss of signal and return | Relock with cause loss of signal, locked again 8,831 cycles after the return | `make test` (los_relock) |
| MLSE blocks against a full-length Viterbi run | 20,986 blocks, 1,925 overlap-deficit events, 0 other blocks different; `MLSE_MERGES` 52, equal to the model | `make test` (mlse_viterbi) |
| Backpressure within the sink contract | 21 stall cycles, no drop | `make test` (backpressure_in) |
| Backpressure past the contract | 338 drops, `OUT_DROPS` 338, gaps on the right beats | `make test` (backpressure_out) |
| Calibration from random slice mismatches, lane at width 32, datasheet settings and cycles (292,000; long profile 1,314,000) | Residual offset, gain and skew: short 0.43 LSB, 0.45 %, 1.6/1024 UI; long 0.52 LSB, 0.78 %, 6.2/1024 UI; jittery 0.68 LSB, 0.49 %, 1.7/1024 UI (limits 1.0 LSB, 1.0 %, 4/1024 UI and 10/1024 UI on the long profile) | `make test` (w32/cal_conv_p0 to p2) |
| BER with calibration on against the double-precision model with an ideal ADC, 2x10^6 symbols | Ratio 1.22 short, 1.11 long, 1.01 jittery (test limit 2) | `make test` (w32/cal_conv_p0 to p2) |
| One ADC slice stuck at full scale with calibration running, short profile 6 dB above its BER point | Lock kept, BER 1.5e-2 while stuck and 0 over 208,992 symbols after, the slice's values and its neighbours' trims held | `make test` (cal_sat_slice) |
| Eight lanes at width 32 on one clock, each with its own channel, 112,500 cycles, an undisturbed and a disturbed run | Every lane locked 8,624 cycles after its enable. Calibration residuals after 32,768 cycles: offset 0.39 to 0.70 LSB (from 1.04 to 1.29), gain 0.36 to 1.05 % (from 1.59 to 1.90), skew 2.1 to 7.2/1024 UI (from 7.2 to 9.1). BER against the transmitter 7.6e-5 to 1.4e-4, PRBS31 BER over every vector 6.9e-5 to 1.5e-4. Six lanes relocked 7,749 to 8,809 cycles after a reset, a signal return or a command, and every lane's port digests equalled the undisturbed run up to its own disturbance | `make test` (octal/eight_lanes) |
| Monitor SNR against a double-precision 10 log10(S/E) of the same samples | Largest difference 0.0024 dB over 59 results (datasheet bound 0.01 dB) | `make test` (mon_snr) |
| Lint, Verilator `-Wall` and slang, widths 224 and 32 | Clean, two waivers, each with its reason | `make lint` |
| Elaboration, widths 224 and 32 | No latch, loop, undriven or multiply driven net | `make elab` |
| Mutants, 60 deliberate one-line faults on copies of the RTL | 53 killed, 5 proved equivalent by eqy, 2 waived | `make mutants` |
| MLSE, one block with the shared logic (`LANE_WIDTH` 32) | 1,080,583 cells, 128,738 um2, worst slack +271 ps at the slow corner | `make synth-mlse` |
| FFE, one position, levels flattened into the slice | 15,623 cells, 1,734.3 um2, worst slack +1,123 ps | `make synth-ffe` |
| MLSE add-compare-select step | 892 ps register to register, so the block length is 32 | `make synth-acs` |

The BER targets are measured at the SNR where the double-precision model
(FFE on unquantized samples, a level table in double precision and a
full-length Viterbi) gives a BER of 1e-4, over the same 2,000,096 symbols
for the lane and the model. The SNR points are in
`dv/tests/cases/snr_points.txt`.

| Profile | SNR (dB) | Lane BER, MLSE path | Model BER | Ratio (requirement at most 1.5) | Target |
|---|---|---|---|---|---|
| short | 19.33 | 1.265e-4 | 1.140e-4 | 1.11 | `make test` (ber_p0) |
| long | 26.98 | 1.042e-4 | 1.037e-4 | 1.00 | `make test` (ber_p1) |
| jittery | 21.54 | 9.90e-5 | 9.60e-5 | 1.03 | `make test` (ber_p2) |

The same measurement with the lane's own loops running (acquisition from
cold start, adaptation under its ownership) is given below.

| Profile | Lane BER, MLSE path | Model BER | Ratio (requirement at most 1.5) | Target |
|---|---|---|---|---|
| short | 1.377e-4 | 1.100e-4 | 1.25 | `make test` (ber_loops_p0) |
| long | 1.475e-4 | 1.462e-4 | 1.01 | `make test` (ber_loops_p1) |
| jittery | 1.907e-4 | 1.932e-4 | 0.99 | `make test` (ber_loops_p2) |

Area and worst setup slack per unit at the ASAP7 slow corner, 2.08 ns, data
pins only, each unit synthesized alone at `LANE_WIDTH` 224 with 20% port
delays (`make synth`). The replicated FFE position and MLSE block are timed
once and multiplied. The ingress and the decoder were synthesized again
after this release's changes to the LOS settings and the PRBS31 checker, and
the register file, the calibration and the monitor once the calibration and
the monitor were in the lane (`make synth-unit-<name>`). The MLSE
shared-logic row predates the MLSE's merge-count output. The other rows are
from the previous run of `make synth`, and their sources have not changed
since.

| Unit | Cells | Area (um2) | Worst slack (ps) | How |
|---|---|---|---|---|
| Ingress | 177,229 | 23,026.1 | +1,055 | whole unit |
| FFE, shared logic | 53,986 | 7,506.7 | +1,173 | position stubbed |
| FFE, 224 positions | 3,499,552 | 388,483.2 | +1,123 | one position times 224 |
| Slicer and delay line | 73,415 | 20,253.6 | +794 | whole unit |
| Level estimator | 14,222 | 1,429.6 | +710 | whole unit |
| MLSE, shared logic | 27,771 | 7,282.1 | +1,364 | block stubbed |
| MLSE, 7 blocks | 7,493,346 | 880,115.6 | +271 | one block times 7 |
| Decoder | 15,097 | 2,502.0 | +901 | whole unit |
| Output stream | 16,689 | 2,522.9 | +1,253 | whole unit |
| Register file | 21,053 | 2,759.4 | +1,059 | whole unit |
| Clock recovery | 108,562 | 13,727.6 | +6 | whole unit |
| Adaptation | 48,233 | 6,597.9 | +257 | whole unit |
| Link sequencer | 3,019 | 372.1 | +391 | whole unit |
| TI-ADC calibration | 86,908 | 10,224.1 | +396 | whole unit |
| Monitor | 34,039 | 6,213.4 | +842 | whole unit |
| Total in the lane | 11,673,121 | 1,373,016.3 | +6 | sum of the rows |

The area figures are synthesis estimates, and the timing figures are before
placement, on data pins only.

## Known issues

- The eight-lane test runs eight lanes at width 32, because eight
  full-width lanes do not fit the build machine's memory and time. Verilator
  keeps the lane as one module shared by the eight instances, which makes
  about 1 GB of C++. A hierarchical build of the lane was tried. It worked
  with two instances, but with three or more Verilator elaborated the lane
  into the top again. In the CI run the build took about 20 minutes and
  each of the two runs of 112,500 cycles 813 s.
- The calibration in the eight-lane test runs 32,768 cycles, far fewer than
  the convergence table asks, so the test checks that every residual falls
  to 0.7 of its start or stays within the table's limit without growing. On
  the long profile the skew passes by the limit, since its start is already
  below 10/1024 UI.
- Every lane of the eight-lane test locks after exactly 8,624 cycles, and
  `ber_loops_p1` locked at the same cycle with six different seeds at width
  32, because each lane locks in the first search bin and the sequencer's
  timers set the time. Longer searches are
  covered only by the `acq_*` and `seq_timeouts` tests.
- The ingress checker asserts the LOS window length and the cycle of every
  LOS change, but not the levels and counts a window is judged with. Those
  are checked by the ingress unit test and against the model.
- The calibration unit test runs at its default width of 64 in `make test`.
  At 224 it passes but takes 12 to 23 minutes. In the lane tests, that a
  manual slice is left out of the common-mode removal is checked only within
  a loose bound, because rounding is correlated across slices.
- The lane's monitor tests do not cover early-tap gaps during a histogram
  collection (only `rst_n` makes the early tap invalid in the lane, and it
  also resets the monitor) or SNR windows above 2**24 samples. The bit-true
  model accepts a span of values for `MON_MERGES`, `MON_RELOCKS` and
  `MON_LOS_EVENTS` and a read lag for `HIST_STATUS` and `HIST_DATA`, so only
  the `mon_*` tests check those exactly.
- The calibration convergence tests run on a lane testbench at width 32. At
  full width they would take about 41 minutes (short and jittery profiles)
  and about 3 hours (long profile), estimated from the cycle rate of the
  full-width lane testbench.
- The default `CAL_SAT.LEVEL` of 120 is close to the largest sample of a
  slice whose gain is corrected down by 4 % with a 3 LSB offset, so such a
  slice stuck at a rail may not be flagged. `cal_sat_slice` uses a slice and
  rail that clearly reach the level.
- `make coverage`, `make formal` and `make pnr` do not exist yet. The
  sequencer's progress bound is asserted in its bound checker in simulation
  only.
- `make synth` runs unit by unit at full width. The replicated FFE position
  and MLSE block are timed once and multiplied, so paths between units are
  not timed. Clock recovery meets 2.08 ns with only +6 ps of slack on its
  phase-step path.
- Layout at `LANE_WIDTH = 32` has not been run.
- CI takes 78 minutes on eight cores, far over its ten-minute aim. The
  unrolled MLSE makes about 600 MB of C++ for the full-width lane testbench,
  every mutant of a lane test builds the lane again at width 32, the loop
  tests run up to about 45,000 full-width cycles each, and the eight-lane
  build and runs take about 34 minutes of the test stage.
- The reset values of the frequency search and the lock test suit width 224
  and a slicer margin of about 3/8 of the level scale. The lock test's drift
  sum sees only the proportional term, so a slip carried by the frequency
  integrator is caught only by the unreliable-flag count. With the slicer
  margin left at its reset of 16 on the short profile (scale 125), a lane was
  seen to lock falsely while slipping.
- The worst lock time is about half the 60,000-cycle limit. One failed
  search costs 22,528 cycles at the reset values, so two failed searches
  would come close to the limit.
- `ADAPT_CTRL.ALPHA_EN` resets to 0. With alpha adapting, alpha settled near
  0.06 on the three channel profiles and the BER over 200,000 cycles rose to
  about 1e-3 in the bit-true model.
- In MLSE enable the clock recovery detector rests for 128 cycles while the
  FFE output moves to the MLSE target, so the loop runs on its frequency
  integrator alone for that time.
- The branch metric clips `|y - T|` at 127. With the large level scale of
  the short profile (125) both candidates near an outer threshold can clip,
  which costs about 10% of BER there in an integer emulation. A
  `MLSE_CFG.SHIFT` below 3 lets the metric reach its cap of 2047 and, at such
  scales, raises the BER many times.
- The MLSE result waits in a 13-stage flop delay (about 8,800 flops at full
  width) to match the 50-cycle path. A RAM through the wrapper would be
  smaller.
- The level estimator has no unit testbench. Its exactness is checked by the
  lane tests against the model. An `INIT` followed by a table write in the
  next cycle cannot be produced from APB, so that priority case is covered
  only by the bound checker.
- The delay line holds 139,776 bits at full width, because it carries `y`
  at full width as well as the decisions.
- An ownership change refused because a commit is pending can now be
  reached from the APB port (a host commit in the cycle of the sequencer's
  shadow commit), but no lane test produces it. The FFE unit test covers the
  rule at the unit.
- Mutant m021 (reset value of the path bit of the late tap) is waived,
  because that bit differs only while no vector is valid and no lane port
  shows it.
- Mutant m040 (reset value of the sequencer's MLSE route flag) is waived: the
  flag is written on every entry into locked and read only there. An eqy run
  did not finish the proof.
- An unknown `+TEST` name makes the lane simulation crash instead of failing
  with a message.
