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

A lane test runs on the full-width lane only where it measures a target of
the requirements. Every other lane test runs on a second lane testbench built
at width 32 from the same RTL (section 2). The eight-lane test runs eight
lanes at width 32, because eight full-width lanes do not fit the memory and
time of the build machine.

Lane widths
===========

The figures of the requirements are defined for the 224-way lane, so the
tests that measure them run at full width (``dv/tests/tests.list``). The
other lane tests check function, which does not depend on the width, and run
on the lane built at width 32 (``dv/tests/tests_w32.list``), whose cycles
are far cheaper. The loop tests program the search grid and gains for the
width they run at, because the reset values suit width 224. The split is
listed below.

=====  ===========================================  ==========================================
Width  Tests                                        Reason
=====  ===========================================  ==========================================
224    ``throughput``, ``throughput_relock``,       Throughput target: 224 symbols per cycle
       ``path_switch``                              with no bubble through swaps, writes and
                                                    relock
224    ``latency``, ``latency_mlse``                Latency target
224    ``bitexact_p0..p2``,                         Every FFE output, decision and beat of
       ``bitexact_mlse_p0..p2``                     every position against the model at the
                                                    product width
224    ``ber_p0..p2``, ``ber_loops_p0..p2``         BER target
224    ``acq_<profile>_<ppm>``, all 17 runs,        Acquisition target
       ``acq_at_*`` and ``acq_rank_fail``
32     ``cal_conv_p0..p2``                          Up to 1.3 million cycles, calibration sees
                                                    one sample per slice and vector at any
                                                    width
32     Every other lane test, and                   Function of the register file, stream,
       ``tb/unknown_test``                          loops, sequencer, calibration and monitor
32     ``octal/eight_lanes``, eight lanes           Independence of the lanes
=====  ===========================================  ==========================================

The acquisition runs all stay at full width. The eight runs between the
offset ends were tried at width 32, and all passed, but there the phase
drift per cycle is seven times smaller, and seven of them locked in the
first search bin (8,630 cycles). They would no longer exercise the stepped
search at the drift of the product, and at full width the eight runs cost
only a few CPU minutes in all.

A width-32 lane has one MLSE block and 32 FFE positions per vector, so it
cannot show an effect that needs several blocks or positions in one vector.
The full-width bit-exactness and BER tests compare every position with the
model and cover those.

Unit tests
==========

The units with a testbench of their own are listed below.

================  ===============================================================
Test              Content
================  ===============================================================
``acs``           Add-compare-select step against an integer enumeration of the
                  four candidates, ties, metric wrap, margins
``mlse``          MLSE against an independent C block Viterbi written from the
                  datasheet: random and saturated ``y`` and tables, every shift,
                  margins at the threshold, ties, long runs past the metric wrap,
                  every block position, enable and valid gaps, resets in flight,
                  settings under traffic, counters and their clear
``mlse8``         Eight-state MLSE (``MLSE_STATES`` = 8) against the bit-true
                  eight-state model: random, tied, saturated and profile ``y``,
                  random 64-entry tables, the saturated case whose candidates
                  differ by 3 BMmax, every shift, margins at the threshold, enable
                  and valid gaps, resets in flight, counters and their clear
``ingress``       Alignment, correction arithmetic, settings timing, LOS windows
                  and thresholds, LOS settings written around every window
                  boundary, resets
``ram_1r1w``      Delay lines reading one word ahead on flops and on a macro
                  tiling, random access, same-address reads that match neither
                  the old nor the new word on the macro tiling
``ffe``           Every output against the bit-true model, all cursors, full
                  scale, commits from every source at offsets -2 to +2,
                  publishes, ownership changes, preset-load cancels
``slicer``        Thresholds, ties, margins, the 50-cycle delay, the path select
                  with a driven MLSE input, settings timing, resets
``decoder``       Precoding inverse with carries, Gray decode, PRBS31 lock,
                  no lock on an all-zero stream, counting, burst unlock, enable,
                  clear, lags, resets
``stream``        Sink contract, drops and gaps, start on empty, drain, resets,
                  lock gating, occupancy, against a queue model
``tical``         TI-ADC calibration with the ingress and the channel model in a
                  closed loop, against a cycle model: convergence from random
                  mismatches on the three profiles, trim and gain means over a
                  long run, a saturated slice, LOS, override with gaps in the
                  sample valid, and freeze
``monitor``       Histogram, SNR estimate, disagreement and event counters
                  against a cycle model, saturation, snapshot under traffic,
                  clear against an event in the same cycle
``model/bt``      Self-test of the bit-true model on hand-worked cases
``model/chan``    Self-test of the channel model, BER with a designed FFE
``model/mlse8``   Eight-state trellis model: noiseless streams, the saturated
                  case at 13 and 14 metric bits, and the block invariant
                  against the full-length run on the three profiles and on
                  random streams
================  ===============================================================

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
                          gives 1e-4, over at least 2x10^6 symbols, both on the
                          1+alphaD target of the profile's SNR point, taps, level
                          table and ``ALPHA`` fields loaded by the host
``acq_<profile>_<ppm>``   Acquisition from cold start with a random phase, the
                          three profiles at -150, 0 and +150 ppm and at -147, -100,
                          -63, -21, +21, +63, +100 and +147 ppm spread over them,
                          lock within 60,000 cycles, BER after lock over 10^6
                          symbols below 1e-3
