===============================
Domaso-DSP Lanes: Design Review
===============================

.. sectnum::

Scope
=====

The lane design was reviewed twice against the requirements before the RTL
was written. Concrete cases were worked through the design, and only faults
that a case could show were recorded. Each finding below was checked, and
the design was changed as stated. The last column names the test or run that
covers the finding.

First review
============

The first review looked at ordinary operation, limits and mode changes, and
the budgets. Its findings are listed in the following table.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
R1    A Mueller-Muller detector on ``y`` with plain decisions     High      Detector on target levels ``L(a[n] + alpha a[n-1])``,       ``host_relock`` (locked at a 1+0.5D target), ``drift``,
      reads about ``L alpha`` at the 1+alphaD target, so the                unbiased at the target                                      ``ber_loops_p0..p2``
      phase walks after every MLSE enable
R2    With only the delay-matched late tap the CDR loop delay     High      Early tap during acquisition and training, late tap after   ``acq_*`` at 0, +-21, +-63, +-100, +-147 and +-150 ppm from
      is about 53 cycles, pull-in ends near 21 ppm and a                    MLSE enable, stepped frequency search by integrator preset  a random phase, each within 60,000 cycles
      +130 ppm start settles on a false lock
R3    A modulo-128 phase step of 64 or more is ambiguous and      High      ``MAX_STEP`` at most 63, update interval sized so the       ``pi_wrap``, ``cdr_wrap`` with the ``pi_code`` step monitor,
      slips one UI per update at 150 ppm                                    needed step stays well below it                             and the step assertion of the clock recovery checker
R4    Two ACS steps per cycle do not fit, one per cycle breaks    High      Chain registers placed by delay, branch metrics one stage   ACS step unit test ``acs``, ``make synth-acs``,
      the 64-cycle latency, and the budget missed alignment and             ahead, pointer-jumping traceback, 0 or 1 cycle alignment,   ``make synth-mlse``, and ``latency_mlse``, which measures
      a serial traceback                                                    block length 16 as the fallback                             the latency in MLSE mode
R5    A warm-up merge check does not prove a block equals the     Medium    Overlap-deficit events defined exactly in the model, merge  ``mlse_viterbi`` (blocks against a full-length run, events
      full-length Viterbi run                                               failures counted in hardware                                counted) and the ``mlse`` unit test
R6    A level-table snapshot swapped at a vector boundary mixes   Medium    Table latched per vector and carried with it                ``level_write`` and the ``mlse`` unit test (table changed
      two tables inside one block                                                                                                           every cycle)
R7    Relative calibration estimates let a common trim and gain   Medium    Common mode removed on every update, updates paused during  ``tical`` unit test (trim and gain means over a long run),
      random-walk into their limits                                         LOS, saturated slice holds its estimates                    ``cal_conv_p0..p2``, ``cal_los``
R8    An adaptation commit that loses to a relock's preset load   High      Sources exclusive by ownership, preset load cancels every   ``ffe`` unit test and ``relock_commit``, commits at offsets
      overwrites the preset one cycle later                                 pending and same-cycle commit                               -2 to +2 around a relock under each ownership
R9    A relock in the middle of a host preset update loads a      High      Preset written through a staging bank and published in one  ``ffe`` unit test, ``ownership`` and ``relock_publish``
      mixed set                                                             step                                                        (relock at every write index of a preset update)
R10   The FIFO never drains while the output is enabled, so       High      Sink contract of ``OUT_FIFO_DEPTH`` stall cycles per        ``stream`` unit test, ``backpressure_in``,
      isolated stalls fill it for good, and the gap bit landed              output enable, gap on the first beat written after a        ``backpressure_out``
      on the wrong beat                                                     drop, drops counted, occupancy readable
R11   Clearing the output enable or ``presetn`` while a beat      Medium    Disable holds ``tvalid`` until the FIFO drains, ``rst_n``   ``stream`` unit test, ``disable_drain``, ``reset_lane``,
      waits withdraws ``tvalid`` and leaves stale beats                     empties the FIFO and gap-marks the next beat                ``reset_regs``
