==================================
Domaso-DSP Receive Lane: Test Plan
==================================

.. sectnum::

Approach
========

Every test checks the lane against the C reference model or against an
independent calculation in the testbench, never against the design. The
lane tests start the lane from random initial state with the bound checkers
on, driven by the channel model at the phase the lane commands. ``make test``
runs all of them on fixed seeds.

The lane tests use the full-width lane, with two exceptions at a width of 32.
The calibration convergence tests (``cal_conv_p0..p2``) take up to 1.3
million cycles, so they run on a second lane testbench built at width 32
(``dv/tests/tests_w32.list``). The calibration sees one sample per slice and
vector at any width. The eight-lane test runs eight lanes at width 32,
because eight full-width lanes do not fit the memory and time of the build
machine.

Unit tests
==========

The units with a testbench of their own are listed below.

==============  ===============================================================
Test            Content
==============  ===============================================================
``acs``         Add-compare-select step against an integer enumeration of the
                four candidates, ties, metric wrap, margins
``mlse``        MLSE against an independent C block Viterbi written from the
                datasheet: random and saturated ``y`` and tables, every shift,
                margins at the threshold, ties, long runs past the metric wrap,
                every block position, enable and valid gaps, resets in flight,
                settings under traffic, counters and their clear
``ingress``     Alignment, correction arithmetic, settings timing, LOS windows
                and thresholds, LOS settings written around every window
                boundary, resets
``ram_1r1w``    Delay line on flops and on a macro tiling, same-address reads
``ffe``         Every output against the bit-true model, all cursors, full
                scale, commits from every source at offsets -2 to +2,
                publishes, ownership changes, preset-load cancels
``slicer``      Thresholds, ties, margins, the 50-cycle delay, the path select
                with a driven MLSE input, settings timing, resets
``decoder``     Precoding inverse with carries, Gray decode, PRBS31 lock,
                no lock on an all-zero stream, counting, burst unlock, enable,
                clear, lags, resets
``stream``      Sink contract, drops and gaps, start on empty, drain, resets,
                lock gating, occupancy, against a queue model
``tical``       TI-ADC calibration with the ingress and the channel model in a
                closed loop, against a cycle model: convergence from random
                mismatches on the three profiles, trim and gain means over a
                long run, a saturated slice, LOS, override with gaps in the
                sample valid, and freeze
``monitor``     Histogram, SNR estimate, disagreement and event counters
                against a cycle model, saturation, snapshot under traffic,
                clear against an event in the same cycle
``model/bt``    Self-test of the bit-true model on hand-worked cases
``model/chan``  Self-test of the channel model, BER with a designed FFE
==============  ===============================================================

Lane tests
==========

The lane tests and what each one covers are listed below.

========================  =========================================================
Test                      Content
========================  =========================================================
``bitexact_p0..p2``       Each channel profile, host-loaded coefficients, every FFE
                          output, decision and beat against the model, decoded bits
                          against the transmitter
``throughput``            Long run with commits, cursor changes, publishes and
                          writes of every shadowed field, no bubble, no loss
``latency``               ADC port to beat, after ``rst_n``, after stalls
``regs_reset``            Reset value and access type of every register
``regs_access``           Byte strobes, read-only writes, unmapped ranges, W1C,
                          interrupt masking, shadowed fields at vector ``t + 2``
``backpressure_in``       Random stalls within the sink contract
``backpressure_out``      Stalls past the contract, drops and gap bits
``disable_drain``         ``OUT_EN``, ``presetn`` and ``rst_n`` with the FIFO at one
                          and at full
``reenable``              Output enable set again before the FIFO drains
``reset_lane``            ``rst_n`` alone in mid-traffic, refused requests, first
                          access and beat after it
``reset_regs``            ``presetn`` alone in mid-traffic, first access after it
``sat_slice``             Full-scale saturated input on one ADC slice
``los_return``            Loss of signal and return, a lane reset without signal
``pi_wrap``               Phase code stepped across the UI boundary
``precode_burst``         Precoder on and off with an error burst across a vector
                          boundary, flags of the symbol after an error
``ownership``             Refused host requests under adaptation ownership,
                          commit and publish in one write
``bitexact_mlse_p0..p2``  Each channel profile in MLSE mode with a host-loaded
                          level table, every point and beat against the model,
                          decoded bits against the transmitter, MLSE counters
``mlse_viterbi``          Every MLSE block against a full-length Viterbi run on the
                          same ``y`` with the table constant, overlap-deficit and
                          merge events counted, ``MLSE_MERGES`` against the model
``path_switch``           Path select moved both ways under traffic, with the MLSE
                          enabled and disabled, no bubble, no symbol lost or shifted
``level_write``           Table writes and ``INIT`` under traffic with learning on
                          and off, a write meeting a learning update