``acq_at_*``              Acquisition under adaptation ownership from the
                          cold-start settings, at the start phase, offset and
                          seed of the worst model run of each profile, lock
                          within 60,000 cycles, ``CDR_FREQ`` within a quarter
                          bin of the offset, BER after lock over 10^6 symbols
                          below 1e-3
``false_lock_p0..p2``     Acquisition from the cold-start settings on each
                          profile at -150 or +150 ppm, ``CDR_FREQ`` within
                          a quarter bin of the offset after lock and after the
                          BER window, BER over 10^6 symbols below 1e-3
``cdr_wrap``              Closed loop at +150 and -150 ppm through more than 40 UI
                          wraps, no slip of the stream, ``pi_code`` step monitor
                          with ``MAX_STEP`` cut close to the needed step
``relock_commit``         Host commits at offsets -2 to +2 cycles around a relock
                          by loss of signal from lock, refused from the first
                          cycle of wait for signal on, and adaptation commits
                          around a relock by command in training
``relock_publish``        Relock forced at every write index of a preset update
``bank_hold``             Host commits under each ownership in every acquisition
                          state and in the cycle of every kind of preset load,
                          refused with ``PSLVERR``, with ``STATUS.SEQ_BANK`` and
                          the active bank read. ``COMMIT`` with ``PUBLISH`` is
                          refused whole, while shadow writes and a lone publish
                          are taken. A host commit is taken in MLSE enable and
                          locked, and the host's shadow set, written during the
                          acquisition, is committed by the sequencer at MLSE
                          enable
``preset_list``           Reset values of the four presets against the model's
                          header, a publish to each index read back through
                          ``PRESET_SEL``, presets kept through ``rst_n``, a
                          publish in the cycle of a preset load of its index,
                          ``SEQ_RANK`` and ``SEQ_EARLY`` reset and readback,
                          ranking length for clamped ``COUNT`` and ``LOG2``, a
                          lock with each preset, early fail after one and three
                          windows, and the scores and order of a ranking on the
                          short profile before and after a lock
``adapt_mu_write``        ``ADAPT_CTRL`` rewritten every other cycle in training,
                          in the acquisition gear and after lock, then one update
                          at ``MU`` 0, whose tap moves must follow ``MU`` of the
                          cycle before the update
``rank_order_short``      Ranking of four slots on random samples cut to two by
                          a ``COUNT`` write in the second half of slot 2. The
                          search starts two cycles after the write, and
                          ``SEQ_STATUS.ORDER`` holds presets 0 and 1 by their
                          scores, then 2 and 3 by index, with preset 2 left
                          with a partial score
``gear_time_write``       ``GEAR_TIME`` cleared early in MLSE enable under
                          adaptation ownership, with the sequencer checker on.
                          MLSE enable still waits out the gear loaded at its
                          start (528 cycles with a gear of 512), and the lane
                          locks and stays locked
``los_relock``            Loss of signal mid-traffic, relock with its cause, lock
                          again after the return
``slip_freq``             Clock offset stepped from 0 to +150 ppm after lock,
                          loss of lock with its cause within 10,000 cycles, lock
                          again, ``CDR_FREQ`` and BER after the relock
``slip_jump``             Channel phase jumped by one UI after lock, lock kept
                          and BER below 1e-3 after it, then by half a UI, loss
                          of lock, lock again and BER after the relock
``drift``                 Locked with adaptation and a detector offset for ten
                          adaptation time constants, phase, held taps, tap limits
                          and BER within bounds
``host_relock``           Host ownership with a 1+0.5D shadow set, relock from the
                          preset and the shadow set committed again at MLSE enable
``seq_timeouts``          Every relock cause, ``SEQ_STATUS.CAUSE``,
                          ``SEQ_RELOCKS`` and the relock interrupt
``seq_resets``            ``rst_n`` and ``presetn`` alone in every sequencer state,
                          an access in the first cycle after each
``seq_limits``            Sequencer and clock recovery settings below their floors
                          or above their reach, lock with the MLSE off, and a
                          search far beyond the frequency range at the largest
                          loop gains, against the model in every cycle
``cdr_limits``            Detector offset at 32767 and at -32768 with the largest
                          loop gains on the design channel of profile 0, ``F`` on
                          each rail and straight from one to the other, ``P`` and
                          the step in their clamps, ``pi_code`` moved by exactly
                          ``MAX_STEP`` at every update, rail and phase held under
                          ``FREEZE``, relock off the rails at the usual gains
``ber_loops_p0..p2``      The BER tests with the lane's own loops running under
                          adaptation ownership, every adaptation and level field
                          at reset, the lane's learned level table, ``alpha``
                          adapting, and the cold-start preset and scale. The
                          training segment and the window start 120,000 cycles
                          after lock, when ``alpha`` has left its transient.
                          The lock is checked at that point and after the window.
                          The lane BER over 2x10^6 symbols must be at most 1.5
                          times the model BER of the profile's BER point, and at
                          most 1.5 times that of the float receiver run on the
                          lane's own samples.
``throughput_relock``     No bubble and no lost or repeated symbol through relocks
``acq_rank_fail``         Acquisition under adaptation ownership from the
                          cold-start settings at a run of the model sweep in
                          which the first preset of the order fails its search
                          and a later one locks. The order and the presets
                          searched are checked against ``SEQ_STATUS``, and
                          ``CDR_FREQ`` and the BER after lock as for
                          ``acq_at_*``