R12   Adaptation accumulators loaded only at relock are stale     Medium    Reload after every non-adaptation commit, at hand-over and  The FFE checker asserts the reload pulse, and ``drift``,
      after a host commit, a hand-over or a cold start                      at the end of ``rst_n``, and owner change refused while a   ``host_relock`` and ``acq_*`` run the engine from its
                                                                            commit is pending                                           reloads
R13   A timeout in every sequencer state would relock a healthy   Medium    Timeouts in transient states only                           ``seq_timeouts`` (every cause), the bound assertions of the
      or disabled lane                                                                                                                  sequencer checker, locked runs without relock in
                                                                                                                                        ``ber_loops_p0..p2`` and ``drift``, and the unbounded proof
                                                                                                                                        ``seq_progress`` of ``make formal`` at small settings
R14   The area budget left out the MLSE storage, the delay line   Medium    Budget lines added, delay line in a 1R1W RAM, low-margin    ``make synth`` reports area by unit
      and the branch-metric squares                                         bits only in the decided region
====  ==========================================================  ========  ==========================================================  ============================================================

Second review
=============

The second review compared the design with the requirements on paper,
without simulation. Its cases are listed below with the outcome of checking
each one.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
S1    With only the main tap held, the free taps interpolate a    High      The first precursor tap is held too, so a phase shift       ``drift``: adaptation and a detector offset for ten time
      0.1 UI phase shift back, the error and the detector read              leaves an error that the taps cannot absorb                 constants, phase, held taps and BER within bounds
      zero, and phase and taps drift together
S2    A host-owned lane trained at alpha 0.5 relocks with the     High      A relock loads the slicer-mode preset under either          ``host_relock``, which also needed the detector hold through
      MLSE coefficients in slicer mode, fails training and                  ownership, and the sequencer re-commits the host's shadow   MLSE enable
      loops forever                                                         bank at MLSE enable
S3    With precoding on, the symbol after a wrong one is also     Medium    With precoding on, flag ``n`` is the AND of detected flags  ``precode_burst``
      wrong but is flagged reliable                                         ``n`` and ``n-1``, carried across vectors
S4    A saturated slice drives the skew trims of its neighbours   Medium    Neighbours' skew estimates held, saturated slice left out   ``tical`` unit test (saturated slice, neighbours' trims and
      to their limits and moves its own held gain                           of the all-slice mean, common mode removed over updating    own gain held) and ``cal_sat_slice`` (lock kept)
                                                                            slices only
S5    Re-enabling the output before the FIFO drains drops a beat  Medium    Writing starts only with the FIFO empty, and the first      ``stream`` unit test, ``reenable``
      within the contract and hides a gap                                   beat written after every start carries the gap bit
====  ==========================================================  ========  ==========================================================  ============================================================

Code review of the complete lane
================================

A code review of the complete lane compared the RTL, the models and the
testbenches with the requirements. Its findings are listed in the following
table, with the tests and runs that cover each one.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
C1    The four-state MLSE never uses its trellis memory. Every    High      Reference FFE and Viterbi on 1+alphaD with alpha picked     ``ber_p0..p2`` and ``ber_loops_p0..p2`` at the new SNR
      BER test designs the FFE for a full-response target,                  per profile, lane host-loaded and self-adapted on that      points, model alpha beside the lane's settled alpha. The
      ``ADAPT_INIT.ALPHA`` and ``LEVEL_INIT.ALPHA`` reset to 0,             target, alpha adaptation fixed and on by default            self-adapted long profile misses the target in substance
      and the double-precision model is built the same way, so                                                                          (known issue)
      the BER target is met against a nearly memoryless
      reference. On the long profile a partial-response target
      takes away much of the FFE's noise enhancement.
C2    With ``SLICER_CFG.MARGIN`` at its reset value of 16 on the  High      The lock test also counts a position whose ``y`` lies more  ``false_lock_p0..p2`` (reset margin, +-150 ppm),
      short profile (scale 125), a lane locked while it slipped             than 5/8 of the level scale from the target of its          ``slip_freq`` (offset step after lock), ``slip_jump``
      several codes per cycle. The slip sits in the frequency               decisions, with the slicer scale on the early tap and       (half-UI jump detected and relocked, one-UI jump seen by the
      integrator, so the drift sum of ``P`` stays small, and few            ``L`` and ``alpha`` on the late tap, so it no longer rests  PRBS31 checker only), ``acq_at_*``, ``host_relock``, and
      flags are 0 at that margin                                            on the host's margins. A phase jump of exactly one UI       ``make acq-model`` at the reset margin
                                                                            needs no change, because it leaves every sample and
                                                                            decision of the eye as it was and only drops one symbol.
                                                                            The lane cannot see it without knowing the data, and the
                                                                            PRBS31 error count or the framing above the lane shows it.
