# Domaso-DSP receive lane

Domaso-DSP is one receive lane of a 1.6T optical-module DSP. It is a
107.52 GBd PAM4 receiver that takes 224 eight-bit ADC samples per cycle at
480 MHz and delivers 448 decoded bits and 224 reliability flags per cycle on
an AXI4-Stream master. The RTL is hand-written SystemVerilog, and the
testbench checks it against a C reference model over DPI-C.

```
 adc_sample -> ingress -> FFE -> slicer -> delay line -> path -> decoder -> stream -> m_axis_*
 (224 x 8)     align      32     3 thr.    (MLSE         select  precode    FIFO
               offset     taps   margin    latency)        |     inverse    gaps
               gain, LOS   ^                               |     Gray       drops
                           | coefficient banks          late tap PRBS31
 APB4 ------> dm_regs -----+--- shadowed fields, interrupts ---> pi_code, skew_trim, irq
```

## Features

The following units are built and tested in this release.

- Ingress with per-slice alignment, offset and gain correction, and a
  loss-of-signal detector with hysteresis.
- A 32-tap FFE at full parallelism with 10-bit coefficients, a selectable
  cursor, exact sums with rounding and saturation, and Booth-recoded partial
  products in a 4:2 compressor tree. Active, shadow, staging and preset banks
  with the commit arbiter and the host and adaptation ownership rules.
- A three-threshold slicer with margin-based reliability, a RAM delay line
  matched to the MLSE latency, and the run-time path select.
- A decoder with the optional 1/(1+D) mod-4 precoding inverse, Gray decode
  and a PRBS31 checker that runs 448 bits per cycle.
- An AXI4-Stream output FIFO with the sink contract, drop counting and gap
  marking.
- An APB4 register file with shadowed fields and W1C interrupts, described
  for software in `sw/dm_lane_regs.h`.
- The MLSE add-compare-select step (`dm_mlse_acs`) with its own unit test.

The datasheet is in `doc/`. It holds the interface (`interface.rst`), the
architecture, the channel profiles used by the tests and the design review.

## Build and test

The test command is `make ci`, which runs `make lint`, `make elab`,
`make mutants` and `make test` and fails if any of them fails. CI calls it
through `.ci/run`. `make synth` and `make synth-acs` run the ASAP7 synthesis
outside CI. The tools are Verilator 5.052, slang, Yosys with read_slang, eqy
and the OpenROAD flow scripts with ASAP7, as installed on the build machine.

Layout is to run the same RTL at `LANE_WIDTH = 32` from the same
configuration. It has not been run in this release (see known issues).

## Measured results

Each figure below names the target that measured it.

| Figure | Result | Target |
|---|---|---|
| Throughput, 10,049 cycles with commits, publishes and register writes | 224.00 symbols per cycle, no bubble, no vector lost or repeated | `make test` (throughput) |
| Latency, ADC port to output beat, `tready` high | 63 cycles (requirement at most 64) | `make test` (latency) |
| Bit-exactness against the bit-true model, three channel profiles | Every FFE output, decision and beat equal | `make test` (bitexact_p0 to p2) |
| Decoded bits against the transmitter, three profiles | 0 errors in 1.35 million symbols each | `make test` (bitexact_p0 to p2) |
| Backpressure within the sink contract | 21 stall cycles, no drop | `make test` (backpressure_in) |
| Backpressure past the contract | 338 drops, `OUT_DROPS` 338, gaps on the right beats | `make test` (backpressure_out) |
| Lint, Verilator `-Wall` and slang, widths 224 and 32 | Clean, two waivers, each with its reason | `make lint` |
| Elaboration, widths 224 and 32 | No latch, loop, undriven or multiply driven net | `make elab` |
| Mutants, 30 deliberate one-line faults on copies of the RTL | 23 killed, 2 proved equivalent by eqy, 2 waived, 3 open | `make mutants` |
| Area, `LANE_WIDTH` 224 | 5,374,775 cells, 637,002 um2, of which the FFE 587,000 um2 | `make synth` |
| Worst setup slack, slow corner, 2.08 ns, `LANE_WIDTH` 32 | +675 ps (FFE tree), every unit positive | `make synth` |
| MLSE add-compare-select step | 892 ps register to register, so the block length is 32 | `make synth-acs` |

The area figures are synthesis estimates with the compressor levels kept as
separate modules. The timing figures are before placement, on data pins
only.

## Known issues

- Not built yet: clock recovery, adaptation, the link sequencer, the level
  estimator, the MLSE beyond its add-compare-select step, TI-ADC
  calibration, the monitor and the eight-lane top-level test. The path
  select therefore always takes the slicer path.
- Not measured, since the units are missing: the BER target in MLSE mode,
  the acquisition target and the latency in MLSE mode. The latency above is
  measured on the slicer path, whose delay line already matches the MLSE
  budget.
- `make coverage`, `make formal` and `make pnr` do not exist yet.
- Layout at `LANE_WIDTH = 32` has not been run. Synthesis gives 804,000
  cells at that width, far more than the flow routes on this machine in the
  CI time, so it will need a unit-by-unit run.
- The full-width netlist was not timed, because one timing run of 5.4
  million cells does not fit the machine's 24 GB. It is timed at width 32,
  where only the fanout of the shared coefficient multiples is smaller.
- The delay line holds 139,776 bits at full width against about 90 kbit in
  the plan, because it carries `y` at full width.
- The counters `PRBS_ERRORS`, `PRBS_BEATS` and `OUT_DROPS` are not tested at
  saturation.
- An ownership change refused because a commit is pending cannot be reached
  from the APB port in this release, because only sequencer requests make a
  commit wait. The FFE unit test covers the rule at the unit.
- `dm_ram_sp` and `dm_clock_gate` are not used yet and have no unit test.
- The double-precision model has no MLSE yet.
- Three mutants survive and are listed open in `dv/mutants/survivors.tsv`.
  One changes a reset value in the decoder so that `PRBS_BEATS` can count
  one vector more around `rst_n`. Another makes the first LOS window after
  `rst_n` sum one less, which shows only at an exact threshold. The third
  changes the reset value of a PRBS31 count stage. It is argued equivalent,
  but its eqy proof does not finish in the CI time.