``precode_mlse``          Precoder on in MLSE mode, error bursts across an MLSE
                          block boundary and a vector boundary, data and flags
``latency_mlse``          ADC port to beat in MLSE mode
``reset_mlse``            ``rst_n`` alone in MLSE mode in mid-traffic, first access
                          after it, ``presetn`` alone
``ber_p0..p2``            BER of the lane in MLSE mode against the double-precision
                          model on the same symbols, at the SNR where the model
                          gives 1e-4, over at least 2x10^6 symbols
``acq_<profile>_<ppm>``   Acquisition from cold start with a random phase, the
                          three profiles at -150, 0 and +150 ppm and at -147, -100,
                          -63, -21, +21, +63, +100 and +147 ppm spread over them,
                          lock within 60,000 cycles, BER after lock over 10^6
                          symbols below 1e-3
``cdr_wrap``              Closed loop at +150 and -150 ppm through more than 40 UI
                          wraps, no slip of the stream, ``pi_code`` step monitor
                          with ``MAX_STEP`` cut close to the needed step
``relock_commit``         Commits at offsets -2 to +2 cycles around a relock start
                          under each ownership
``relock_publish``        Relock forced at every write index of a preset update
``los_relock``            Loss of signal mid-traffic, relock with its cause, lock
                          again after the return
``drift``                 Locked with adaptation and a detector offset for ten
                          adaptation time constants, phase, held taps, tap limits
                          and BER within bounds
``host_relock``           Host ownership with a 1+0.5D shadow set, relock from the
                          preset and the shadow set committed again at MLSE enable
``seq_timeouts``          Every relock cause, ``SEQ_STATUS.CAUSE``,
                          ``SEQ_RELOCKS`` and the relock interrupt
``seq_resets``            ``rst_n`` and ``presetn`` alone in every sequencer state,
                          an access in the first cycle after each
``ber_loops_p0..p2``      The BER tests with the lane's own loops running
``throughput_relock``     No bubble and no lost or repeated symbol through relocks
``alpha_adapt``           MLSE target adaptation with ``ADAPT_CTRL.ALPHA_EN`` set
                          after the lock and a quarter-code target step, scale and
                          alpha stepping in the same update, alpha seen to move
``cal_conv_p0..p2``       Calibration from random slice mismatches on each profile
                          with the lane's own loops, residuals of the datasheet
                          table within its cycles, BER at most twice that of the
                          double-precision model with an ideal ADC
``cal_sat_slice``         One slice stuck at full scale with calibration running,
                          ``CAL_SATURATED``, its own values and its neighbours'
                          trims held, the other slices carry on, lock kept
``cal_los``               Loss of signal with calibration running, no update
                          during it, updates resume after
``cal_override_freeze``   ``MANUAL`` slices, ``FREEZE``, ``ENABLE`` off and on
``mon_hist``              Histograms over several bin and position settings
                          against the testbench's own count of the early tap,
                          state timing, restart during a collection
``mon_snr``               SNR result against a double-precision sum of the same
                          samples, window count, window change within a window
``mon_counters``          The nine counters in slicer and MLSE mode with relocks
                          and LOS events against the testbench's own counts
``mon_snapshot``          Snapshots under traffic, snapshot with clear, clear in
                          the cycle of a relock or LOS event
``mon_saturation``        Counters deposited near their limit in the design and
                          the model, saturation, clear, ``rst_n``
``octal/eight_lanes``     Eight ``dm_lane`` instances on one clock, each with its
                          own channel, APB port and sink, in an undisturbed and a
                          disturbed run of the same seeds side by side. Every lane
                          locks, calibrates (each residual at most 0.7 of its
                          start, or within the convergence limit and not larger),
                          decodes below 1e-3 against its transmitter, and its
                          PRBS31 checker counts every vector below 1e-3.
                          In the disturbed run six lanes take a lane reset, a
                          loss of signal or a host relock 2,500 cycles apart and
                          recover. The port digests (stream, ``pi_code``,
                          ``skew_trim``, ``irq`` and APB) of every lane match the
                          undisturbed run up to that lane's own disturbance, and
                          ``irq`` stays low on the lanes left alone
========================  =========================================================

In every loop test except ``octal/eight_lanes``, the scoreboard compares every
observation point, beat, register read and ``pi_code`` with the bit-true model
in every cycle while the sequencer runs, so these tests are also closed-loop
exactness tests. The eight-lane testbench has no bit-true model. The loop
tests program the search grid and gains for the lane width they run at,
because the reset values suit width 224.

Planned tests
=============

The case below waits for the formal target.

============  ===================================================================
Case          Planned test
============  ===================================================================
R13           Formal progress of the sequencer within its bound at small sizes
============  ===================================================================