C3    Every lane of the eight-lane test locked in the first bin   Medium    The search is kept. The model sweep of ``make acq-model``   ``make acq-model`` (220 runs per profile, uniform phase and
      at 8,624 cycles, and a failed search costs 22,528 cycles,             at full width and at the reset values locks every run       offset, both ends), ``acq_at_short_m27``,
      so the lock time of the later bins and of a second search             within 43,552 cycles (median 16,927). The long profile's    ``acq_at_long_p148``, ``acq_at_jittery_p150``
      was never shown against the limit                                     BER after lock misses under adaptation ownership (known
                                                                            issue)
C4    Clock recovery met 2.08 ns with only +6 ps on its           High      Update spread over two edges. The update edge registers     ``make synth-unit-cdr`` (+523 ps, was +6), ``make
      phase-step path before placement, and ``make synth`` timed            ``P``, ``I``, both rail steps and ``P + N I`` with its      synth-unit-tical`` (+406 ps), ``make boundary`` (53
      every unit alone, so a path through logic on both sides of            clamp bounds, and the write edge adds ``N F`` one cycle     exceptions, run by ``make elab``), ``make boundary-timing``
      a unit boundary was never timed. The ``P`` output of clock            later. ``P`` and its valid flag leave from flops, and       (worst +399 ps through the exceptions, and the late-tap
      recovery toward the lock test arrived at 1,309 ps.                    ``UPDATE_LOG2`` and ``MAX_STEP`` are taken one cycle        select is no longer one). ``acq_*`` at -150 ppm and +147 or
                                                                            ahead. The model and the datasheet carry the extra cycle.   +150 ppm on the three profiles, ``cdr_wrap``, ``pi_wrap``,
                                                                            ``make boundary`` lists every unit output that feeds        ``drift``, ``los_relock``, ``host_relock``,
                                                                            another unit and no flip-flop drives, and fails on one      ``seq_timeouts``, and ``throughput_relock`` and
                                                                            missing from its list of exceptions. ``make                 ``ber_loops_p0`` at full width, with ``pi_code`` against the
                                                                            boundary-timing`` times every path through those            model in every cycle. ``make acq-model``, all 660 runs
                                                                            exceptions on the lane at width 32. The sequencer's         locked within 43,552 cycles.
                                                                            late-tap select, which reached the clock recovery tap mux
                                                                            with +153 ps, now leaves a flop loaded from the next
                                                                            state.
C5    ``CAL_SAT.LEVEL`` was compared with corrected samples. A    Medium    The ingress flags positions 0 to 31 whose code before       ``cal_sat_rail`` at width 32 (that slice at +127 and at
      slice with its gain corrected down by 4 % and 3 LSB of                correction is at a rail and passes the flags with the       -128, flagged, held and its neighbours' trims held, fails
      offset, stuck at +127, reads 119 and was never flagged at             corrected vector. A flagged term is a hit whatever the      without the change), ``tical`` unit test (level out of
      the default level of 120.                                             level.                                                      reach, both rails), ``cal_sat_slice``, ``cal_los``,
                                                                                                                                        ``cal_override_freeze``.
C6    The monitor's known-symbol error counters have no source    Low       Counters, inputs and registers removed (0xA50 and 0xA54     ``monitor`` unit test, model self-test ``bt``, and at width
      in the lane (``known_valid`` tied low)                                reserved), the PRBS31 checker counts errors on the          32 ``mon_counters``, ``mon_snapshot``, ``mon_saturation``,
                                                                            selected path                                               ``regs_reset``, ``regs_access``
====  ==========================================================  ========  ==========================================================  ============================================================

Review of the own loops
=======================