``alpha_adapt``           MLSE target adaptation with ``ADAPT_CTRL.ALPHA_EN`` set
                          after the lock and a quarter-code target step, scale and
                          alpha stepping in the same update, alpha seen to move
``dither_tie``            The ``alpha`` dither after lock with ``MLSE_CFG.MARGIN``
                          at 0, so both low-margin counts are 0 and four
                          decisions tie, and ``MU_TARGET`` at 0, so a decision
                          step would move ``alpha`` by a whole code. ``alpha``
                          must stay within 4/256 of its centre, against the model
                          in every cycle
``cal_conv_p0..p2``       Calibration from random slice mismatches on each profile
                          with the lane's own loops, residuals of the datasheet
                          table within its cycles, BER at most twice that of the
                          double-precision model with an ideal ADC
``cal_sat_slice``         One slice stuck at full scale with calibration running,
                          ``CAL_SATURATED``, its own values and its neighbours'
                          trims held, the other slices carry on, lock kept
``cal_los``               Loss of signal with calibration running, no update
                          during it, updates resume after
``cal_sat_rail``          One slice with its gain corrected down by 4 % and 3 LSB
                          of offset toward zero, stuck at +127 and then at -128,
                          flagged in ``CAL_SATURATED`` from its raw code, its
                          values and its neighbours' trims held while the other
                          slices move, flag cleared after the release
``cal_override_freeze``   ``MANUAL`` slices, ``FREEZE``, ``ENABLE`` off and on
``mon_hist``              Histograms over several bin and position settings
                          against the testbench's own count of the early tap,
                          state timing, restart during a collection
``mon_snr``               SNR result against a double-precision sum of the same
                          samples, window count, window change within a window
``mon_counters``          The seven counters in slicer and MLSE mode with relocks
                          and LOS events against the testbench's own counts
``mon_snapshot``          Snapshots under traffic, snapshot with clear, clear in
                          the cycle of a relock or LOS event
``mon_saturation``        Counters deposited near their limit in the design and
                          the model, saturation, clear, ``rst_n``
``tb/unknown_test``       An unknown ``+TEST`` name (``no_such_test``) stops the lane
                          testbench with an error that names the test and a failed
                          result, never with a crash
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

In every loop test except ``octal/eight_lanes``, the scoreboard compares
every observation point, beat, register read and ``pi_code`` with the
bit-true model in every cycle while the sequencer runs, so these tests are
also closed-loop exactness tests. The eight-lane testbench has no bit-true
model. Every loop test and ``make acq-model`` start from the cold-start
settings of the datasheet, the same on every profile. At width 32 the loop
tests and the eight-lane test also program the search grid and gains for the
lane width, because the reset values suit width 224. The tests of the
sequencer on the ideal channel and on the design channel (``seq_timeouts``,
``seq_resets``, ``seq_limits``, ``cdr_limits``, ``throughput_relock`` and
the host half of ``relock_commit``) set their own preset, scale and margins,
because they test the sequencer's rules rather than an acquisition. They
publish that preset to index 0 and set ``SEQ_RANK.COUNT`` to 1, so the
sequencer uses it alone and no ranking precedes the search. ``bank_hold``
and ``preset_list`` publish four presets on the ideal channel that differ in
one tap, so a single read of that tap names the set in a bank.