The redesign of the loops for a cold start was reviewed against the
requirements. Its cases are listed below, with the tests and runs that cover
each one.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
O1    Alpha adapted on slicer decisions closes the slicer's eye   High      Alpha is held at 0 while the slicer path is selected,       The adaptation checker's assertion that the alpha
      once it passes 1/3, so the decisions that drive it go                 under either ownership, and adapts only on MLSE decisions   accumulator is 0 in slicer mode, in every lane test, and
      wrong and alpha stalls short of its rest point                        after MLSE enable, with the acquisition gear                ``host_relock`` (``ADAPT_TARGET.ALPHA`` read 0 after a
                                                                                                                                        relock into slicer mode), ``alpha_adapt`` and ``drift`` at
                                                                                                                                        width 32 from the cold-start settings
O2    Under host ownership, alpha and the target scale adapted    High      Under host ownership ``L`` is loaded from                   ``host_relock`` at width 32 from the cold-start settings
      or tracked in training mismatch the host's set at MLSE                ``ADAPT_INIT.SCALE`` with the sequencer's shadow commit     with the scale tracker on (1+0.5D set at
      enable, so the lock test judges the committed set on the              request at MLSE enable, ``alpha`` starts from               ``ADAPT_INIT.ALPHA`` 128 and two thirds of the design scale,
      wrong levels                                                          ``ADAPT_INIT.ALPHA``, and the level table is initialised    locked before and after a relock, ``ADAPT_TARGET.ALPHA``
                                                                            once the committed set reaches the FFE output, 11 cycles    read 128 after each lock)
                                                                            later
O3    One common alpha bound or bias fits one profile at most,    High      An ``alpha`` dither on the rate of low-margin MLSE          ``drift_dither`` at width 32 (dither on)
      because the gap between the minimum-MSE and the minimum-              decisions, which has its minimum close to the BER minimum
      BER alpha differs between channels                                    on every profile (``ADAPT_CTRL.DITHER``, 0 at reset).
                                                                            ``make alpha-model`` shows gaps of +0.06, +0.28 and +0.13
                                                                            on the three profiles, so the model does not show equal
                                                                            gaps
====  ==========================================================  ========  ==========================================================  ============================================================

Second review of the own loops
==============================

The redesign that adds the preset list, the preset ranking with early fail
and the clock recovery detector on the learned levels, and the eight-state
MLSE build, were reviewed on the same terms. The findings are listed in the
following table.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
D1    Cold start on the long profile at 0 ppm. The phase does     High      The sequencer steps the phase code by a fixed amount at     ``make acq-model`` (0 ppm, small offsets and both ends of
      not turn during a ranking window, so every preset is                  every update edge of a ranking slot, so each preset is      the range), whose misses the README lists,
      scored at one random phase, a neighbouring preset ranks               scored over the whole UI. A bin of the search ends early    ``w32/preset_list`` (early fail), ``w32/slip_freq`` (a
      first and fails its whole search, and the lock needs the              once its window count passes ``SEQ_EARLY.THRESH``, and a    relock), ``acq_rank_fail`` (a known issue: in the lane
      ranking plus 22,528 plus 43,552 cycles, above 60,000. A               relock tries the last preset that locked first              test the first-ranked preset locks)
      relock repeats it
D2    A lane under host ownership relocks. The host commits its   Medium    The sequencer holds the active bank from the acquisition    ``w32/bank_hold`` (a host commit in every acquisition state
      1+0.625D set during the preset search, the slicer cannot              start to MLSE enable under either ownership. A host         and in the cycle of a preset load, under both ownerships,
      decide it, every remaining bin fails, and a host that                 commit in that window is refused with ``PSLVERR``,          with the response and the active bank checked)
      commits once per search keeps the lane from locking                   ``STATUS.SEQ_BANK`` shows the window, and the host's set
                                                                            reaches the active bank through the sequencer's commit at
                                                                            MLSE enable
D3    Eight-state trellis. A state reaches four of the eight      High      The eight-state build keeps 14-bit metrics, so 3 BMmax      ``model/mlse8`` (a saturated case whose candidates differ by
      states in one step, so the spread of the path metrics                 stays below 2**13 and every modulo compare is exact         3 BMmax fails at 13 bits and equals the full-length run at
      reaches 2 BMmax and two candidates can differ by 3 BMmax =                                                                        14), ``unit/mlse8`` (the same case through the RTL against
      6,141. At the four-state width of 13 bits the sign of that                                                                        the full-length run)
      difference flips, the ACS keeps the worse survivor, and
      the bit-true model wraps the same way, so exactness tests
      still pass