Under host ownership in MLSE mode the loop tests bring the lane up as the
datasheet describes for the host-owned flow. The preset list keeps its reset
values, which the sequencer ranks and loads during acquisition. The shadow
bank holds the design for the 1+alphaD target at the alpha of the profile's
SNR point, and ``ADAPT_INIT`` holds its target scale and ``alpha`` (the
point's alpha times 256, rounded). The sequencer commits that set at MLSE
enable and initialises the level table from the same two values, and
``alpha`` stays there because the adaptation engine does not run. The slicer
scale and margin stay those of the cold start. ``host_relock`` keeps its own
1+0.5D shadow set, derived from the channel's design, and tests under
adaptation ownership start from the preset with ``alpha`` at 0.

Eight-state build
=================

The eight-state build (``MLSE_STATES`` 8) has its own two lane testbenches,
``build/lane8/sim`` at full width and ``build/lane8_32/sim`` at width 32, and
its own lists, ``dv/tests/tests_s8.list`` and ``dv/tests/tests_s8_w32.list``.
The results are named ``s8/<test>`` and ``s8w32/<test>``. The testbench sets
the model to eight states before the first cycle and stops if the two
disagree. Every test compares with the bit-true model in every cycle, as in
the four-state build. The host-loaded tests load the two-tap design of the
profile's eight-state point (``dv/tests/cases/snr_points_8.txt``), with its
taps, its 64-entry table through ``LEVEL_WIDE`` and its ``alpha`` and
``beta``. The slicer cannot decide that target, so their data checks run
only while the MLSE path is selected.

==========================  =========================================================
Test                        Content
==========================  =========================================================
``s8/bitexact_mlse_p*``     Two-tap design, adaptation frozen, MLSE path, every FFE
                            output, decision and beat against the model, BER against
                            the transmitter below 1e-5
``s8/throughput``           As ``throughput`` on the eight-state lane
``s8/latency_mlse``         Latency in MLSE mode, at most 64 cycles
``s8/path_switch``          MLSE enable and disable in mid-traffic, no symbol lost
``s8/ber_p0..p2``           Host-loaded BER at the eight-state point against the
                            eight-state double-precision model, ratio at most 1.5,
                            2x10^6 symbols
``s8/ber_loops_p0..p2``     Own-loop BER from the common cold-start setting, measured
                            after the loops settle, against the model's BER at its
                            point, ratio at most 1.5
``s8/acq_*``                Acquisition from the common setting, one run per profile
``s8w32/block_invariant``   20,000 vectors of the long profile 6 dB below its point
                            on a ``1 + D + 0.4375D^2`` design with the table held.
                            Every block against the full-length reduced-state run of
                            the model on the same FFE outputs, events counted by the
                            datasheet's definition, no block outside an event may
                            differ
``s8w32/mlse_viterbi``      The four-state test's full-length check on the eight-state
                            trellis
``s8w32/host_relock``       A relock under host ownership with a two-tap shadow set
``s8w32/reset_lane``,       Each reset alone in mid-traffic with an access in the
``reset_regs``,             first cycle after it
``reset_mlse``
``s8w32/precode_mlse``      Precoding with burst errors across a block boundary, a
                            vector boundary and at the last position of a block
``s8w32/regs_states``       ``MLSE_CTRL.STATES``, the ``BETA`` fields, ``LEVEL_WIDE``
                            and ``LEVEL_TABLE`` sharing entries 0 to 15, in both
                            builds (also run as ``w32/regs_states``)
``s8w32/regs_reset``,       Reset values and access rules of every register
``regs_access``
``s8w32/level_write``       Host writes and ``INIT`` of the 64-entry table
``s8w32/mlse_shift1``       As ``s8w32/mlse_viterbi`` with ``MLSE_CFG.SHIFT`` at 1, so
                            branch metrics of distant table entries reach 2047
``s8w32/beta_bounds``       Two host relocks under adaptation ownership, the first
                            with ``ADAPT_INIT.BETA`` at 127 and ``MU_TARGET`` at 0,
                            the second with ``ADAPT_INIT.BETA`` at -128.
                            ``ADAPT_TARGET.BETA`` must read 0 in slicer mode and the
                            lane must reach MLSE mode within 60,000 cycles of each
                            relock, against the model in every cycle. A lock after
                            either load is not required
==========================  =========================================================

The eight-state trellis also has a unit testbench, ``unit/mlse8``, against the
bit-true eight-state model and its full-length run (random, tied, saturated
and profile ``y``, every shift, enable and valid gaps, resets in flight), and
the model self-test ``model/mlse8`` checks the block invariant on the three
profiles and on random streams and the saturated case at 13 and 14 metric
bits.

RAM macro build
===============

Synthesis builds the RAM wrapper with ``DM_ASAP7_MACROS``, which places every
array of more than 4,096 bits on the ASAP7 register file macro
``fakeregfile_64x64``. The macro's Liberty and LEF define no read-during-write
behaviour, so no RAM user may rely on the word read from the address written
in the same cycle. The lane testbench at width 32 is therefore also built
with ``DM_ASAP7_MACROS`` and the macro model of ``dv/netlist``
(``build/lane32m/sim``). That model returns X for such a read, or random bits
in the two-state Verilator build. The tests of this build are listed in
``dv/tests/tests_w32m.list`` and reported as ``w32m/<test>``. They count no
coverage.

The tests of the macro build are listed below.

========================  =========================================================
Test                      Content
========================  =========================================================
``w32m/bitexact_p0``      ``bitexact_p0`` with the path select on the slicer, so the
                          delay line's output is compared with the model in every
                          cycle
``w32m/mon_hist_mlse``    ``mon_hist`` with ``+MLSE=1``, which moves the path select
                          to the MLSE before the first collection. Samples that
                          fall in one bin read that bin in the cycle it is
                          written, in MLSE mode
========================  =========================================================

Formal proofs
=============

``make formal`` runs SymbiYosys on one harness per property set in
``dv/formal``, and ``make ci`` runs it after elaboration. Each harness
instantiates one unit at a small size and assumes only what the interface
datasheet lets the environment of that unit do. Its reference state
(counters, sequence numbers carried as data, copies of the banks) lives in
the harness. Every proof is unbounded, by k-induction with the depth given or
by PDR. The target fails when a proof fails, is undecided or runs past
``FORMAL_TIMEOUT`` (600 s), and when a tool or a file is missing.

The rules also stand as concurrent assertions in the bound checkers of the
FFE, the sequencer, the output stream, the path select and the MLSE, which
every simulation of those units checks at full size. The MLSE checker holds
every group and stage to the table and ``MLSE_CFG`` of its vector and
asserts the spread bound on every stage of the first block. A checker bound
to every ACS stage compares each step whose input spread is within the bound
with exact metrics. The lanes at full width link the MLSE block as a
library, so the stage checker and the spread bound run only in the lanes at
width 32. Three parts are proved only: the window entries of ``ffe_swap``, the
drop count holding between drops, because the stream testbench deposits the
counter on purpose, and the y window of every MLSE stage.

The proofs are listed in the following table.

================  ========================================================  ====================  =========  ==================  ==============  ================================
Proof             Property                                                  Unit                  Size       Engine              Depth           Target
================  ========================================================  ====================  =========  ==================  ==============  ================================
``ffe_swap``      The window entries and multiples that reach the           ``dm_ffe``,           Width 32   smtbmc, yices       Unbounded,      ``make formal``
                  positions in a cycle come from one coefficient set, the   positions left out                                   k-induction 8
                  active bank after the vector boundary (a commit in cycle
                  ``t`` serves vector ``t + 2``). A commit copies exactly
                  the preset or the shadow bank whole, only on a request
                  or a pending commit, and a preset load wins and leaves
                  nothing pending, under either owner
``ffe_owner``     Shadow writes only by the owner and never by both         ``dm_ffe_coef``       Fixed      smtbmc, yices       Unbounded,      ``make formal``
                  sources. Owner changes only when accepted with no commit                                                       k-induction 4
                  pending. Host commits only under host ownership,
                  adaptation commits only under adaptation ownership with
                  the sequencer's permission and ``rst_n`` high. A preset
                  load cancels every pending and same-cycle commit and
                  flags the dropped adaptation commit
``seq_progress``  Every transient state is left within its bound, and       ``dm_seq``,           Width 32   smtbmc, yices       Unbounded,      ``make formal``
                  locked or a relock is reached within the acquisition      ``dm_seq_lock``                                      k-induction 3
                  bound of the table below, with every input free.
                  Adaptation is allowed only while disabled, in training,
                  in MLSE enable and in locked, and a shadow commit is
                  requested only under host ownership
``stream_order``  Written beats leave once each and in order, nothing is    ``dm_stream_out``     Width 2    abc pdr             Unbounded       ``make formal``
                  dropped within the sink contract, every drop is counted
                  once, and the gap bit is set exactly on the first beat
                  written after a drop, a start of writing or ``rst_n``
``path_select``   Every output vector is the input vector of the cycle      ``dm_path_select``    Width 2    abc pdr             Unbounded       ``make formal``
                  before, taken whole from the path its request named 61
                  cycles earlier, so a path change loses, repeats or
                  shifts no symbol
``mlse_modulo8``  Within the spread bound of the eight-state trellis (two   ``dm_mlse_acs``       8 states,  smtbmc, yices       Unbounded,      ``make formal``
                  largest branch metrics), the modulo compares give the                           14 bits                        combinational
                  decision, new metric and low-margin flag of every state
                  that exact metrics give, with the tie rule of the tree
``mlse_table``    Every stage of every block of a decided vector uses the   ``dm_mlse``,          Width 32,  smtbmc, yices       Unbounded,      ``make formal``
                  level table of the cycle the vector was taken, the y of   stubs for metrics,    8 states                       k-induction 4
                  its own window positions and the ``MLSE_CFG`` that        ACS and traceback
                  applies to the vector, so a table change during a
                  vector is never mixed into it
================  ========================================================  ====================  =========  ==================  ==============  ================================

The harnesses make the following assumptions of their environment.

================  ===============================================================================
Proof             Assumption
================  ===============================================================================
All               Both resets are low in the first cycle
``ffe_swap``      None beyond the resets. Sample ``p`` of a vector is ``1 + p + 32 k``, where
                  ``k`` counts vectors modulo 3, so a window entry names its vector and position
``ffe_owner``     Host strobes come from APB access phases, which never fall in two consecutive
                  cycles, and one access names one register. The sequencer requests a shadow
                  commit only under host ownership
``seq_progress``  The settings other than ``AUTO`` are held. Every window count of ``SEQ_TIME``
                  and ``SEQ_LIMIT`` and ``BINS`` is at most 3, and ``WIN_LOG2`` is at most 5
``stream_order``  The data of a beat is its sequence number, which is sound because data never
                  steers the unit
``path_select``   None beyond the reset
``mlse_modulo8``  The unit is combinational and has no reset. Every path metric is an exact
                  metric modulo ``2**14``, and the exact metrics lie within ``2 * 2047`` of the
                  lowest one
``mlse_table``    None beyond the reset. The branch metrics, the ACS steps and the traceback
                  are replaced by stubs, which is sound because no table, y or setting on the
                  stage inputs depends on them
================  ===============================================================================

The sequencer bounds are given in the following table, with a window of
``W = 2**max(4, WIN_LOG2)`` cycles and counts of 0 taken as 1. The
acquisition bound is counted from the first cycle of frequency search and
is the sum of the four state bounds.

=================  ====================================
State              Cycles at most
=================  ====================================
Frequency search   ``BINS * DWELL * W``
Phase lock         ``PHASE_TIMEOUT * W``
FFE training       ``TRAIN * W``
MLSE enable        ``64 + MLSE * W``
=================  ====================================

The run times of ``make formal`` with its default of two proofs at a time
are given in the following table. They were taken on a build machine shared
with other jobs.

================  ==========
Proof             Time (s)
================  ==========
``ffe_swap``      53
``ffe_owner``     4
``seq_progress``  2
``stream_order``  22
``path_select``   22
Whole target      55
================  ==========

The two MLSE proofs were run later on the same machine under a heavier load.
``mlse_table`` passed in 43 s. ``mlse_modulo8`` ran past ``FORMAL_TIMEOUT``
with both solver runs still open, so ``make formal`` fails on it. A run of
the harness that asserted a single pair compare of one state passed within
seconds, while runs with two pair compares did not finish within a minute.

Coverage
========

Line and branch coverage of the RTL is collected from the unit tests and
the width-32 lane tests, and ``make coverage`` reports it by unit after
``make test``. The bound checkers in ``rtl/checkers`` are not counted. Every
unit and the total must reach 90% of the line points and 90% of the branch
points. A point that cannot be reached at width 32 is left out in
``dv/coverage/exclusions.txt`` with its reason.

Verilator 5.052 counts a line point for every block of statements and for
every arm of an ``if`` with an ``else`` and of a ``case``. It counts a branch
point for both arms of an ``if`` without an ``else`` and of every ``?:``. The
branch figure is taken over the branch points together with the line points
of the ``if`` and ``case`` arms, so every arm of every decision is counted
once.

Cover points
------------

Every cover point below is a ``cover property`` in the bound checker of its
unit, and ``make coverage`` fails unless each one was hit in at least one
run. The points of one build exist only in the runs of that build, and the
merged counts of both builds are reported. The best end state and the branch
metrics are sampled in block 0 and taken with the vector to its output cycle.
Only the merge half of an overlap-deficit event is seen in the lane, because
the other half needs the full-length run of the model.

==============================  ==========  ==============================================================
Cover point                     Checker     Case
==============================  ==========  ==============================================================
``c_seq_disabled``              seq         Sequencer in ``DISABLED``
``c_seq_wait_signal``           seq         Sequencer in ``WAIT_SIGNAL``
``c_seq_freq_search``           seq         Sequencer in ``FREQ_SEARCH``
``c_seq_phase_lock``            seq         Sequencer in ``PHASE_LOCK``
``c_seq_train``                 seq         Sequencer in ``TRAIN``
``c_seq_mlse_enable``           seq         Sequencer in ``MLSE_ENABLE``
``c_seq_locked``                seq         Sequencer in ``LOCKED``
``c_seq_relock_los``            seq         Relock on loss of signal
``c_seq_relock_search``         seq         Relock after the last frequency bin failed
``c_seq_relock_timeout``        seq         Relock on a time-out of a transient state
``c_seq_relock_lol``            seq         Relock on loss of lock
``c_seq_relock_host``           seq         Relock by ``SEQ_CMD.RELOCK``
``c_ffe_commit_preset``         ffe         Preset load by a relock, at a vector boundary under traffic
``c_ffe_commit_seq``            ffe         Sequencer commit of the shadow bank under traffic
``c_ffe_commit_host``           ffe         Host commit under traffic
``c_ffe_commit_adapt``          ffe         Adaptation commit under traffic
``c_ffe_commit_meets_relock``   ffe         Host or adaptation commit requested or pending as a relock starts
``c_ffe_publish``               ffe         Preset publish
``c_regs_commit_refused_hold``  regs        Host commit refused while the sequencer holds the bank
``c_regs_level_wide_write``     regs        ``LEVEL_WIDE`` write to entries 16 to 63 of the eight-state build
``c_regs_level_wide_absent``    regs        ``LEVEL_WIDE`` write to entries 16 to 63 of the four-state build
``c_seq_locked_preset0``        seq         Lock reached with preset 0 in use
``c_seq_locked_preset1``        seq         Lock reached with preset 1 in use
``c_seq_locked_preset2``        seq         Lock reached with preset 2 in use
``c_seq_locked_preset3``        seq         Lock reached with preset 3 in use
``c_seq_early_fail``            seq         Search bin ended early by ``SEQ_EARLY.THRESH``
``c_stream_fifo_full``          stream      Output FIFO full
``c_stream_drop_gap``           stream      Beat dropped, then the next written beat carries the gap bit
``c_stream_drain``              stream      Beat delivered after the output enable was cleared
``c_path_to_mlse``              decoder     Late tap switches from slicer to MLSE decisions
``c_path_to_slicer``            decoder     Late tap switches from MLSE to slicer decisions
``c_prbs_lock``                 decoder     PRBS31 checker locks
``c_prbs_unlock``               decoder     PRBS31 checker unlocks
``c_los_assert``                ingress     Loss of signal asserted
``c_los_deassert``              ingress     Loss of signal released
``c_code_wrap_up``              cdr         Phase code wraps from 127 to 0 on a forward step
``c_code_wrap_down``            cdr         Phase code wraps from 0 to 127 on a backward step
``c_mlse_metric_wrap``          mlse        Path metric of block 0 wraps while the MLSE decides
``c_mlse8_survivor_0``          mlse        Best end state 0 of block 0 while the MLSE decides, eight-state build
``c_mlse8_survivor_1``          mlse        Best end state 1, as above
``c_mlse8_survivor_2``          mlse        Best end state 2, as above
``c_mlse8_survivor_3``          mlse        Best end state 3, as above
``c_mlse8_survivor_4``          mlse        Best end state 4, as above
``c_mlse8_survivor_5``          mlse        Best end state 5, as above
``c_mlse8_survivor_6``          mlse        Best end state 6, as above
``c_mlse8_survivor_7``          mlse        Best end state 7, as above
``c_mlse8_bm_saturated``        mlse        Branch metric of the first stage of block 0 at 2047 while the MLSE decides, eight-state build
``c_mlse8_overlap_deficit``     mlse        Merge event counted in ``MLSE_MERGES``, eight-state build
``c_adapt_beta_max``            adapt       ``BA`` at 32,767 in MLSE mode, eight-state build
``c_adapt_beta_min``            adapt       ``BA`` at -32,768 in MLSE mode, eight-state build
``c_write_over_update``         level       Level-table write to the entry of a learning update
``c_tical_saturated``           tical       Calibration with a saturated slice
``c_monitor_saturation``        monitor     Monitor counter at its limit
``c_rst_n_alone``               cdr         ``rst_n`` asserted alone under traffic
``c_presetn_alone``             cdr         ``presetn`` asserted alone under traffic
``c_tx_underflow``              tx stream   Underflow counted after the stream started
``c_tx_gap_before_start``       tx stream   Data-mode slot without a beat before the stream started
``c_tx_source_switch``          tx stream   Applied source changed while the lane runs
``c_tx_commit``                 tx commit   Commit of a shadow bank accepted
``c_tx_commit_at_reset``        tx commit   Commit pending in a cycle with ``rst_n`` low
==============================  ==========  ==============================================================

Netlist checks
==============

Three checks run on netlists of the flow's synthesis step, outside CI. They
are listed in the following table.

==================  ==========================================================
Target              Content
==================  ==========================================================
``netlist-test``    The lane at width 32, synthesized with ``syn/config.mk``,
                    runs ``bitexact_p0`` in the lane testbench built with
                    ``DM_NETLIST``. The testbench compares the stream beats,
                    every APB read, ``pi_code``, ``skew_trim`` and ``irq``
                    with the bit-true model in every cycle, since the internal
                    observation points do not exist in the netlist. The
                    simulation has zero delay. With ``MLSE_STATES=8`` the
                    eight-state lane is synthesized and runs
                    ``bitexact_mlse_p0`` in the testbench built for eight
                    states, which then takes the MLSE vector count from the
                    ``MLSE_VECTORS`` register alone
``xcheck``          Every unit of the layout list at its layout width, and
                    the adaptation engine and the calibration whole at width
                    32, as a netlist in Icarus with the PDK cell models and no
                    initial value. The resets are held low for 16 cycles with every
                    input at a seeded random value, and the control outputs
                    named in ``dv/xcheck/controls.txt`` must carry no X or Z
                    bit in any of the 2,000 cycles after the release, with
                    inputs redrawn every cycle and about every 32 cycles
``xcheck-lane``     The same check on the lane at width 32 over 200 cycles
                    after the release with inputs redrawn every cycle, in the
                    build that ``MLSE_STATES`` selects
==================  ==========================================================

Transmit lane tests
===================

The transmit testbench runs ``dm_tx_lane`` beside the bit-true transmit model
in lockstep. Both take the same inputs in every cycle, and the testbench
compares ``s_axis_tready``, every ``dac_code`` position, ``pready`` and
``irq`` in every cycle. ``prdata`` and ``pslverr`` are compared outside an
access phase and in every access phase that completes. A cycle watchdog ends
every test (100,000 cycles unless the test list sets ``+TIMEOUT``). The
stream source holds a beat until it is taken and drops ``tvalid`` only after
a taken beat, and idle APB cycles carry random address, data and strobes.

Widths
------

The tests that measure a target run on the lane at width 224
(``dv/tests/tx_tests.list``). The rest check function and run at width 32
(``dv/tests/tx_tests_w32.list``). ``make test`` runs both lists and reports
them as ``tx/<test>`` and ``tx32/<test>``.

Functional tests
----------------

The width-32 tests that rely on the lockstep comparison are listed below.
All but ``tx_cursor`` and ``tx_pending_strobes`` also access random
registers in mid-traffic, with random byte strobes and random low address
bits, including unmapped words, read-only words and refused field values.

======================  ==============================================================
Test                    Content
======================  ==============================================================
``tx_stream``           Stream source with random ``tvalid``, precoding switched by
                        ``UPDATE.APPLY``, FFE and table commits in mid-traffic
``tx_prbs``             PRBS31 source, new seeds, switches to the pattern and back,
                        so the generator is reloaded, stop and start
``tx_pattern``          Pattern source, both pattern words written in mid-traffic
                        with random strobes
``tx_cursor``           Every cursor position with random taps, then a saturating
                        set, each committed in mid-traffic and read back
``tx_commit``           A second commit and a shadow write refused while a bank is
                        pending, the other bank open, a two-bank commit refused
                        whole, a commit without strobe, a commit of a stopped
                        lane, then random commits
``tx_regs``             Reset value of every mapped word, every word written three
                        times with random data and strobes, unmapped reads and
                        writes, read-only writes, source 3 and seed 0 refused, W1C
                        with and without strobe, ``irq`` from ``FFE_DONE``. Field
                        widths, sign extension and single-byte writes are also
                        checked against the datasheet
``tx_underflow``        ``tvalid`` low before the first beat is no underflow after
                        a switch into data mode, a stop and an ``rst_n`` pulse,
                        gaps after it are, counter clear, ``IRQ_STATUS.UNDERFLOW``,
                        ``STATUS.STARTED`` kept by an ``UPDATE.APPLY`` that leaves
                        the source at 0
``tx_source``           Source and precoding changed every few cycles under random
                        ``tvalid``
``tx_enable``           ``CTRL.LANE_EN`` cleared and set again after 0 to 20 cycles
``tx_reset_lane``       ``rst_n`` alone for 4 to 10 cycles in mid-traffic, a commit
                        in the cycle before it falls, a commit refused while it is
                        low, an APB access whose set-up or access phase falls in
                        the first cycle after it
``tx_reset_regs``       ``presetn`` alone for 4 to 10 cycles in mid-traffic, an APB
                        access whose set-up or access phase falls in the first
                        cycle after it
``tx_mixed``            All of the above actions drawn at random over 1,500 actions
``tx_pending_strobes``  A pending bank's shadow registers written with every strobe
                        pattern, where a write without strobes completes without
                        error and any strobe is refused, and commit writes
                        without the command strobe
======================  ==============================================================

Checks without the model
------------------------

Five more width-32 tests work out the expected DAC vectors and register
values from the datasheet in the testbench, so that a reading shared by the
model and the lane is checked as well. The lockstep comparison runs in them
too.

``tx_source_codes`` checks the encoder without the model. With the reset FFE
set and the identity table a level index ``p`` leaves as code
``16 (2p - 3)``, so the testbench works out every DAC vector of a running
period from the accepted beats, from its own serial PRBS31 generator loaded
from ``PRBS_SEED`` and from the pattern, with precoding off and on. It runs
every source in both precoding modes, and PRBS31 once more from the reset
seed.

``tx_ffe_codes`` checks the FFE and the predistortion the same way. Each
running period uses a random set at a random cursor, a saturating set in one
period of four, and the identity table, a table near the identity or a table
of random breakpoints. The testbench filters the levels with the sums,
rounding and saturation of the datasheet and maps ``y`` through the table.
Symbols before the period count as level 0, and the last vector of the period
is left out because its window reaches into a slot that the stop discarded.

``tx_apply_timing`` checks that a ``PATTERN_LO`` write and an
``UPDATE.APPLY`` in cycle ``t`` reach the vector of cycle ``t + 15`` and not
that of ``t + 14``. The applied changes are precoding on, whose carry into
the first precoded vector is the last symbol sent without it, and a switch
to the stream with ``tvalid`` high, whose first vector is the beat taken in
``t + 1``, and a switch to PRBS31, whose first vector starts from
``PRBS_SEED``.

``tx_commit_timing`` checks the commit timing of the datasheet without the
model. The pattern source repeats one vector, so each bank state shows one
known DAC vector. For each bank it reads ``COMMIT_STATUS`` in the last
pending cycle, the active bank and ``IRQ_STATUS`` after the copy, and checks
that the vector of cycle ``t + 14`` uses the old bank and that of ``t + 15``
the new one. It then lets ``rst_n`` fall in cycle ``t + 3`` of a pending
commit, and checks that the copy and the status bit are made in that cycle
and that the vectors after the reset use the new bank.

``tx_underflow_timing`` checks the underflow count the same way, with a
single slot ``v`` without a beat each time. ``UNDERFLOWS`` must still read
the old count in ``v + 1`` and the new one in ``v + 2``, also with ``rst_n``
low from ``v + 1``. A counter clear and a W1C of ``IRQ_STATUS.UNDERFLOW`` in
``v + 1`` must leave the new event, and ``presetn`` low from ``v + 1`` must
leave both at 0.

Measured targets
----------------

The full-width tests measure the transmit targets of the requirements and
print one ``FIGURE`` line per figure. They are listed below.

====================  ============================================================
Test                  Content
====================  ============================================================
``tx_throughput``     3,000 cycles with ``tvalid`` always high, FFE and table
                      commits, source and precoding changes and register writes.
                      Every cycle must show a DAC vector that is not squelched
                      and equals the model's. Target 224 symbols per cycle
``tx_latency``        Cycles from each accepted beat to the first DAC vector
                      equal to its codes, worked out in the testbench from the
                      reset FFE set and the identity table (code ``16 l`` for
                      level ``l``). Target at most 16 cycles
``tx_dac_linearity``  PRBS31 through the DAC model's static transfer, once with
                      the identity table and once with the table that the DAC
                      model fits. Targets 0.5 LSB RMS and 1 LSB peak deviation
                      and an RLM of at least 0.98, all with the fitted table
====================  ============================================================

``tx_dac_linearity`` takes the DAC model's default figures from the test
list. Each table runs twice for 1,000 cycles. The first run uses an FFE set
with a pre-cursor and two post-cursor taps (cursor 1, taps -16, 200, -32 and
16), so that ``y`` reaches 396, and the second a single main tap of 254,
which gives the four levels at ``y`` of -381, -127, +127 and +381. Both runs
keep every target ``y/4`` within the static output of codes -128 and 127,
because no table can reach a target beyond it, and the test fails if one is
outside. The deviation of a position is the static DAC output of its code
minus ``y/4``, where ``y`` is the model's FFE output of that position, and
the RMS and peak are taken over every position of both runs. The random
per-code error of the DAC model is left out.

The ratio level mismatch is taken from the run with the single tap. With
``V0`` to ``V3`` the mean DAC outputs of the four levels, lowest first, and
``S`` the smallest of ``V1 - V0``, ``V2 - V1`` and ``V3 - V2``, it is::

    RLM = 3 S / (V3 - V0)

An ideal DAC gives 1.

Results
-------

The figures below were measured by ``make test`` (runs ``tx/tx_throughput``
and ``tx/tx_latency`` at their listed seeds).

============================  ==========  ========
Figure                        Target      Measured
============================  ==========  ========
Throughput (symbols/cycle)    224         224.000
Latency (cycles)              <= 16       14
============================  ==========  ========

The latency was 14 cycles for each of the 430 beats. The DAC figures below
were measured by ``make test`` (run ``tx/tx_dac_linearity`` at its listed
seed).

============================  ==========  ============  ==============
Figure                        Target      Fitted table  Identity table
============================  ==========  ============  ==============
Deviation RMS (LSB)           <= 0.5      0.247         6.154
Deviation peak (LSB)          <= 1        0.721         12.742
RLM                           >= 0.98     0.9969        0.9263
============================  ==========  ============  ==============

Planned tests
=============

No case waits for a test. R13, the progress of the sequencer within its
bound, is proved by ``seq_progress`` of ``make formal``.