D4    Eight-state build on the long profile. Sign-sign LMS on     Medium    The double-precision model gives the gap per profile        ``make snr-points-8`` (the gap per profile),
      beta settles at its minimum-MSE point, away from the                  (0.077 on the long profile at 11 % more BER, below 0.015    ``s8/ber_loops_p0`` to ``p2`` (own-loop BER, misses listed
      minimum-BER point of the model, and the alpha dither tunes            on the others). Beta follows the error correlation two      in the README), ``build/model/run_loops --states 8`` with
      against a biased beta                                                 symbols apart beside alpha, and with the dither on, alpha   the dither on and off
                                                                            and beta are dithered in turn. The dither stays off at
                                                                            reset, as in the four-state build
D5    A slower eight-state ACS step lengthens the chain by a few  Medium    The eight-state chain fits the four-state pipeline (two     ``latency_mlse`` and ``s8/latency_mlse`` (63 cycles on both
      cycles, the late-tap delay grows from 53 to about 57                  steps of 1,019 ps per 2,080 ps cycle), so both builds have  builds), ``make jitter-model`` and ``make jitter-model
      cycles, and gains set for 1 dB of peaking at 53 cycles                the same MLSE latency, the same late-tap delay and one set  JITTER_STATES=8``
      give about 1.7 dB                                                     of reset gains
====  ==========================================================  ========  ==========================================================  ============================================================

Transmit lane
=============

The cases of the transmit lane are listed in the following table, each with
the rule of the design that handles it and the tests that show the rule.
Every test named here compares every DAC code, ``s_axis_tready``, ``irq`` and every APB
read with the bit-true model in every cycle at width 32, with the bound
checkers of the transmit lane enabled.

====  ==========================================================  ========  ==========================================================  ============================================================
ID    Failing case                                                Severity  Fix                                                         Coverage
====  ==========================================================  ========  ==========================================================  ============================================================
T1    ``rst_n`` alone resets the active FFE set and the active    High      The active banks are reset by ``presetn`` only. While       ``tx_reset_lane`` (``rst_n`` alone for 4 to 10 cycles under
      predistortion table, so a lane reset under traffic drops              ``rst_n`` is low a commit is refused with ``PSLVERR``, and  traffic, more than 10 pulses, more than 5 commits written in
      the committed equalization and the DAC sends the reset                a commit pending when it falls is copied at the end of its  the cycle before ``rst_n`` falls, commits refused while it
      set through the identity table until the host commits                 first cycle, so every slot after the reset uses the         is low, an access in the first cycle after it),
      again                                                                 committed set and table                                     ``tx_reset_regs`` (``presetn`` alone), ``tx_regs`` (reset
                                                                                                                                        values of both banks)
T2    After an enable or a reset the pipeline still holds         High      A valid bit travels with every slot. A slot is valid only   ``tx_enable`` (lane disabled for 0 to 20 cycles under
      vectors from before the stop, or unknown values from                  if the lane runs in every cycle from its slot to the        traffic), ``tx_reset_lane``, ``tx_reset_regs``, each started
      power-up, and the DAC sends them                                      output, and every other cycle shows code 0 (squelch), so    with every flip-flop at a random value
                                                                            output starts and stops on vector boundaries
T3    ``tvalid`` low while the host has not yet sent its first    Medium    The stream starts with the first beat accepted in data      ``tx_underflow`` (8 rounds, leaving the stream not started
      beat is counted as an underflow, so ``UNDERFLOWS`` and                mode. An enable, ``rst_n`` and a switch into data mode      by the first enable, a disable, ``rst_n`` and a switch from
      ``IRQ_STATUS.UNDERFLOW`` report gaps before the stream                clear the started state. Before the start a data-mode slot  PRBS31 or the pattern, no count and ``STATUS.STARTED`` low
      started and fill vectors reach the DAC                                without a beat is not valid and leaves as code 0, and       over 1 to 30 cycles, then gaps after the first beat counted
                                                                            underflows are counted only after it                        with ``UNDERFLOW`` set, and an ``UPDATE.APPLY`` that keeps
                                                                                                                                        the stream keeping the started state), ``tx_stream``
====  ==========================================================  ========  ==========================================================  ============================================================
