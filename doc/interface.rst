============================================
Domaso-DSP Receive Lane: Interface Datasheet
============================================

.. sectnum::

Design
======

The lane is a PAM4 receiver that takes one vector of ``LANE_WIDTH`` ADC
samples in every cycle of the lane clock ``clk`` and delivers one vector of
``LANE_WIDTH`` decoded symbols, two bits each, on an AXI4-Stream master. The
default width is 224 symbols at 480 MHz, and ``LANE_WIDTH`` must be a multiple
of 32 from 32 to 224. Every unit on the data path has a fixed latency and
never stalls, so the lane accepts a vector in every cycle and, while its
output is enabled, writes one beat for every vector.

The data path is ingress, FFE, slicer or MLSE, path select, decoder and
output stream. Clock recovery, adaptation, level estimation and TI-ADC
calibration run beside it and act on it only at vector boundaries. An APB4
register file controls the lane.

The lane contains the ingress, the FFE with its coefficient banks, the
slicer with the delay line, the level estimator, the MLSE, the path select,
the decoder with the PRBS31 checker, the output stream, clock recovery, the
adaptation engine, the link sequencer, the TI-ADC calibration, the monitor
and the register file.

Symbols, samples and vectors
----------------------------

Vector ``v`` is the vector presented on ``adc_sample`` in cycle ``v``.
Position ``p`` of it holds the sample of symbol ``n = LANE_WIDTH*v + p``, and
index 0 is the oldest sample. Position ``p`` always comes from ADC slice
``p mod 32``.

A symbol is a PAM4 level index from 0 to 3 for the levels -3, -1, +1 and +3.
On the stream, symbol ``p`` of a beat occupies ``tdata[2p+1:2p]``, with bit
``2p`` the LSB and bit ``2p+1`` the MSB of its Gray code. The serial bit
order, used by the PRBS31 checker, is ``tdata`` bit 0 first.

Numbers are two's complement where signed. Every rounding in the lane adds
half an LSB of the result and shifts right arithmetically, so ties round
toward plus infinity. Saturation clips to the most positive or most negative
value of the result width.

Ports
=====

All ports are synchronous to ``clk``. The table lists the ports of the top
module ``dm_lane``. Both resets must be held low for at least four cycles of
``clk``. In a gate-level simulation started from unknown values, a single
cycle leaves the sequencer state unknown, because synthesis folds the reset
into next-state logic.

============================  =====  ==========================  ==============================================
Port                          Dir    Width                       Description
============================  =====  ==========================  ==============================================
``clk``                       in     1                           Lane clock, 480 MHz
``rst_n``                     in     1                           Lane reset, synchronous, active low
``presetn``                   in     1                           Register file reset, synchronous, active low
``adc_sample``                in     ``LANE_WIDTH`` x 8          Signed samples, new vector every cycle
``pi_code``                   out    7                           Phase interpolator code, 128 per UI
``skew_trim``                 out    32 x 6                      Signed skew trim code per slice
``psel``                      in     1                           APB4 select
``penable``                   in     1                           APB4 enable
``pwrite``                    in     1                           APB4 write
``paddr``                     in     12                          APB4 byte address
``pwdata``                    in     32                          APB4 write data
``pstrb``                     in     4                           APB4 write strobes
``pprot``                     in     3                           APB4 protection, ignored
``prdata``                    out    32                          APB4 read data
``pready``                    out    1                           APB4 ready
``pslverr``                   out    1                           APB4 error
``m_axis_tvalid``             out    1                           Stream valid
``m_axis_tready``             in     1                           Stream ready
``m_axis_tdata``              out    2 x ``LANE_WIDTH``          Decoded bits
``m_axis_tuser``              out    ``LANE_WIDTH`` + 3          Reliability flags and status
``irq``                       out    1                           Level interrupt
============================  =====  ==========================  ==============================================

``adc_sample`` is packed with position ``p`` in bits ``8p+7:8p``.
``skew_trim`` is packed with slice ``s`` in bits ``6s+5:6s``. The bits of
``m_axis_tuser`` are given in the following table.

========================  ========================================================
Bits                      Meaning
========================  ========================================================
``LANE_WIDTH-1:0``        Reliability flag of each symbol, 1 for reliable
``LANE_WIDTH``            Link locked when the beat was written
``LANE_WIDTH+1``          Beat decided by the MLSE (0 for the slicer)
``LANE_WIDTH+2``          Gap, one or more beats are missing before this one
========================  ========================================================

``pi_code`` and ``skew_trim`` are register outputs. The ADC port has no
handshake. The stream has no ``tlast``, ``tkeep`` or ``tid``.

Data path
=========

Ingress
-------

The ingress registers the vector, aligns slices, corrects offset and gain
per slice and measures the signal amplitude. Its latency is 4 cycles.

Alignment corrects ADC slices whose retiming delivers a sample one cycle
early. When ``ALIGN`` of slice ``s`` is 1, every position of that slice takes
the sample presented one cycle before the rest of its vector.

The correction of a sample ``x`` of slice ``s`` with offset ``o`` (signed,
half-LSB units) and gain ``g`` (unsigned, 512 is unity) is::

    c = sat8( ((2*x + o) * g + 512) >> 10 )

The intermediate values are exact. The reset values (``o = 0``, ``g = 512``)
pass every sample unchanged.

For the calibration, the ingress also flags every corrected sample of
positions 0 to 31 whose input code ``x``, after alignment, was at a rail
(+127 or -128). The flags leave with the corrected vector and are 0 while
its samples are 0.

Loss of signal is judged on the corrected samples of positions 0 to 31 of
every vector. A window is ``2**WIN_LOG2`` vectors long, and windows follow one
another without gaps from the first vector after ``rst_n``. The measure of a
window is the sum of ``|c|`` over its samples shifted right by
``5 + WIN_LOG2``, which is the mean absolute sample rounded down. A window is
low when the measure is below ``LOS_LOW`` and high when it is at least
``LOS_HIGH``. LOS is asserted after ``ASSERT_COUNT`` consecutive low windows
and released after ``RELEASE_COUNT`` consecutive high windows. A count of 0
acts as 1. LOS is asserted from ``rst_n`` until the first release. It is a
status only, and the data path runs on regardless. LOS changes in cycle
``v + 9``, where ``v`` is the last vector of the deciding window.

Every window runs with one set of settings. The five fields of
``LOS_THRESH`` and ``LOS_TIME`` are taken as they stand in cycle ``f + 6``,
where ``f`` is the first vector of the window, and are held until the window
is judged. A write in the access phase of cycle ``t``, or ``presetn`` low in
cycle ``t``, therefore applies from the first window that starts with vector
``t - 5`` or later.

FFE
---

The FFE is a 32-tap filter with 10-bit signed coefficients (256 is unity)
and a cursor ``C`` from 0 to 31 that names the main tap. For symbol ``n``::

    S[n] = sum over k = 0..31 of coef[k] * c[n + C - k]
    y[n] = sat10( (S[n] + 32) >> 6 )

``S`` is exact. Samples ``c`` come from the ingress, so taps below ``C`` reach
later samples and taps above ``C`` earlier ones. The symbol at an output
position, and the latency, do not depend on ``C``. The window of a vector
reaches into the vectors before and after it. The FFE latency is 5 cycles.

Coefficient banks and commits
-----------------------------

A coefficient set is 32 coefficients and a cursor. The FFE holds the seven
sets listed below.

==============  ==============================================================
Bank            Role
==============  ==============================================================
Active          Drives the filter
Shadow          Written by the owner, copied to active by a commit
Staging         Written by the host, copied to one preset by a publish
Preset 0 to 3   The preset list, loaded into active by the sequencer
==============  ==============================================================

Active, shadow and staging are reset by ``presetn`` to the identity set
(cursor 0, ``coef[0] = 256``, other taps 0). Preset ``i`` is reset by
``presetn`` to set ``i`` of the preset family (``PRESET_RESET[i]`` of
``dm_preset_pkg``, the same values as ``dm_preset_reset`` of the model header
``dm_presets.h``). Every bank is kept through ``rst_n``.

A commit copies shadow into active, and a preset load copies the preset whose
index the sequencer gives with the request. Every FFE output of a vector is
computed with exactly one set. A host commit made in the access phase of cycle
``t`` applies to every symbol of vector ``t + 2`` and later, unless a
higher-priority commit displaces it. At most one commit takes effect per
vector. The sources, highest priority first, are the sequencer's preset load,
the sequencer's shadow commit, the host and the adaptation engine. A commit is
decided in the cycle of its request and copies the bank as it stood at the
start of that cycle. A preset load cancels every other commit requested in the
same cycle or pending. Another losing commit stays pending and competes again
in the next cycle, so only a commit that lost shows as pending, and a host
commit alone never does. Requests from the sequencer and the adaptation engine
in cycle ``t`` also apply to vector ``t + 2``. A publish copies staging into
preset ``COEF_CMD.INDEX`` at the same boundary. A preset load in that cycle
reads the preset as it was before the publish, also when both name the same
preset.

``PRESET_CURSOR`` and ``PRESET_COEF`` read the preset that
``PRESET_SEL.INDEX`` selects. A write to ``PRESET_SEL`` applies to every read
from the next access on.

The shadow bank has one owner, set by ``CTRL.COEF_OWNER``.

- Under host ownership only the host writes the shadow bank and commits.
- Under adaptation ownership only the adaptation engine writes the shadow
  bank and commits, and only while the sequencer allows it and ``rst_n`` is
  high. A host write to the shadow bank or a host commit is refused. A
  pending adaptation commit is dropped when the ownership or the sequencer's
  permission ends.
- An ownership change is refused while a commit is pending. Otherwise the new
  owner takes effect in the cycle after the access.

The sequencer holds the active bank in every cycle in which its state is wait
for signal, preset ranking, frequency search, phase lock or FFE training, and
``STATUS.SEQ_BANK`` reads 1 in those cycles. A ``COEF_CMD`` write with
``COMMIT`` in the access phase of such a cycle is refused under either
ownership. The whole write is refused, so a ``PUBLISH`` in it is lost too,
and ``COEF_REFUSE`` is set. The FFE also drops a host commit that reaches it
during the hold, whereas a commit already pending is kept. Every preset load
falls within the hold. Shadow and staging writes, publishes in writes without
``COMMIT`` and ownership changes go on as usual. Under host ownership the
shadow set reaches active through the sequencer's shadow commit in the first
cycle of MLSE enable.

Slicer
------

The slicer decides every FFE output against three thresholds::

    sym = 3 if y >= thr_hi, else 2 if y >= thr_mid, else 1 if y >= thr_lo, else 0

A value equal to a threshold takes the upper symbol. The thresholds are the
``SLICER_THR_*`` registers, or, when ``DP_CTRL.THR_DERIVED`` is 1, they are
``-2L``, 0 and ``2L`` saturated to 10 bits. ``L`` is the slicer's scale,
which is the adapted target scale ``L`` of the loops (see Target) while
``SLICER_CFG.FOLLOW`` is 1 and ``SLICER_CFG.SCALE`` while it is 0. The
adapted ``L`` in cycle ``c`` applies to vector ``c + 1`` like an active
setting, so the thresholds follow the target as it adapts and need no
setting per channel. The reliability flag is 1 when the distance from ``y``
to the nearest threshold is at least ``SLICER_CFG.MARGIN``, so a margin of 0
marks every symbol reliable.

Level estimator
---------------

The level estimator holds a table of 16 expected FFE outputs, one for each
pair of a current symbol ``a`` and the previous symbol ``a'``, at index
``4a + a'``. It captures optical level compression and asymmetry and any
first post-cursor left by the FFE. Each entry is a signed 16-bit accumulator
``E`` in units of 1/64 of a ``y`` LSB. The MLSE uses the rounded value::

    T[i] = sat10( (E[i] + 32) >> 6 )

The host reads and writes the accumulators through ``LEVEL_TABLE``. A write
in cycle ``t`` sets the strobed bytes of the entry at the edge ending cycle
``t``. ``LEVEL_CMD.INIT`` in cycle ``t`` loads every entry at the edge ending
cycle ``t + 1`` from ``L = LEVEL_INIT.SCALE`` and ``alpha = LEVEL_INIT.ALPHA``
(256 is 1.0) as they are in cycle ``t``, with the level value ``lev`` of
symbols 0 to 3 being -3, -1, +1 and +3::

    E[4a + a'] = sat16( (L * (256 * lev(a) + alpha * lev(a')) + 2) >> 2 )

The entries are reset by ``presetn`` to this table with ``L = 64`` and
``alpha = 0`` and are kept through ``rst_n``.

While ``LEVEL_CTRL.FREEZE`` is 0, the estimator learns from the late tap. It
also learns with ``FREEZE`` at 1 in every cycle in which the sequencer is not
disabled, the lane is in MLSE mode and ``ADAPT_CTRL.ALPHA_EN`` is 1, because a
frozen table cannot follow a moving ``alpha``. The estimator is frozen in a
cycle in which neither holds. In every cycle ``c`` in which the late tap
carries a valid vector it takes one position ``p``, the symbol ``a = sym[p]``,
the previous symbol ``a' = sym[p-1]`` and ``y[p]``. The position starts at 1
after ``rst_n`` and steps through 1 to ``LANE_WIDTH - 1`` and back to 1, one
step for every valid late-tap vector, frozen or not. When it was not frozen in
cycle ``c``, entry ``i = 4a + a'`` is updated at the edge ending cycle
``c + 1``::

    E[i] = sat16( E[i] + s * 2**STEP )

where ``STEP`` is ``LEVEL_CTRL.STEP`` in cycle ``c``, ``E[i]`` is its value in
cycle ``c + 1``, and ``s`` is +1 when ``64 * y[p] > E[i]``, -1 when it is
less and 0 when they are equal. At one edge a host write to an entry wins
over an ``INIT`` load of that entry, and both win over a learning update. A
host write replaces only its strobed bytes of the entry as it was before the
edge, and a write that strobes neither byte 0 nor byte 1 is no write to the
entry. A late-tap vector in a cycle with ``rst_n`` low is not learned from,
and ``rst_n`` returns the position to 1.

MLSE
----

The MLSE is a four-state Viterbi detector on the level table. The state is
the last symbol, and the branch from state ``a'`` to state ``a`` at a symbol
with FFE output ``y`` has the metric::

    bm = min( min(|y - T[4a + a']|, 127)**2 >> SHIFT, 2047 )

with ``SHIFT = MLSE_CFG.SHIFT``. With ``SHIFT`` at 3 or more the metric never
reaches the 2047 cap. At smaller shifts two distant candidates can both hit
the cap and tie, which costs BER when the level scale is large.

Each vector is cut into blocks of 32 decided symbols. Block ``b`` of vector
``v`` decides positions ``32b`` to ``32b + 31`` and runs a chain of 64 steps
over positions ``q = 32b - 16 + j``, ``j = 0..63``. A position below 0 is
position ``q + LANE_WIDTH`` of vector ``v - 1``, and a position at or above
``LANE_WIDTH`` is position ``q - LANE_WIDTH`` of vector ``v + 1``. Steps 0 to
15 are the warm-up, 16 to 47 the decided region and 48 to 63 the traceback.
Every step of every block of vector ``v`` uses the table ``T`` as the
estimator outputs it in cycle ``v + 9``, when vector ``v`` is at the FFE
output, and the ``MLSE_CFG`` that applies to vector ``v``. A table write in
cycle ``t`` therefore applies from vector ``t - 8`` on.

The path metrics ``pm[s]`` are 13 bits wide, kept modulo 8192, and are 0
before step 0. At each step, for every new state ``a``, the candidates are
``c[a'] = (pm[a'] + bm(a, a')) mod 8192``. The comparison ``x <= y`` holds
when ``(x - y) mod 8192``, read as a signed 13-bit number, is at most 0. The
winner is chosen by a fixed tree: ``w01`` is 0 if ``c[0] <= c[1]`` and
otherwise 1, ``w23`` is 2 if ``c[2] <= c[3]`` and otherwise 3, and the
winner is ``w01`` if ``c[w01] <= c[w23]`` and otherwise ``w23``. The new
metric is ``c[winner]``, the decision of state ``a`` at this step is the
winner, and the low-margin bit of state ``a`` is set when any other candidate
``x`` has ``(c[x] - c[winner] - MARGIN) mod 8192`` negative as a signed
13-bit number, with ``MARGIN = MLSE_CFG.MARGIN``. The spread of the metrics
stays below 2048, so the modulo comparison is exact.

After step 63 the best state is chosen from ``pm`` by the same tree. The
traceback starts in the best state at step 63 and follows the decisions, so
the state at step ``j - 1`` is the decision of the state at step ``j``. The
symbol at position ``32b + i`` is the state at step ``16 + i``, and its
reliability flag is the inverse of that state's low-margin bit at that step.
A margin of 0 marks every symbol reliable.

The merge check traces back from each of the four end states to step 47. A
block whose four tracebacks do not all reach one state there is a merge
event. ``MLSE_MERGES`` adds the number of merge events of every vector that
the MLSE decides, and ``MLSE_VECTORS`` counts those vectors. Both include
vector ``v`` from cycle ``v + 60``, saturate at ``2**32 - 1``, and are cleared
by ``rst_n`` and by ``MLSE_CMD.CLEAR``. A clear in cycle ``t`` acts at the
edge ending cycle ``t``, and an increment at that edge is lost.

A block that merges is not always the block a full-length Viterbi run would
decide, because its warm-up starts from equal metrics. The reference model
counts an overlap-deficit event for a block that fails the merge check or
whose warm-up does not fix the metrics at the decided start. The second test
runs the four chains that start at step 0 in one state each (the others at
infinity) through step 15, with exact metrics. When the four resulting
metric vectors differ only by a constant each, the relative metrics at step
15 do not depend on the metrics before the block. With the table constant,
every block that is not an overlap-deficit event decides exactly as the
full-length run does.

The MLSE runs while ``MLSE_CTRL.ENABLE`` is 1. Its input registers hold their
contents while it is 0, so its logic stops toggling. The MLSE decides vector
``v`` when it was enabled in cycles ``v + 8``, ``v + 9`` and ``v + 10``, when
vectors ``v - 1``, ``v`` and ``v + 1`` were valid at the FFE output, and when
``rst_n`` was high in every cycle from ``v - 1`` to ``v + 58``. The result of
vector ``v`` reaches the path select in cycle ``v + 59``, 50 cycles after the
FFE output, like the slicer path. A vector the MLSE does not decide leaves
with ``valid``, ``sym`` and ``rel`` at 0.

Eight-state build
~~~~~~~~~~~~~~~~~

With the build parameter ``MLSE_STATES`` at 8 the MLSE decides on the target
``1 + alpha D + beta D^2``. It keeps the ports, the block geometry, the
timing, the enable and validity rules, ``MLSE_CFG`` and both counters of the
four-state build. Only the trellis below differs. The lane top selects it
with ``MLSE_STATES`` (see Eight-State Build).

The trellis is reduced from the 16 states of two PAM4 memory symbols to 8.
Symbol ``a`` (0 to 3) falls in subset ``a mod 2``, which is {-3, +1} for 0
and {-1, +3} for 1, and ``a >> 1`` picks the member within the subset. The
state after the symbol ``a[n]`` at step ``n`` is::

    s = 2 * a[n] + (a[n-1] mod 2)

The state numbers are given in the following table, with ``x`` standing for
either member of the subset.

=====  ========  ==========  =====  ========  ==========
State  ``a[n]``  ``a[n-1]``  State  ``a[n]``  ``a[n-1]``
=====  ========  ==========  =====  ========  ==========
0      -3        -3 or +1    4      +1        -3 or +1
1      -3        -1 or +3    5      +1        -1 or +3
2      -1        -3 or +1    6      +3        -3 or +1
3      -1        -1 or +3    7      +3        -1 or +3
=====  ========  ==========  =====  ========  ==========

Every state also carries the survivor bit ``h[s]``, which is ``a[n-1] >> 1``
on the survivor path into ``s``. The state and ``h[s]`` together give the
exact ``a[n-1]`` of the survivor.

The level table has 64 entries. Entry ``16a + 4a' + a''`` holds the expected
FFE output for the current symbol ``a``, the previous symbol ``a'`` and the
symbol before it ``a''``. The branch metric of entry ``i`` at a symbol with
FFE output ``y`` is::

    bm(i) = min( min(|y - T[i]|, 127)**2 >> SHIFT, 2047 )

which is the four-state metric on the wider table. The 64 metrics of a step
depend only on ``y`` and the table. The squared error is kept against the
absolute error ``min(|y - T[i]|, 127) >> SHIFT``, which needs no squarer. In
the double-precision model the absolute error needs 0.37, 0.65 and 0.89 dB
more SNR for a BER of 1e-4 on the short, long and jittery profiles (see the
channel profiles document, Eight-State Receiver), which is more than the
eight-state trellis gains. The 64 metrics of one step take 3,041.4 um2 in
the squared form and 1,114.4 um2 without the squarer, at the slow corner
before placement (``make synth-bm MLSE_STATES=8``). The table of a vector is taken in the
cycle given for the four-state build.

The path metrics are 14 bits wide and kept modulo 16384. Before step 0 every
``pm[s]`` and every ``h[s]`` is 0. At each step, new state ``s = 2a + u``
has four candidates ``k = 0..3``. Candidate ``k = 2m + t`` comes from state
``p = 4m + 2u + t``, so ``a' = 2m + u`` and the subset of ``a''`` is ``t``,
and it takes ``a''`` from the survivor of ``p``::

    a''  = 2 * h[p] + t
    c[k] = (pm[p] + bm(16a + 4a' + a'')) mod 16384

The candidates are ordered by ``k``, which is also the order of their source
states. The winner is chosen by the four-state tree on ``c[0]`` to ``c[3]``,
with ``x <= y`` when ``(x - y) mod 16384``, read as a signed 14-bit number,
is at most 0. The new ``pm[s]`` is ``c[winner]``, the decision of ``s`` is
the winner ``k`` and the new ``h[s]`` is ``k >> 1``. The low-margin bit of
``s`` is set when any other candidate ``x`` has
``(c[x] - c[winner] - MARGIN) mod 16384`` negative as a signed 14-bit
number.

A state reaches only the four states of one subset in a step, so the spread
of the metrics can reach twice the largest branch metric and two candidates
can differ by up to 3 * 2047 = 6141. The width keeps that below 2**13, so
every modulo comparison is exact even with every branch metric at 2047.

After step 63 the best state is chosen by a tree over the eight metrics:
the pairs (0, 1), (2, 3), (4, 5) and (6, 7), then the winners of the first
two pairs and of the last two pairs, then those two winners. Each compare
keeps its left operand on a tie, so among equal metrics the lower state
wins. The traceback starts in the best state at step 63. A state ``s`` at
step ``j`` with decision ``k`` leads to the state at step ``j - 1``::

    p = 4 * (k >> 1) + 2 * (s mod 2) + (k mod 2)

The symbol at position ``32b + i`` is ``s >> 1`` for the state ``s`` at step
``16 + i``, and its reliability flag is the inverse of the low-margin bit of
that state at that step. The merge check traces back from each of the eight
end states to step 47. A block whose eight tracebacks do not all reach one
state there is a merge event, counted in ``MLSE_MERGES`` as in the
four-state build.

With per-survivor ``a''`` the metric test of the four-state model does not
show that a block depends only on its own symbols, because a comparison
between paths from different starts also decides which ``a''`` the winner
carries on. The overlap-deficit event is therefore defined on the trellis
state. The full-length run applies the recursion above to the whole symbol
stream of a run with the table held constant, from zero metrics and zero
``h`` before its first symbol, with exact integer metrics, and traces back
from its best state after the last symbol. Its state at a symbol is the set
of eight ``h`` and the eight metrics less the lowest of them. A block is an
overlap-deficit event when it is a merge event or when its own state after
step 16, computed exactly from the zero start, differs from the full-length
run's state at that symbol. Outside these events every later compare of the
block is the compare of the full-length run, and the merged traceback
reaches the full-length path at step 47, so the block decides exactly as
the full-length run does. The reference model counts the events.

A block-local test predicts most of them. It runs the block from each of the
16 single exact states (one state at metric 0 with ``h`` 0 or 1, every
other state excluded) and from the zero start, and flags the block when the
17 states after step 16 are not all equal. The model runs it beside the
event and reports the events it misses. It misses none on the channel
profiles, but it is not exact, because a start with other metrics can settle
elsewhere (``make test``, ``model/mlse8``).

Delay line and path select
--------------------------

The slicer decisions, their flags and ``y`` travel through a delay line
matched to the MLSE latency, so the slicer path and the MLSE path reach the
path select with the same alignment. From the FFE output to the path select
input is 50 cycles on either path. The path select chooses per vector
between the two by ``DP_CTRL.PATH_MLSE`` and adds one cycle. A vector with
``PATH_MLSE`` set takes the MLSE decisions and flags when the MLSE decided
it, and the slicer's otherwise, so the stream never has a hole. Its output,
called the late tap, carries the aligned ``y``, the final decisions and the
path actually taken to the decoder and the loops. The path bit of a beat and
``late_tap.mlse`` are 1 exactly when the MLSE decisions were taken. A path
change never drops or repeats a symbol, since both paths have the same
latency. The host enables the MLSE at least 60 cycles before it sets
``PATH_MLSE``.

Decoder
-------

The decoder undoes the transmitter's 1/(1+D) mod-4 precoding when
``DP_CTRL.PRECODE_EN`` is 1, then Gray decodes. Its latency is 2 cycles. With
precoding on, symbol ``n`` leaves as::

    g[n] = (s[n] + s[n-1]) mod 4
    r[n] = rel[n] and rel[n-1]

and with precoding off as ``g[n] = s[n]`` and ``r[n] = rel[n]``. The last
symbol and flag of each vector are carried into the next one. They are reset
to symbol 0 and flag 1 by ``rst_n``. An output symbol depends on two detected
symbols under precoding, so its flag does too. Gray decoding maps level
index 0, 1, 2 and 3 to the bit pairs (MSB, LSB) 00, 01, 11 and 10.

PRBS31 checker
--------------

The checker sees every decoded vector, whether or not the stream writes it,
as a bit stream ``r[k]`` in ``tdata`` order. The sequence is
``x^31 + x^28 + 1``, that is ``b[k] = b[k-31] xor b[k-28]``, not inverted.

While unlocked, each bit is predicted from the received bits,
``e[k] = r[k] xor r[k-28] xor r[k-31]``, across vector boundaries. A vector
with no prediction error is clean, unless its last 31 bits are all 0. An
all-zero stream obeys the recurrence but is not the sequence, and a lock on it
would count no errors on a lane that carries nothing. After 2 consecutive
clean vectors the checker locks, and its reference sequence continues from the
last 31 bits received. While locked, every vector adds its number of bits that
differ from the reference to ``PRBS_ERRORS`` and 1 to ``PRBS_BEATS``. A vector
whose error count is at least ``PRBS_CFG.BURST`` (when ``BURST`` is not 0)
unlocks the checker from the next vector on. Clearing ``CTRL.PRBS_EN`` unlocks
the checker and holds it unlocked. A vector to which ``PRBS_EN`` 0 applies is
never clean, so both clean vectors that lock the checker come after
``PRBS_EN`` is set. The counters saturate at ``2**32 - 1``.
They and the lock are reset by ``rst_n``, and the received bit history is
cleared to 0. ``STATUS.PRBS_LOCK`` shows the outcome of vector ``v`` from
cycle ``v + 66``, and the counters include vector ``v`` from cycle ``v + 67``.
After ``rst_n`` the checker is unlocked and both counters read 0. A vector
that was in the lane while ``rst_n`` was low is never counted. The first
vector that can add to ``PRBS_BEATS`` is the fourth one accepted after
``rst_n``. The first one is predicted from the cleared history and is never
clean, and the next two must be clean to lock.

Output stream
-------------

Decoded vectors are written into an output FIFO whose head drives the
stream. ``m_axis_tvalid`` is high whenever the FIFO holds a beat, and the
payload of a beat is stable until it is accepted.

Writing is active while ``CTRL.LANE_EN`` and ``CTRL.OUT_EN`` are both 1. It
starts only in a cycle in which the FIFO is empty, so an enable set again
before the FIFO has drained waits for the drain. A write to ``CTRL`` in cycle
``t`` acts from cycle ``t + 1``, and the vector leaving the decoder in that
cycle is the first one written, or the first one not written. The FIFO then
drains with ``m_axis_tvalid`` held, so no beat is withdrawn. While writing
is active, every vector leaving the decoder is written.

The FIFO holds ``OUT_FIFO_DEPTH + 1`` beats (5), counting the beat on the
port. With ``m_axis_tready`` high it holds one beat, and each cycle in which
``m_axis_tvalid`` is high and ``m_axis_tready`` is low adds one. The sink
contract is therefore at most ``OUT_FIFO_DEPTH`` (4) such stall cycles in
each period of active writing. Within the contract no beat is lost, and every
stall cycle adds one cycle of latency.

Past the contract, a vector that meets a full FIFO in a cycle with no
accepted beat is not written. Each such vector adds 1 to ``OUT_DROPS`` and
sets ``IRQ_STATUS.OUT_DROP``. The gap bit is set on the first beat written
after a drop, after the start of writing and after ``rst_n``. A written beat
is delivered exactly once and in order.

When written, a beat takes the lock status of that cycle. While the link is
not locked every reliability flag of the beat is 0.

Latency
-------

With the FIFO empty and ``m_axis_tready`` high, the beat of vector ``v`` is on
the stream in cycle ``v + 63``, the constant ``LANE_LATENCY``. The budget by
unit follows.

=======================  ======
Stage                    Cycles
=======================  ======
Ingress                  4
FFE                      5
Slicer or MLSE path      50
Path select              1
Decoder                  2
Output FIFO              1
Total                    63
=======================  ======

Timing of settings
------------------

Shadowed fields take effect after an ``UPDATE.APPLY`` write. An apply whose
access phase is in cycle ``t`` applies the shadowed values to every symbol of
vector ``t + 2`` and later, at every unit, so a setting never splits a vector.
The same holds for a host commit. ``pi_code`` and ``skew_trim`` follow their
registers from cycle ``t + 2`` after a write in cycle ``t``.

Loops
=====

Clock recovery, adaptation and the link sequencer close the loops of the
lane. The sequencer runs them while ``SEQ_CTRL.AUTO`` and ``CTRL.LANE_EN``
are both 1 and ``rst_n`` is high. Otherwise it is disabled, and the lane
keeps the manual mode of the data path sections above. While ``AUTO`` is 0,
``pi_code`` follows ``PI_MANUAL``.

Two taps feed the loops. The early tap is the slicer output, 10 cycles after
the ADC port. The late tap is the path select output, 60 cycles after it.
Symbol values below are the levels -3, -1, +1 and +3 of symbols 0 to 3.
Rounding follows the rule of section 1, so ``round(z / 2**k)`` is
``(z + 2**(k-1)) >> k`` for ``k`` above 0 and ``z`` for ``k = 0``.

Target
------

The loops share a target ``t = L(a[n] + alpha a[n-1])`` with a level scale
``L`` and a first post-cursor ``alpha``. The adaptation engine holds both as
accumulators ``LA`` (9 integer and 8 fraction bits, unsigned) and ``AA`` (8
integer and 8 fraction bits, unsigned), and the loops use ``L = LA >> 8``
and ``alpha = AA >> 8``, where 256 is an ``alpha`` of 1.0.

- ``LA`` is loaded with ``256 * ADAPT_INIT.SCALE`` by ``rst_n``, at every
  acquisition start and with the sequencer's shadow commit request under
  host ownership. While ``SEQ_CTRL.TRACK`` is 1, it is also loaded at the
  edge ending every cycle of frequency search and phase lock with
  ``256 * (TA >> 8)`` of that cycle, so ``L`` follows the scale tracker
  until FFE training starts.
- The scale tracker ``TA`` (9 integer and 8 fraction bits, unsigned) of the
  sequencer is loaded like ``LA`` by ``rst_n`` and at every acquisition
  start. For a valid early-tap vector in cycle ``c`` it forms ``M``, the sum
  of ``|y[p]|`` over positions 0 to 31, and at the edge ending cycle ``c + 1``,
  when that cycle is in frequency search or phase lock with ``TRACK`` at 1,
  it takes ``TA = clamp(TA + round((M - 64 (TA >> 8)) / 32))``, limited to 0
  to ``2**17 - 1``. Half the mean ``|y|`` of equally likely PAM4 symbols is
  ``L``, so ``TA`` settles at the level scale of the preset's output on any
  channel, with a time constant of about 128 cycles.
- ``AA`` is cleared at every edge ending a cycle in slicer mode, and loaded
  with ``256 * ADAPT_INIT.ALPHA`` at the edge ending the first cycle of MLSE
  mode. The loops use the register values, so ``alpha`` is 0 in that first
  cycle. A cycle with ``rst_n`` low counts as slicer mode.
- The lane is in MLSE mode while the sequencer is in MLSE enable or in
  locked after MLSE enable, and, with the sequencer disabled, while
  ``MLSE_CTRL.ENABLE`` is 1.

Clock recovery
--------------

Clock recovery is a Mueller-Muller detector on the expected FFE outputs,
summed over every position of a vector, followed by a proportional-integral
loop with a frequency integrator. It reads the early tap until the sequencer
moves the path select to the MLSE, and the late tap from then on.

For a valid vector in cycle ``c`` on the selected tap, with ``y[p]`` its FFE
outputs and ``a[p]`` its symbols, every position has an expected value
``d[p]``. On the early tap it is ``L lev(a[p])``, with ``L`` the target scale
of cycle ``c`` and ``lev`` the level -3, -1, +1 or +3 of symbols 0 to 3. On
the late tap it is the level table entry ``T[4 a[p] + a[p-1]]`` of cycle
``c``, the rounded value the MLSE uses. The detector is::

    det(c) = round( (sum over p of  y[p] d[p-1] - y[p-1] d[p]) / 64 ) + CDR_OFFSET

The sum is exact, and the shift of 6 is ``CDR_DET_SHIFT``. Index -1 takes the
carried values, which are the ``y``, the ``d`` and the symbol of the last
position of the previous valid vector on the selected tap. One set serves
both taps, so the first vector after a tap switch continues from the last
vector of the other tap, and the carried ``d`` keeps the value its own
vector formed. On the late tap ``d[0]`` uses the carried symbol as
``a[-1]``. ``rst_n`` clears the carried ``y``, ``d`` and symbol to 0. The
detector does not use ``alpha``, because the table already holds the first
post-cursor.

``CDR_OFFSET`` is taken in cycle ``c``, and ``det(c)`` is 0 for a cycle
without a valid vector. ``CDR_OFFSET`` moves the lock point and is added also
in cycles without a valid vector. In the hold of MLSE enable, from its first
cycle to cycle 63 after the path move, ``det(c)`` is 0 with no offset, so the
loop follows its frequency integrator while the FFE output moves to the MLSE
target and the late tap fills with MLSE decisions. The carried values still
follow the tap.

The loop state is a phase ``PH`` of 7 integer and 12 fraction bits, kept
modulo ``2**19``, and a signed 16-bit frequency ``F`` in units of
``2**-12`` code per cycle. A 4-bit update counter ``u`` is 0 in the first
cycle after ``rst_n`` and counts up by one in every cycle. With
``N = 2**UPDATE_LOG2`` of the cycle before, an update edge is the edge
ending a cycle with ``u mod N = N - 1``. ``FREEZE`` is taken in that cycle,
and ``MAX_STEP`` and the gains in the cycle before it. At that edge the loop
takes the sum ``S`` of ``det(c - 6)`` over the cycles ``c`` since the
previous update edge, including this one, and decides whether to update.
The update is written at the next edge, the write edge, with the ``F`` of
the cycle between the two edges::

    P  = round(S / 2**KP)
    I  = round(S / 2**KI)
    F' = sat16(F + I)
    PH = (PH + clamp(P + N F', 4096 MAX_STEP)) mod 2**19

where ``clamp(z, m)`` limits ``z`` to ``-m`` to ``m`` and ``sat16`` to the
signed 16-bit range. ``N``, ``MAX_STEP``, ``KP`` and ``KI`` are the ones the
update edge takes. ``KP`` and ``KI`` are the tracking gains of ``CDR_GAIN``
when the sequencer was in FFE training, MLSE enable or locked in the cycle
before the update edge, and the acquisition gains otherwise. The code is the
integer part of ``PH``, so a step never moves it by more than ``MAX_STEP``,
and a wrap across the UI boundary is an ordinary step. While
``SEQ_CTRL.AUTO`` is 1, ``pi_code`` in cycle ``c + 2`` is the integer part
of ``PH`` after the edge ending cycle ``c``. An update edge ending cycle
``c`` therefore moves ``pi_code`` in cycle ``c + 3``. The sequencer's lock
test sees ``P``, limited to the range ``-2**19`` to ``2**19 - 1``, in the
cycle of the write edge of every update made.

Updates are made at update edges in frequency search, phase lock, FFE
training, MLSE enable and locked, while ``CDR_CTRL.FREEZE`` is 0. At an
update edge without an update, ``F`` and ``PH`` hold at the write edge that
follows, and the sum restarts. Preset ranking is the exception. No update is
made in it. At every update edge ending a cycle in ranking, whatever
``FREEZE``, the write edge that follows turns the phase by whole codes::

    PH = (PH + 4096 min(STEP, MAX_STEP)) mod 2**19

``STEP`` is ``SEQ_RANK.STEP`` of the cycle before the update edge, like
``MAX_STEP``. ``F`` is kept, the sum restarts, and the lock test sees no
``P``. The phase thus passes a whole UI within ``128 / min(STEP, MAX_STEP)``
updates at any frequency offset. The other loads of the loop state follow.

- At the edge ending the first cycle of every bin of the frequency search,
  ``F`` takes the bin's preset. When that edge is an update edge, the preset
  replaces the update and the sum restarts. When it is a write edge, the
  preset wins over the write of ``F``, and ``PH`` still takes the step
  formed with the ``F`` before the preset.
- At the edge ending the first cycle of an acquisition, ``F`` is cleared. A
  write at that edge still moves ``PH``.
- At the edge ending every cycle in which the sequencer is disabled, ``PH``
  is loaded with ``PI_MANUAL`` of that cycle and a zero fraction, and ``F``
  is cleared. A write at that edge is dropped.

``rst_n`` clears ``F``, ``u``, the sum, the detector pipeline, the carried
values and an update or ranking step not yet written. ``PH`` is loaded with
``PI_MANUAL`` as in every disabled cycle, and ``presetn`` clears it.

Adaptation
----------

The adaptation engine runs sign-error LMS on one position of every vector.
It holds 32 tap accumulators ``CA[k]`` of 10 integer and 16 fraction bits and
a cursor ``C``. In the cycle after every commit not made by the engine, at
every hand-over to adaptation ownership and in the second cycle with
``rst_n`` high (the reload pulse of the coefficient banks), it loads
``CA[k] = 65536 * active[k]`` and ``C`` from the active set.

Vector ``v`` accepted by the lane is assigned position ``p(v)``, which steps
through 1 to ``LANE_WIDTH - 1`` and back to 1, one step for every accepted
vector, starting at 1 after ``rst_n``. The engine keeps the FFE input window
of that position, ``w[k] = x[n + C - k]`` for ``k`` from 0 to 31 with
``n = LANE_WIDTH v + p(v)``, where ``x`` are the corrected samples as the FFE
sees them and ``C`` is the engine's cursor when vector ``v + 1`` leaves the
ingress. It holds the window until vector ``v`` reaches the late tap.

The engine is running while it owns the shadow bank, the sequencer allows
adaptation and ``ADAPT_CTRL.FREEZE`` is 0. The sequencer allows it in FFE
training, MLSE enable and locked, and always while it is disabled. At the
edge ending cycle ``c = v + 60``, in which vector ``v`` is on the late tap,
the engine updates when it is running, the late tap is valid and no reload
pulse came in cycles ``c - 63`` to ``c``. With ``y``, ``a = sym[p]`` and
``a' = sym[p-1]`` of the late tap at ``p = p(v)``::

    t  = round(L (256 a + alpha a') / 256)
    s  = sign(y - t)                       (+1, 0 or -1)
    CA[k] = sat(CA[k] - s w[k] 2**(16 - MU))    for every k except C - 1 to C + 1
    LA = clamp(LA + s sign(256 a + alpha a') 2**(8 - MU_TARGET))

``L``, ``alpha`` and the ``ADAPT_CTRL`` fields are the values in cycle
``c``, except ``MU`` and ``GEAR_MU`` (see Acquisition gear). A load of
``LA`` wins over an update at the same edge, and ``ADAPT_UPDATES`` counts
updates with ``s = 0`` too. ``sat`` limits ``CA[k]`` to the 10-bit
coefficient range, ``-2**25`` to ``2**25 - 1``, and ``LA`` is limited to 0
to ``2**17 - 1``. The main tap ``C`` and the first precursor tap ``C - 1``
(none when ``C`` is 0) are never updated, so the taps cannot drift with
the sampling phase.

``alpha`` is adapted from the error signs of two adjacent positions, because
on the right target the noise of the FFE output is uncorrelated from one
symbol to the next. The FFE taps and ``alpha`` can trade the first
post-cursor between them with almost no change of ``s``, so an update of
``alpha`` from ``s sign(a')`` has no defined rest point and drifts with the
sign-error bias. At an update in cycle ``c`` made in MLSE mode, not in the
first cycle of MLSE mode, with ``ADAPT_CTRL.ALPHA_EN`` 1 in cycle ``c`` and
``p`` at least 2, the engine takes the error sign ``s'`` of position
``p - 1`` from ``y[p-1]``, ``a' = sym[p-1]`` and ``a'' = sym[p-2]`` with the
same ``L`` and ``alpha``, and decides the step ``d = -s s'``, provided the
late tap's vector was decided by the MLSE. The late tap still carries slicer
decisions for about 60 cycles after the path move, and the slicer cannot
decide a 1+alphaD output, so ``alpha`` keeps the ``ADAPT_INIT.ALPHA`` it was
loaded with until the first MLSE vector arrives. At the edge
ending cycle ``c + 1``, with ``M = 2**(8 - MU_TARGET)`` of cycle ``c + 1``,
``AA = clamp(AA + d M)``, limited to 0 to ``2**16 - 1``. A load of ``AA``
(see Target) wins over the step, and a step decided in cycle ``c`` is taken
even when the engine stops running in cycle ``c + 1``.

Every full step (one that ``clamp`` leaves whole) pulls tap ``C + 1`` by the
main tap times the step, which is the first post-cursor the moved target
asks of the FFE output. Tap ``C + 1`` takes both its own update and the pull
one edge late. With ``u`` the update term ``-s w[C+1] 2**(16 - MU)`` of cycle
``c`` (0 without an update) and ``d`` the direction of a full step at the
edge ending cycle ``c`` (0 without one)::

    CA[C + 1] = sat(CA[C + 1] + u + d M floor(CA[C] / 65536))

at the edge ending cycle ``c + 1``, with ``M`` and ``C`` of cycle ``c``. A
reload at that edge wins, and ``rst_n`` drops both terms. There is no tap
``C + 1`` when ``C`` is 31.

The sequencer loads the level table at MLSE enable with the same
``ADAPT_INIT.ALPHA`` that ``AA`` starts from. Under host ownership the load
waits until the shadow set committed in the first cycle of MLSE enable
reaches the FFE output, 11 cycles later (the apply delay of 2 cycles and
the ingress and FFE latency of 9), and ``L`` is then the host's
``ADAPT_INIT.SCALE``, so the table matches the committed set from its first
vector. The estimator learns while ``alpha`` adapts (see Level
estimator), so the table follows ``alpha`` as it moves. ``LEVEL_CTRL.STEP``
at 5 lets every entry keep up with the fastest ``alpha`` of ``MU_TARGET`` 6.

From ``ADAPT_INIT.ALPHA`` 0 at ``MU_TARGET`` 6, ``alpha`` comes within
about 10/256 of its rest point some 100,000 cycles after lock on the long
and jittery profiles. A BER measured earlier includes the transient and
can be almost twice the settled figure on the long profile. The rest point
is set by small biases of the error-sign statistics and not by the BER. On
the long profile it lies near 0.86 at full width, above the 0.625 of the
double-precision design, and the bit-true model at width 32 shows about
1.35 times the BER of ``alpha`` held near 0.64 with the taps and level
table still adapting (measured in release 1.0 with the earlier form of
``make alpha-model``).

Acquisition gear
~~~~~~~~~~~~~~~~

At MLSE enable the taps, ``L`` and ``alpha`` still have to find the 1+alphaD
target, so the engine starts MLSE mode with larger steps. A gear counter is
loaded with ``256 * GEAR_TIME`` at the edge ending the first cycle of MLSE
mode when the engine owns the shadow bank, and counts down by one at every
edge after that until it reaches 0. Slicer mode and ``rst_n`` clear it. In
every cycle in which it is above 0 (the acquisition gear) the engine uses
``max(MU - GEAR_MU, 0)`` in place of ``MU`` and
``max(MU_TARGET' - GEAR_TARGET, 0)`` in place of ``MU_TARGET'``, where
``MU_TARGET'`` is ``MU_TARGET`` limited to 8. This applies to every use of
the two steps above, the pull of tap ``C + 1`` included. The tap step is
registered at the edge before it is used, so the step of every tap in cycle
``c`` is taken with the gear of cycle ``c`` but with ``MU`` and ``GEAR_MU``
of cycle ``c - 1``. A write to either field therefore reaches the taps one
cycle after the other ``ADAPT_CTRL`` fields. The gear is shown
to the sequencer, which declares lock only after it has passed, and to the
level estimator as ``acquire``. Under host ownership the counter is not
loaded, and ``GEAR_TIME`` at 0 turns the gear off.

The reset values were chosen with the bit-true model in closed loop on the
long profile (``build/model/run_loops``, single runs and sweeps of 34 runs).
With ``GEAR_TARGET`` or ``GEAR_MU`` at 4 ``alpha`` stalled below 0.25 and the
lane relocked or did not lock. With ``GEAR_MU`` at 2 or less ``alpha`` ended
the gear above 0.7 and kept rising toward the clamp at 255/256, and with
``GEAR_MU`` at 3 it ended near 0.62, close to the ``alpha`` of lowest BER. A
gear of 12,288 cycles left 3 of 34 long-profile runs at a BER after lock
above 1e-3, and 14,336 cycles left none.

Alpha dither
~~~~~~~~~~~~

The error-sign criterion for ``alpha`` rests where the FFE output error is
uncorrelated, which is not the ``alpha`` of lowest BER, and the gap differs
between channels. With ``ADAPT_CTRL.DITHER`` at 1, ``alpha`` instead follows
the rate of low-margin MLSE decisions, which has its minimum close to the
BER minimum on every profile. The dither runs in every cycle in which the
engine is running, the lane is in MLSE mode and not in its first cycle of
it, ``ALPHA_EN`` is 1 and the acquisition gear is not active. In those
cycles the error-sign step of ``alpha`` is not taken. The gear keeps the
error-sign criterion, so it brings ``alpha`` close before the dither takes
over.

The dither is a sequence of phases, each a fixed number of cycles, counted
from 0 in a timer. The phase and the timer return to idle in every cycle in
which the dither does not run.

=========  ===========  =====================================================
Phase      Cycles       Action in each cycle
=========  ===========  =====================================================
Idle       1            None
First      4            ``AA`` step up by 256
Settle +   256          High count cleared
Count +    4,096        Low-margin flags added to the high count
Ramp down  8            ``AA`` step down by 256
Settle -   256          Low count cleared
Count -    4,096        Low-margin flags added to the low count
Ramp up    8            ``AA`` step up by 256, then back to settle +
=========  ===========  =====================================================

``alpha`` so spends the counts at its centre plus and minus 4/256. In the
last cycle of count -, a high count below the low count decides a step up
and a low count below the high count a step down, each of ``M`` as for the
error-sign criterion. The flags added in cycle ``c`` are those of positions
0 to 31 of the late tap in cycle ``c - 1`` whose ``rel`` is 0, counted only
for a valid vector decided by the MLSE. Every step, ramp or decision, is
decided in cycle ``c`` and taken at the edge ending cycle ``c + 1`` like an
error-sign step, with the clamp of ``AA`` and the pull of tap ``C + 1``, so a
ramp step pulls by the main tap times 256. Note that a ramp cut short by the
clamp, or a dither stopped between its ramps, leaves the offset in ``AA``.

The bit-true model was run at full width with the reset settings and
``DITHER`` at 1 and at 0 (``build/model/run_loops``, seed 1, no clock
offset, 250,000 cycles, the BER counted from 100,000 cycles after lock). The
following table gives the ``alpha`` at the end of the run and the BER.

=========  ==================  ===========  ==================  ===========
Profile    ``alpha``, dither   BER, dither  ``alpha``, error    BER, error
                                            sign                sign
=========  ==================  ===========  ==================  ===========
Short      34/256              4.5e-4       30/256              4.2e-4
Long       154/256             2.4e-4       212/256             5.2e-4
Jittery    49/256              3.3e-4       66/256              2.9e-4
=========  ==================  ===========  ==================  ===========

An offset of 8/256 rested at the same centres but raised the BER of the
short and jittery profiles to 7.2e-4 and 5.1e-4. ``DITHER`` is 0 at reset
because its effect on the acquisition sweep has not been measured.

The tap step ``ADAPT_CTRL.MU`` can be raised once ``alpha`` has settled to
cut the tap dither. In the same model run, ``MU`` 14 from 150,000 cycles
after lock lowers the jittery-profile BER from 1.58e-4 to 1.27e-4 and raises
the long-profile BER from 1.30e-4 to 1.38e-4, so the reset value is kept.

A commit counter ``m`` counts cycles modulo ``2**COMMIT_LOG2`` from 0 in the
first cycle after ``rst_n``. A write sequence starts in a cycle with ``m = 0``
in which the engine is running and no reload pulse came in the last 64
cycles. In the cycle with ``m = j`` it writes shadow tap ``j`` for ``j`` from
0 to 31 with ``sat10(round(CA[j] / 65536))`` of that cycle, the cursor ``C``
at ``m = 32``, and requests a commit at ``m = 33``. A sequence is abandoned,
with no further write and no commit, from the first cycle in which the engine
is not running or a reload pulse comes.

``ADAPT_UPDATES`` counts the updates. ``rst_n`` clears it, the commit
counter, the held windows and the position.

Link sequencer
--------------

The sequencer acquires the link with a list of four FFE presets. It scores
each preset with the lock test while clock recovery turns the sampling phase,
runs the frequency search with the presets in the order of their scores, and
trains and locks on the first preset whose search succeeds. The states are
given in the following table with the number that ``SEQ_STATUS.STATE`` reads.

===  =================  ==============================================================
#    State              Activity
===  =================  ==============================================================
0    Disabled           Loops idle, manual mode
1    Wait for signal    Acquisition start, waits while ``STATUS.LOS`` is 1
7    Preset ranking     Presets scored in turn, phase stepped, no loop update
2    Frequency search   Frequency integrator preset bin by bin for each preset in
                        the ranked order, acquisition gains
3    Phase lock         Acquisition gains, waits for good windows
4    FFE training       Tracking gains, adaptation allowed, slicer mode
5    MLSE enable        MLSE on, level table initialised, path moved to the MLSE
6    Locked             ``STATUS.LOCKED`` set, loss-of-lock watch
===  =================  ==============================================================

Lock test
~~~~~~~~~

The lock test counts, in every cycle ``c``, the unreliable positions among
positions 0 to 31 of a valid vector in cycle ``c - 2`` on the tap that clock
recovery selected in that cycle. A position ``p`` is unreliable when its
reliability flag is 0 or when its ``y`` lies outside the bounds ``t - B`` to
``t + B``::

    t = round(S (256 a[p] + A a[p-1]) / 256)
    B = S - ((3 S) >> 3)

Here ``a`` are the symbol values of the tap, and ``a[-1]`` is the last
symbol of the previous valid vector on the selected tap (symbol 0 after
``rst_n``). On the late tap ``S`` is ``L`` and ``A`` is ``alpha``. On the
early tap ``A`` is 0 and ``S`` is the slicer's scale, ``L`` while the active
``SLICER_CFG.FOLLOW`` is 1 and the active ``SLICER_CFG.SCALE`` otherwise,
both following an apply in cycle ``t`` from cycle ``t + 1``, so the
slicer's decisions are judged on the slicer's own scale. This matters
under host ownership, where ``ADAPT_INIT.SCALE`` can be set for the shadow
bank and differ from the levels of the preset. The tap selection, ``S``
and ``A`` are those of cycle ``c - 4``, because they and then the bounds are
registered, and ``rst_n`` sets both bounds to 0.
With derived thresholds, an inner symbol of the early tap is unreliable when
``y`` lies closer than ``(3 S) >> 3`` to a threshold.

The test also sums the ``P`` of the updates made at the edges ending the
cycles of a window into ``D``. A timer counts the cycles of the current
state from 0, and restarts at every bin of the frequency search and at the
path move in MLSE enable. A window ends in every cycle in which the low
``SEQ_LOCK.WIN_LOG2`` bits of the timer are all 1, and its count covers the
cycles since the timer restarted or the last window ended, including this
one. A window is good when its count is at most ``SEQ_LOCK.THRESH`` and
``|D|`` is at most ``4096 * SEQ_LOCK.DRIFT``, with ``DRIFT`` taken in the
cycle before (0 in the first cycle after ``rst_n``). Counts of 0 in the
fields of ``SEQ_TIME`` and ``SEQ_LIMIT``, and a ``BINS`` of 0, act as 1.

A loop that slips with the wrong frequency in its integrator moves ``P``
very little, and with a small reliability margin few flags are 0. The
bounds do not depend on ``SLICER_CFG.MARGIN`` or ``MLSE_CFG.MARGIN``, and
``y`` leaves them for part of every slip, so the count detects it. The
bounds need a preset whose levels lie near the slicer's scale, and a
shadow set whose levels lie near ``ADAPT_INIT.SCALE`` when the sequencer
commits it.

The reset ``THRESH`` of 1229 is 15 % of the positions of a window at the
reset ``WIN_LOG2``. At the BER point of the long profile the bit-true model
counts about 12 % of the early-tap positions of a lane at the right
frequency, and more than 23 % in a wrong search bin.

With ``SLICER_CFG.FOLLOW`` and ``SEQ_CTRL.TRACK`` at their reset values the
slicer takes ``L``, which follows the scale tracker, so no scale setting
depends on the channel. A host that does not use them programs
``SLICER_CFG.SCALE`` with ``DP_CTRL.THR_DERIVED`` to the level scale of the
presets' output and ``ADAPT_INIT.SCALE``. Under host ownership the host also
loads the shadow bank, which the sequencer commits at MLSE enable. The
other loop registers can keep their reset values at ``LANE_WIDTH`` 224. At a
smaller width, ``SEQ_FREQ.STEP`` is scaled by ``LANE_WIDTH / 224`` to keep
30 ppm per bin, and every shift of ``CDR_GAIN`` is lowered by
``log2(224 / LANE_WIDTH)`` rounded, which keeps the loop bandwidth.

Transitions
~~~~~~~~~~~

The transitions are taken at the edge ending the cycle named. ``COUNT`` below
is the effective ``SEQ_RANK.COUNT``, where 0 acts as 1 and a value above 4
acts as 4.

- Any state goes to disabled in the cycle after ``AUTO``, ``LANE_EN`` or
  ``rst_n`` is low. Disabled goes to wait for signal when all three are high.
- Wait for signal goes to preset ranking in a cycle with ``STATUS.LOS`` at 0
  when ``COUNT`` is 2 or more, and to frequency search otherwise.
- Preset ranking goes to frequency search after its last slot.
- Frequency search tries bins ``k = 0`` to ``BINS - 1`` with the presets
  0, +STEP, -STEP, +2 STEP, -2 STEP and so on, that is
  ``ceil(k/2) STEP`` with the sign + for odd ``k``. ``STEP`` is unsigned,
  and a preset beyond the signed 16-bit range of ``F`` saturates to that
  range. The bins are tried with FFE preset ``order[0]``, then with
  ``order[1]`` and so on up to ``order[COUNT - 1]``. A bin ends with its
  ``DWELL``-th window or with an early fail. A good last window goes to
  phase lock. Otherwise the next bin starts, after the last bin of an FFE
  preset the search starts again at bin 0 with the next one, and after the
  last bin of the last FFE preset a relock follows.
- Phase lock goes to FFE training at the end of the ``LOCK_GOOD``-th good
  window in a row, and relocks at the end of window ``PHASE_TIMEOUT`` when
  it has not.
- FFE training ends with its ``TRAIN``-th window. A good last window goes to
  MLSE enable when ``SEQ_CTRL.MLSE`` is 1 and to locked otherwise, and a bad
  one relocks.
- MLSE enable fills for 64 cycles (timer 0 to 63) and then moves the path,
  and the timer restarts. It ends with the first window from the
  ``MLSE``-th after the move on that ends in a cycle in which the adaptation
  engine is not in its acquisition gear. A good last window goes to locked,
  and a bad one relocks.
- Locked relocks at the end of the ``LOL_COUNT``-th bad window in a row. With
  ``SEQ_CTRL.PRBS_LOL`` at 1, a window that ends while ``STATUS.PRBS_LOCK`` is
  0 counts as bad.
- Every state from preset ranking to locked relocks in a cycle with
  ``STATUS.LOS`` at 1. Every state except disabled relocks in a cycle with a
  ``SEQ_CMD.RELOCK`` write.

When several of these meet in one cycle, only one acts. Disabling wins over
everything else, then loss of signal, then ``SEQ_CMD.RELOCK``, then the
transition of the state, so a cycle starts at most one relock and records
the cause of the one that acted.

A relock enters wait for signal, counts in ``SEQ_RELOCKS``, records its
cause and sets ``IRQ_STATUS.RELOCK``. Wait for signal entered from disabled
is an acquisition start too, with no count. Disabled and locked have no
timeout, and wait for signal waits as long as loss of signal lasts. Every
other state leaves within a bound set by the registers. Preset ranking lasts
``COUNT * 2**(LOG2 + 1)`` cycles unless it relocks, and frequency search at
most ``COUNT * BINS * DWELL * 2**WIN_LOG2`` cycles, each with the effective
field values.

Preset ranking
~~~~~~~~~~~~~~

Ranking has ``COUNT`` slots of ``2**(LOG2 + 1)`` cycles, where ``LOG2`` is
``SEQ_RANK.LOG2`` limited to 4 to 10. The timer restarts at ranking entry,
and slot ``i`` covers the timer values ``i * 2**(LOG2 + 1)`` to
``(i + 1) * 2**(LOG2 + 1) - 1``. In the first cycle of slot ``i`` the
sequencer requests a preset load of preset ``i``. In every cycle ``c`` of
the second half of the slot, where timer bit ``LOG2`` is 1, it adds the
lock-test count of cycle ``c`` to the score of preset ``i``. The first half
covers the time the loaded set takes to reach the lock test. A score
saturates at 65,535. The edge entering ranking and ``rst_n`` clear the
scores, and ``SEQ_SCORE01`` and ``SEQ_SCORE23`` read them at any time. Ranking
ends at the edge ending the cycle whose timer is the last of slot
``COUNT - 1``. The end compare is an inequality, so a smaller ``COUNT`` or
``LOG2`` written during ranking ends it in the next cycle.

The search order is formed at that edge from the scores that include the
count of the last cycle. The ranked presets 0 to ``COUNT - 1`` come first in
ascending score, with ties to the lower index, and the presets that were not
ranked follow in index order. When ``SEQ_STATUS.LAST_VALID`` is 1, preset
``LAST`` moves to the front and the others keep their order.
``SEQ_STATUS.ORDER`` reads the order from the first cycle of frequency
search. The edge from wait for signal into frequency search and ``rst_n``
clear the order, so a search entered without a ranking runs preset 0 alone.

In ranking, clock recovery makes no loop update and turns the phase by whole
codes at every update edge (section 4.2), so every preset is scored over all
sampling phases. The scale tracker runs, and ``L`` follows it, as in
frequency search and phase lock.

Search over the ranked order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the first cycle of bin 0 of each FFE preset in the search, the sequencer
requests a preset load of that preset, ``order[k]`` for the ``k``-th. The
first one is loaded in the first cycle of frequency search, also when
``COUNT`` is 1. ``F`` takes the bin-0 preset as at every bin start.
``SEQ_STATUS.PRESET`` is the preset of the last preset load request, from
the cycle after the request. ``rst_n`` clears it.

Early fail
~~~~~~~~~~

A wrong preset or bin often shows a high count long before the bin ends.
While ``SEQ_EARLY.THRESH`` is above 0 and at least ``SEQ_EARLY.START``
windows of the current bin have ended, a bin of the frequency search fails
in the first cycle whose running window count exceeds ``THRESH``. The
running count is the count of the current window so far, including this
cycle's contribution, that is, the value the window end compares with
``SEQ_LOCK.THRESH``. That cycle acts as the end of a bad last window, even
when it also ends a good one. It starts the next bin or the next FFE
preset, or it relocks with cause search, and the timer and the window count
restart. A ``THRESH`` of 0 turns early fail off.

Last locked preset
~~~~~~~~~~~~~~~~~~

At the edge entering locked, the preset in use (``SEQ_STATUS.PRESET``) is
recorded as ``SEQ_STATUS.LAST``, and ``LAST_VALID`` is set. ``rst_n`` clears
both. The preset load in the first cycle of wait for signal loads ``LAST``
when ``LAST_VALID`` is 1 and preset 0 otherwise, and the ranking moves
``LAST`` to the front of the order.

Bank hold
~~~~~~~~~

The sequencer holds the active bank while it acquires. Its hold flag is a
register output that is 1 in exactly the cycles whose state is wait for
signal, preset ranking, frequency search, phase lock or FFE training, and 0
in disabled, MLSE enable and locked. ``STATUS.SEQ_BANK`` reads it, and the
commits that it refuses are given in section 3.3.

Actions
~~~~~~~

The sequencer acts as given in the following table.

================================================  ==========================================================
Cycle                                             Action
================================================  ==========================================================
First cycle of wait for signal                    Preset load request of ``LAST`` or preset 0, ``F``
                                                  cleared, early tap, slicer path
First cycle of ranking slot ``i``                 Preset load request of preset ``i``
Second half of ranking slot ``i``                 Lock-test count added to score ``i``
First cycle of bin 0 of FFE preset ``order[k]``   Preset load request of ``order[k]``
First cycle of every frequency search bin         ``F`` preset to the bin
First cycle of MLSE enable                        MLSE on. Under adaptation ownership level table
                                                  ``INIT`` from ``L`` and ``ADAPT_INIT.ALPHA``. Under
                                                  host ownership shadow commit request, ``LA`` loaded
                                                  with ``256 * ADAPT_INIT.SCALE``
Cycle 11 of MLSE enable, under host ownership     Level table ``INIT`` from ``L`` and ``ADAPT_INIT.ALPHA``
Cycle 64 of MLSE enable, and later                Path select on the MLSE, clock recovery on the late tap
Locked                                            ``STATUS.LOCKED``, the ``tuser`` lock bit
================================================  ==========================================================

A request of the sequencer in cycle ``c`` is decided in cycle ``c`` like a
host request (section 3.3), so a preset load applies to vector ``c + 2`` and
cancels every other commit pending or requested in cycle ``c``. The MLSE runs
in every cycle from the first cycle of MLSE enable to the last cycle of
locked. The path request of cycle ``c`` applies to vector ``c + 1`` and later.
The level table ``INIT`` of the sequencer acts like a host ``INIT`` in the
same cycle, and wins over one. While the sequencer is not disabled,
``MLSE_CTRL.ENABLE`` and ``DP_CTRL.PATH_MLSE`` are ignored, and
``STATUS.LOCKED`` is 1 exactly in locked. ``SEQ_LOCK_TIME`` holds the first
cycle in locked minus the first cycle of wait for signal, for the last
acquisition that reached locked.

Cold start
----------

A host that does not know which channel is connected brings the lane up with
the settings below, which are the same for every channel profile. The reset
sets of the preset list are the cold-start presets, so the host writes no
preset, and the sequencer ranks the four sets at every acquisition. Every
other register keeps its reset value, and the host writes ``UPDATE.APPLY``
after the shadowed fields and before the lane enable. With
``SLICER_CFG.FOLLOW`` and ``SEQ_CTRL.TRACK`` at their reset values of 1 the
slicer and ``L`` follow the scale tracker, so no scale is programmed.

==================================  ==================================================
Setting                             Value
==================================  ==================================================
``SLICER_CFG.MARGIN``               25
``DP_CTRL.THR_DERIVED``             1
``LOS_THRESH.LOW``                  16
``LOS_THRESH.HIGH``                 24
``CTRL.COEF_OWNER``                 1
``SEQ_CTRL.AUTO``                   1
``CTRL.LANE_EN``, ``OUT_EN``,       1, written last
``PRBS_EN``
==================================  ==================================================

The LOS levels lie between the mean ``|c|`` of about 4 to 7 LSB that the
channel profiles give without a signal and the 43 to 63 LSB they give with
one.

TI-ADC calibration
==================

The calibration unit ``dm_tical`` equalizes the 32 ADC slices in the
background. It measures the corrected samples at the ingress output, the
samples the FFE sees, and moves the ingress offset and gain of every slice and
the ``skew_trim`` code of every slice by small sign steps. The loop is closed,
so every measurement already contains the corrections in use. The unit drives
the corrections while ``CAL_CTRL.ENABLE`` is 1. While it is 0 the ingress
takes its offset and gain from ``INGRESS_SLICE`` and ``skew_trim`` follows
``SKEW_TRIM``. ``INGRESS_SLICE.ALIGN`` applies in both cases.

Each slice is estimated from one sample per vector, positions 0 to 31, as
follows.

=======  ============================================================  ====================================
Value    Measure                                                       Drives
=======  ============================================================  ====================================
Offset   Sum of the error ``e`` of the slice's samples                 Ingress offset, toward a zero sum
Gain     Sum of ``|x|``, against the mean over the updating slices     Ingress gain, toward equal sums
Skew     Correlation of ``e`` with the signs of the two neighbours     ``skew_trim``, toward equal sums
=======  ============================================================  ====================================

The estimates are relative where they can be, and the common mode of the gains
and trims is removed on every update, so neither can random-walk into its
limits.

Ports
-----

The ports of ``dm_tical`` are listed below. The unit is placed beside the
FFE input and takes the lane width as its parameter ``LANES`` (default 224).

================  =====================  ===============================================
Port              Type                   Description
================  =====================  ===============================================
``clk``           in                     Lane clock
``rst_n``         in                     Lane reset, synchronous, active low
``samples``       ``dm_sample_if.snk``   Corrected vector at the ingress output
``los``           in                     ``STATUS.LOS``
``csr``           ``dm_tical_csr_if``    Settings and status (``tical`` modport)
``cal``           ``dm_cal_if.cal``      Enable, offset, gain and trim per slice, rail flags
================  =====================  ===============================================

Cycles below are cycles at the unit input. Vector ``v`` of the ADC port is
there in cycle ``v + 4``.

Terms
-----

The vector at the input in cycle ``u`` gives one term per slice ``s`` in
cycle ``u + 1``. Its sample ``x`` is position ``s``. The neighbour before
is position ``s - 1``, or for slice 0 the last position of the vector of
cycle ``u - 1``. The neighbour after is position ``s + 1``, or for slice 31
position 32, which at a width of 32 is position 0 of the vector of cycle
``u + 1``. The terms are valid when the input was valid and ``rst_n`` high in
cycles ``u - 1``, ``u`` and ``u + 1``.

The sample is decided against the thresholds ``-2L``, 0 and ``2L`` into
``a`` of -3, -1, +1 or +3, a sample on a threshold taking the upper level,
and its error is ``e = x - L a``. ``L`` is the decision level of the unit
(``CAL_STATUS.LEVEL``), or 0 when ``CAL_CTRL.DECIDED`` is 0, in which case
``e = x``. The skew term ``d`` is ``e`` when the neighbour after is at least
0 and the neighbour before is negative, ``-e`` in the opposite case, and 0
when both have one sign. A slice that samples late makes its sum of ``d``
larger than that of the other slices. A hit is a term whose sample came
from a rail code at the ADC port (see Ingress) or has ``|x|`` at least
``CAL_SAT.LEVEL``, the level being read in the cycle of the term.

The decided error removes most of the data from the offset and skew
estimates, so they settle with much shorter windows. It needs an eye that
is open at the ADC. On a channel as long as the long
profile the decisions are wrong too often, and ``DECIDED`` must be 0 with a
longer window.

Period
------

A period counter ``t`` is 0 in the first cycle after ``rst_n`` and counts
every cycle. With ``N = 2**WIN_LOG2`` (``WIN_LOG2`` from ``CAL_CTRL`` in the
cycle with ``t = 0``, below 4 taken as 4), cycles ``t = 0`` to ``N - 1``
accumulate and cycles ``N`` to ``N + 71`` process. The update is made at the
edge ending cycle ``t = N + 71``, and ``t`` returns to 0. A period is
``N + 72`` cycles.

In every accumulation cycle each slice adds its valid term to four sums,
which start from 0 at ``t = 0``: ``E[s]`` of ``e``, ``M[s]`` of ``|x|``,
``D[s]`` of ``d`` and ``H[s]`` of hits.

In the cycle with ``t = N`` the unit takes ``CAL_CTRL``, ``CAL_SAT.COUNT``
and the ``MANUAL`` bits for the whole update. ``DECIDED`` and
``CAL_SAT.LEVEL`` are not held, and act in the cycle of each term. Slice
``s`` is saturated when ``H[s] > COUNT``, so ``COUNT`` must be below ``N``
for a slice to be flagged at all. The update is made when ``ENABLE`` is 1,
``FREEZE`` is 0 and ``los`` was 0 in every accumulation cycle of the period.

Update
------

Each correction is kept as a state with four fraction bits, 16 times the
port value. The port carries ``(state + 8) >> 4``. The state ranges are
-2048 to 2032 for the offset, 0 to 16368 for the gain and -512 to 496 for
the trim, so rounding never leaves the port range.

A slice updates its offset when ``OFFSET_EN`` is 1 and it is neither
saturated nor manual, and its gain under ``GAIN_EN`` on the same terms. It
updates its trim under ``SKEW_EN`` when, in addition, neither neighbour
(``s - 1`` and ``s + 1`` modulo 32) is saturated. With ``nG`` and ``nT`` the
numbers of slices that update their gain and their trim, and the sums taken
over those slices, the steps are::

    offset' = offset - sign(E[s]) * 2**OFFSET_STEP
    gain'   = gain   - sign(nG * M[s] - sum M) * 2**GAIN_STEP
    trim'   = trim   - sign(nT * D[s] - sum D) * 2**TRIM_STEP

where ``sign`` is +1, 0 or -1. The common mode is then removed over the
same slices with the constant table ``R[n] = round(4096 / n)``::

    qG = (sum (gain' - 8192) * R[nG] + 2048) >> 12
    qT = (sum trim' * R[nT] + 2048) >> 12
    gain  = clamp(gain' - qG)
    trim  = clamp(trim' - qT)
    offset = clamp(offset')

Shifts are arithmetic. Slices that do not update keep their state. After
every update the mean gain state of the updating slices is 8192 (512 at the
port) and their trim states sum to zero, each within half a state LSB per
slice. The ports may differ from that by the rounding of each slice.

At every update edge, made or not, ``CAL_SATURATED`` takes the saturated
slices, ``CAL_UPDATES`` counts the update when it is made by the
``CAL_CTRL`` taken at ``t = N``, even if every slice is masked or loads its
state at that edge, and the decision level becomes::

    L = min(127, (sum over all 32 slices of M[s]) >> (WIN_LOG2 + 6))

with the ``WIN_LOG2`` of the period, taken at ``t = 0``. This is half the
mean ``|x|``, the level spacing of a PAM4 eye.

Loads, manual slices and freeze
-------------------------------

In every cycle with ``t < N`` and in the cycle with ``t = N + 71``, each
slice whose ``CAL_SLICE.MANUAL`` is 1, and every slice while ``ENABLE`` is
0, loads its state from ``CAL_SLICE`` (16 times the register value). A load wins over the update at the same
edge. A manual slice therefore carries its register values on the ports,
takes no part in any sum or mean, and starts from them when ``MANUAL`` is
cleared. A register change made during processing waits for the update
edge, at most 72 cycles. ``FREEZE`` stops the updates while the periods,
the saturation status and the level carry on.

A state change at the edge ending cycle ``c`` applies to ADC vector
``c + 2`` and later, for the ingress corrections and for ``skew_trim``
alike, so every vector is corrected with one set.

Saturation
----------

A slice stuck at or near an ADC limit gives no useful estimate and corrupts
the skew terms of both neighbours. While it is saturated its own offset,
gain and trim hold, the trims of its two neighbours hold, and it is left out
of the gain mean and of both common-mode removals. The other slices carry
on. A slice stuck at a rail gives a hit in every term from its raw code,
whatever its offset and gain corrections. ``CAL_SAT.LEVEL`` adds slices
stuck near a rail and must sit above the largest corrected sample of a
healthy slice. The defaults suit the channel profiles, whose outer levels
are near 108 LSB.

Resets
------

``rst_n`` restarts the period and clears the sums, the saturation status,
``CAL_UPDATES`` and ``L``. An update in progress is dropped. In every cycle
with ``rst_n`` low the correction state of every slice is offset 0, gain 512
and trim 0, whatever ``CAL_SLICE`` holds, and the loads above start in the
first cycle after it. With ``ENABLE`` at 1 the ingress and ``skew_trim``
therefore carry these values until the first update, except on manual
slices, which load their own values in that first cycle. ``presetn`` resets
the registers, so ``ENABLE`` is 0 and every slice loads offset 0, gain 512
and trim 0.

Convergence
-----------

From random slice mismatches of up to 3 LSB of offset, 4 % of gain and
0.02 UI of skew, calibration must converge within the cycles of the
following table to residuals, against the channel's own mismatches, within
its limits.

=========  ========  =============  ========  =========  ==========  ==========
Profile    DECIDED   WIN_LOG2       Offset    Gain       Skew        Cycles
=========  ========  =============  ========  =========  ==========  ==========
short      1         12             1.0 LSB   1.0 %      4/1024 UI   292,000
jittery    1         12             1.0 LSB   1.0 %      4/1024 UI   292,000
long       0         15             1.0 LSB   1.0 %      10/1024 UI  1,314,000
=========  ========  =============  ========  =========  ==========  ==========

Acquisition uses steps of one port LSB (``STEP`` 4) and tracking steps of
1/8 LSB, or 1/4 LSB on the long profile. The cycles are those of 30
acquisition and 40 tracking periods, or 16 and 24 on the long profile,
counted from the write that sets ``ENABLE``.

Monitor
=======

The monitor watches the lane and never acts on it. It keeps a histogram of
FFE outputs from the early tap, estimates the SNR from the late tap against
the target of section 4.1, compares the slicer decisions with the final
decisions of the same vector, and counts reliability, symbol and link
events. Software reads the counters and the SNR result as one set through a
snapshot, and reads the histogram bin by bin once a collection has ended.

Ports
-----

The module ``dm_monitor`` has the following ports. All are synchronous to
``clk``, and the lane width is its parameter ``LANES`` (default 224).

=================  =====  ==============================  ===================================================
Port               Dir    Width                           Description
=================  =====  ==============================  ===================================================
``clk``            in     1                               Lane clock
``rst_n``          in     1                               Lane reset, synchronous, active low
``early_tap``      in     ``dm_decision_if.snk``          Slicer output, vector ``v`` in cycle ``v + 10``
``late_tap``       in     ``dm_decision_if.snk``          Path select output, vector ``v`` in cycle ``v + 60``
``target``         in     ``dm_target_if.unit``           ``L`` and ``alpha`` of the adaptation engine
``merges``         in     ``clog2(LANES/32 + 1)``         MLSE merge events in this cycle
``relock``         in     1                               A relock started in this cycle
``los_event``      in     1                               Loss of signal was asserted in this cycle
``csr``            --     ``dm_monitor_csr_if.monitor``   Settings, commands and readback
=================  =====  ==============================  ===================================================

The early tap's ``rel`` and ``mlse`` are not used. In the lane,
``merges`` is the merge count of the vector on ``mlse_out`` in the same
cycle, ``relock`` is 1 in the first cycle of wait for signal after every
relock (the cycle after a ``SEQ_CMD.RELOCK`` access), and ``los_event`` is 1
in the first cycle in which ``STATUS.LOS`` reads 1.

Histogram
---------

The histogram has 256 bins of 32 bits. A collection starts with
``MON_CMD.HIST_START`` in cycle ``t`` and takes ``HIST_CFG`` and ``HIST_POS``
as they are in that cycle. The bins are cleared in cycles ``t + 1`` to
``t + 128``, and the collection runs from cycle ``t + 129``.

In every cycle of the collection in which the early tap carries a valid
vector, one output ``y[p]`` of that vector is taken. The position ``p`` is
``FIRST`` for the first sample, and after each sample becomes ``p + STRIDE``,
or ``FIRST`` when ``p + STRIDE`` is above ``LAST``. ``FIRST`` and ``LAST``
above ``LANE_WIDTH - 1`` act as ``LANE_WIDTH - 1``. With ``FIRST`` above
``LAST`` or a ``STRIDE`` of 0, every sample is taken at ``FIRST``. With a
``STRIDE`` of 32 and ``FIRST`` below 32, the histogram sees one ADC slice.
The sample adds 1 to bin::

    b = min( max( floor((y - BASE) / 2**SHIFT), 0 ), 255 )

so samples below ``BASE`` land in bin 0 and samples above the range in bin
255. The collection ends with its ``2**LOG2``-th sample. When that sample is
taken in cycle ``s``, ``HIST_STATUS.STATE`` reads FLUSH in cycles ``s + 1`` to
``s + 4`` and DONE from cycle ``s + 5``. A count cannot overflow, since
``LOG2`` is at most 31.

``HIST_DATA`` returns the bin named by ``HIST_INDEX`` while the state is DONE,
and 0 in every other state. Each read of ``HIST_DATA`` then advances
``HIST_INDEX`` by one, modulo 256, whatever the state, so the 256 bins are read
with one write of ``HIST_INDEX`` and 256 reads. Strictly, ``HIST_DATA`` in
cycle ``n`` is the bin named by ``HIST_INDEX`` in cycle ``n - 1``, which an
APB read always meets because its setup phase precedes the access phase.

A new ``HIST_START`` ends the running collection at once and starts over.
``rst_n`` returns the histogram to IDLE and ``HIST_INDEX`` to 0. The states
follow.

=====  ========  ====================================================
Value  State     Meaning
=====  ========  ====================================================
0      IDLE      No collection since ``rst_n``
1      CLEAR     Bins being cleared, 128 cycles
2      COLLECT   Samples being taken
3      FLUSH     Last samples being written to the bins
4      DONE      Bins complete and readable
=====  ========  ====================================================

SNR estimate
------------

The estimator takes one sample from every valid late-tap vector, at a
position ``p`` that starts at 1 after ``rst_n`` and steps through 1 to
``LANE_WIDTH - 1`` and back to 1. With ``y = y[p]``, ``a = sym[p]`` and
``a' = sym[p-1]`` as level values, and ``L`` and ``alpha`` from ``target`` in
the same cycle::

    t = round(L (256 a + alpha a') / 256)
    S = sum of t**2
    E = sum of (y - t)**2

The rounding of ``t`` is that of section 1, so a tie rounds up. The sums run
over windows of ``2**LOG2`` consecutive samples. ``LOG2`` is ``SNR_CFG.LOG2``
in the cycle of the window's first sample, and values below 4 act as 4 and
values above 24 as 24. Windows follow one another without gaps from the first
sample after ``rst_n``. ``S`` and ``E`` are exact, since every term is below
``2**24``.

When the last sample of a window is on the late tap in cycle ``c``, its
``S``, ``E`` and dB value replace the result set, and the window count
``SNR_RESULT.WINDOWS`` is incremented (modulo ``2**16``), all at the edge
ending cycle ``c + 12``. The window is dropped if ``rst_n`` is low in any
cycle from ``c`` to ``c + 12``. ``rst_n`` clears the sums, the position, the
window and the result set.

The dB value ``DB`` is signed, in units of 1/256 dB, and satisfies::

    | DB / 256 - 10 log10(S / E) | <= 0.01

It is 32767 when ``E`` is 0 and -32768 when ``S`` is 0 and ``E`` is not,
and it saturates to these values. It is computed without a divider as
``10 log10(2) (log2 S - log2 E)``, each logarithm from the position of the
leading one and a 16-segment linear interpolation of the mantissa. Against
double-precision sums with unrounded targets ``L (a + alpha a' / 256)``,
``DB`` also carries the rounding of ``t``, which in windows of at least 256
samples with an error power of at least 64 per sample stays below 0.1 dB.

Counters and snapshot
---------------------

The monitor keeps seven counters of 32 bits. Each saturates at ``2**32 - 1``
and is cleared by ``rst_n`` and by ``MON_CMD.CLEAR``. A vector on the late tap
in cycle ``c`` is counted at the edge ending cycle ``c + 3`` when ``rst_n`` is
high from cycle ``c`` to ``c + 3``. An event input in cycle ``t`` is counted at
the edge ending cycle ``t + 1`` when ``rst_n`` is high in cycles ``t`` and
``t + 1``. The counters follow.

===================  ===================================================================
Counter              Increment
===================  ===================================================================
``VECTORS``          1 for every valid late-tap vector
``LOW_REL``          Positions of a valid late-tap vector with ``rel`` at 0
``MLSE_VECTORS``     1 for every valid late-tap vector with ``mlse`` at 1 whose early-tap
                     copy was seen
``DISAGREE``         Positions of such a vector whose ``sym`` differs from the early tap
``MERGES``           The value of ``merges``
``RELOCKS``          1 for every cycle with ``relock`` at 1
``LOS_EVENTS``       1 for every cycle with ``los_event`` at 1
===================  ===================================================================

The early-tap copy of the late-tap vector in cycle ``c`` is the early tap in
cycle ``c - 50``. It was seen when the early tap was valid in that cycle and
``rst_n`` was high in every cycle from ``c - 50`` to ``c - 1``.

The counters themselves are not readable. ``MON_CMD.SNAPSHOT`` in cycle
``t`` copies every counter as it is in cycle ``t``, together with the SNR
result set, into the readable registers at the edge ending cycle ``t``, so
software reads one consistent set. The readable registers change only on a
snapshot and on ``rst_n``, which clears them.

A ``CLEAR`` in cycle ``t`` acts at the edge ending cycle ``t``, and an
increment at that edge is lost. Increments that reach the counters at later
edges count toward the new interval, even when their vector was on the late
tap before the clear. ``SNAPSHOT`` and ``CLEAR`` in one write capture the
values before the clear, so the increment of that edge is the only one
missing from the two intervals.

Resets
======

``rst_n`` and ``presetn`` are synchronous to ``clk``, active low, and
independent. The table gives what each one does alone.

=======================  ========================================  ========================================
Item                     ``rst_n`` low                             ``presetn`` low
=======================  ========================================  ========================================
Data path registers      Cleared, samples read as 0                Run on
ADC samples              Not accepted                              Accepted
Output FIFO              Emptied, ``m_axis_tvalid`` low            Drains, since ``OUT_EN`` clears
``m_axis_tready``        Ignored                                   Honoured
APB                      Transfers complete                        ``pready`` low, no transfer completes
Register contents        Kept                                      Reset to their defaults
Coefficient banks        Kept                                      Reset to the identity set
Lane status, counters    Reset                                     Kept (``IRQ_STATUS`` is reset)
``pi_code``, trims       ``pi_code`` follows ``PI_MANUAL``, since  Reset to 0
                         the sequencer is disabled.
                         ``skew_trim`` follows ``SKEW_TRIM``, or
                         carries trim 0 while ``CAL_CTRL.ENABLE``
                         is 1
=======================  ========================================  ========================================

With ``presetn`` low in cycle ``t``, every unit processes vector ``t + 2``
and later with the reset values. A vector presented before cycle ``t + 2``
can be processed partly with the old values. Settings taken at the start of a
window or a run keep their old values until the next one starts, as given for
the loss-of-signal windows, the SNR window, a histogram collection and a
calibration period.

Samples presented while ``rst_n`` is low count as raw samples of 0 where
alignment reaches back to them, and as corrected samples of 0 where the FFE
window does. The first vector accepted is the
one presented in the first cycle with ``rst_n`` high, and its beat leaves 63
cycles later with the gap bit set.

During ``rst_n`` the register file works, but a request that needs the lane is
refused with ``PSLVERR``. These are a host commit and a preset publish.

Eight-State Build
=================

The lane has the build parameter ``MLSE_STATES``, 4 by default or 8. The
eight-state build decides on the target ``1 + alpha D + beta D^2`` with the
trellis of the MLSE section, and every other unit that uses the target or the
level table follows it as given here. Everything not named in this section is
the same in both builds, in particular the ports, the latencies, the
sequencer states and actions, the coefficient banks and the decoder. With
``beta`` at 0 the eight-state lane decides as its own bit-true model does,
which is not bit-equal to the four-state build, because the trellis differs.

Symbols are the level values -3, -1, +1 and +3 below, with ``a = sym[p]``,
``a' = sym[p-1]`` and ``a'' = sym[p-2]`` at position ``p``.

Target
------

The target of every loop is::

    t = round(L (256 a + alpha a' + beta a'') / 256)

The adaptation engine holds ``beta`` as the accumulator ``BA``, signed with 8
integer and 8 fraction bits, and the loops use ``beta = BA >> 8`` (an
arithmetic shift), where 256 is a ``beta`` of 1.0. ``BA`` is loaded like
``AA``. It is cleared at every edge ending a cycle in slicer mode and loaded
with ``256 * ADAPT_INIT.BETA`` at the edge ending the first cycle of MLSE
mode, so ``beta`` is 0 on the slicer path under either ownership. It is
limited to -32768 to 32767. In the four-state build ``beta`` is 0 in every
cycle.

Level table
-----------

The table has 64 entries, at index ``16a + 4a' + a''`` with ``a``, ``a'`` and
``a''`` the symbol numbers 0 to 3. ``INIT`` loads::

    E[16a + 4a' + a''] = sat16( (L * (256 lev(a) + alpha lev(a') + beta lev(a'')) + 2) >> 2 )

with ``beta = LEVEL_INIT.BETA`` for a host ``INIT`` and ``ADAPT_INIT.BETA``
for the sequencer's. ``presetn`` resets entry ``i`` to ``4096 * lev(i >> 4)``.
The learning position steps through 2 to ``LANE_WIDTH - 1`` and back to 2,
starting at 2 after ``rst_n``, and updates entry
``16 sym[p] + 4 sym[p-1] + sym[p-2]``. Each entry is then updated a quarter
as often as in the four-state build, so in every cycle ``c`` in which the
acquisition gear is active the update takes ``min(STEP + 2, 7)`` in place of
``STEP``, with ``STEP`` and the gear of cycle ``c``. Every other rule of the
level estimator holds.

The bit-true model at full width, seed 1, 0 ppm, with every other register
at reset (``build/model/run_loops --states 8``) shows why. With ``STEP`` 5
the long profile did not lock, because the table lags ``alpha`` and
``beta`` through MLSE enable, and with ``STEP`` 7 in every cycle it locked
at 24,129 cycles but the short and jittery BER after lock rose by about
20 % (2.1e-4 and 2.9e-4 against 1.8e-4 and 2.5e-4). The MLSE and clock recovery read the 64 rounded entries
``T[i]``.

Clock recovery
--------------

On the late tap the expected value is ``d[p] = T[16 a[p] + 4 a[p-1] + a[p-2]]``.
Indices -1 and -2 take the last and the second last symbol of the previous
valid vector on the selected tap, carried like the other values and cleared
by ``rst_n``. The early tap, the loop and the reset gains are those of the
four-state build. The MLSE pipeline has the same depth in both builds, so
the late-tap loop delay is the same.

Lock test
---------

On the late tap the target of the lock test is
``t = round(S (256 a[p] + A a[p-1] + B' a[p-2]) / 256)`` with ``B'`` the
``beta`` of the loops, and ``a[-2]`` is the second last symbol of the previous
valid vector on the selected tap (symbol 0 after ``rst_n``). On the early
tap ``B'`` is 0. The bounds, their timing and the counts are unchanged.

Adaptation
----------

The position ``p(v)`` steps through 2 to ``LANE_WIDTH - 1`` and back to 2,
starting at 2 after ``rst_n``. The error sign ``s`` of an update uses the
target above, the step of ``LA`` takes ``sign(256 a + alpha a' + beta a'')``,
and ``s'`` of the ``alpha`` step takes ``sym[p-3]`` as its ``beta`` term and
needs ``p`` of at least 3. The immediate tap update leaves out taps ``C - 1``
to ``C + 2``.

``beta`` steps beside ``alpha``. On the right target the error of the FFE
output is uncorrelated two symbols apart, so the step is the sign product of
the errors at ``p`` and ``p - 2``. At an update in cycle ``c`` that makes an
``alpha`` step decision (MLSE mode, not its first cycle, ``ALPHA_EN`` at 1, an
MLSE vector) with ``p`` of at least 4, the engine also takes the error sign
``s''`` of position ``p - 2`` from ``y[p-2]``, ``sym[p-2]``, ``sym[p-3]`` and
``sym[p-4]`` with the same ``L``, ``alpha`` and ``beta``, and decides
``e = -s s''``. At the edge ending cycle ``c + 1`` it takes
``BA = clamp(BA + e M)`` with the ``M`` of the ``alpha`` step. A load of
``BA`` wins over the step. ``ALPHA_EN`` enables both steps, and the
acquisition gear applies to both.

Every full step of ``BA`` pulls tap ``C + 2`` by the main tap times the step,
as a full step of ``AA`` pulls tap ``C + 1``. Tap ``C + 2`` then takes its
own update and the pull one edge late, by the rule given for tap ``C + 1``
with ``e`` in place of ``d``. There is no tap ``C + 2`` when ``C`` is 30 or
31.

With ``ADAPT_CTRL.DITHER`` at 1, the dither acts on ``AA`` and ``BA`` in
turn. Its first phase steps ``AA``, and the first round counts and decides
on ``AA``. Ramp down steps the accumulator of the round. In the ramp up
phase, the first four cycles step the accumulator of the round up by 256 and
the last four step the other one up by 256, and the turn passes to the other
accumulator at the end of ramp up. A dither that returns to idle starts
again on ``AA``. While the dither runs, neither error-sign step is taken.
The ``beta`` decision is made at every update that makes an ``alpha``
decision with ``p`` of at least 4, whatever the value of ``d``.

Monitor
-------

The SNR estimate uses the target above, and its position steps through 2 to
``LANE_WIDTH - 1`` like that of the level estimator. With ``beta`` the error
term can reach about 2**25 at extreme settings (``L`` 511, ``alpha`` 255,
``beta`` 127), so ``E`` is exact for windows of up to 2**23 samples.

Registers
---------

The build adds the ``BETA`` fields of ``ADAPT_INIT``, ``ADAPT_TARGET`` and
``LEVEL_INIT``, and ``MLSE_CTRL.STATES`` reads the build's ``MLSE_STATES``.
In the four-state build the ``BETA`` fields read 0 and ignore writes.

The 64 entries are read and written through ``LEVEL_WIDE[64]`` at 0xB00 to
0xBFC, by the rules of ``LEVEL_TABLE``. ``LEVEL_TABLE[16]`` at 0x780 stays
in both builds and reaches entries 0 to 15. In the four-state build entries
0 to 15 of ``LEVEL_WIDE`` are the 16 entries of ``LEVEL_TABLE`` and entries
16 to 63 read 0 and ignore writes. Addresses of the range 0xB00 to 0xBFC
are mapped in both builds, and in both ``LEVEL_TABLE`` and entries 0 to 15 of
``LEVEL_WIDE`` name the same entries. A write to ``MLSE_CTRL`` leaves
``STATES`` unchanged and completes without an error.

Registers
=========

Conventions
-----------

The register file is an APB4 slave with zero wait states. ``pready`` is high
in every access phase while ``presetn`` is high. ``paddr[1:0]`` and ``pprot``
are ignored. Reads return data in the access phase.

The access types are as follows.

======  ====================================================================
Type    Behaviour
======  ====================================================================
RW      Read and write. A write updates only the bytes whose strobe is set.
RO      Read only. A write completes with ``PSLVERR`` and changes nothing.
WO      Write only, each set bit is a one-cycle command. Reads return 0.
W1C     Writing 1 clears the bit. Only bytes whose strobe is set act.
======  ====================================================================

A command bit acts only when its byte strobe is set. A write with no strobe
set to a mapped address, read-only or not, completes without error and changes
nothing. An access to an address that is not in the map completes with
``PSLVERR`` and changes nothing, and reads return 0. A refused write changes
nothing at all, even where only one of its commands is refused.

A shadowed field reads back the value written. The lane uses it after the
next ``UPDATE.APPLY``. ``PRBS_EN`` and ``PRBS_CFG.BURST`` apply to vector
``t + 2`` and later for a write in cycle ``t``, without an apply. Other fields
act in the cycle after the write. Status and counter registers follow their
events within three cycles, except where sections 3 to 6 state a lag, and
those lags are exact.

Map
---

The map is 4 KB. The table lists every register.

===========  ===================  ======  =====================================
Offset       Name                 Type    Description
===========  ===================  ======  =====================================
0x000        ID                   RO      Block identifier, 0x444D_0100
0x004        CTRL                 RW      Lane control
0x008        DP_CTRL              RW      Data path control, shadowed
0x00C        UPDATE               WO      Apply shadowed fields
0x010        STATUS               RO      Lane status
0x014        IRQ_STATUS           W1C     Interrupt status
0x018        IRQ_ENABLE           RW      Interrupt enable
0x020        LOS_THRESH           RW      Loss-of-signal levels
0x024        LOS_TIME             RW      Loss-of-signal window and counts
0x030        SLICER_THR_LO        RW      Lower threshold, shadowed
0x034        SLICER_THR_MID       RW      Middle threshold, shadowed
0x038        SLICER_THR_HI        RW      Upper threshold, shadowed
0x03C        SLICER_CFG           RW      Target scale and margin, shadowed
0x040        PRBS_CFG             RW      PRBS burst threshold
0x044        PRBS_ERRORS          RO      PRBS bit errors while locked
0x048        PRBS_BEATS           RO      Vectors checked while locked
0x04C        PRBS_CTRL            WO      PRBS counter clear
0x050        OUT_STATUS           RO      Output FIFO state
0x054        OUT_DROPS            RO      Vectors dropped at a full FIFO
0x058        OUT_CTRL             WO      Drop counter clear
0x060        PI_MANUAL            RW      Phase interpolator code
0x070        COEF_CMD             WO      Commit and publish to a preset
0x074        COEF_STATUS          RO      Commit state
0x078        SHADOW_CURSOR        RW      Shadow bank cursor
0x07C        STAGING_CURSOR       RW      Staging bank cursor
0x080        ACTIVE_CURSOR        RO      Active bank cursor
0x084        PRESET_CURSOR        RO      Cursor of the selected preset
0x088        PRESET_SEL           RW      Preset selected for readback
0x100-0x17C  INGRESS_SLICE[32]    RW      Per-slice correction, shadowed
0x180-0x1FC  SKEW_TRIM[32]        RW      Per-slice skew trim
0x200-0x27C  SHADOW_COEF[32]      RW      Shadow bank taps
0x280-0x2FC  STAGING_COEF[32]     RW      Staging bank taps
0x300-0x37C  ACTIVE_COEF[32]      RO      Active bank taps
0x380-0x3FC  PRESET_COEF[32]      RO      Taps of the selected preset
0x400        CDR_CTRL             RW      Clock recovery control
0x404        CDR_GAIN             RW      Loop gains
0x408        CDR_OFFSET           RW      Detector offset
0x40C        CDR_FREQ             RO      Frequency integrator
0x410        CDR_PHASE            RO      Phase accumulator
0x500        ADAPT_CTRL           RW      Adaptation control and steps
0x504        ADAPT_INIT           RW      Initial target scale, alpha and beta
0x508        ADAPT_TARGET         RO      Current target scale, alpha and beta
0x50C        ADAPT_UPDATES        RO      Updates made
0x600        SEQ_CTRL             RW      Sequencer control
0x604        SEQ_LOCK             RW      Lock test window and threshold
0x608        SEQ_FREQ             RW      Frequency search grid
0x60C        SEQ_TIME             RW      Dwell, training and MLSE windows
0x610        SEQ_LIMIT            RW      Phase lock timeout and loss of lock
0x614        SEQ_STATUS           RO      State, relock cause, bin and presets
0x618        SEQ_RELOCKS          RO      Relocks
0x61C        SEQ_CMD              WO      Relock command
0x620        SEQ_LOCK_TIME        RO      Cycles of the last acquisition
0x624        SEQ_RANK             RW      Preset ranking
0x628        SEQ_EARLY            RW      Early end of a search bin
0x62C        SEQ_SCORE01          RO      Ranking scores of presets 0 and 1
0x630        SEQ_SCORE23          RO      Ranking scores of presets 2 and 3
0x700        MLSE_CTRL            RW      MLSE enable and state count
0x704        MLSE_CFG             RW      Margin and metric shift, shadowed
0x708        MLSE_MERGES          RO      Merge-check events
0x70C        MLSE_VECTORS         RO      Vectors decided by the MLSE
0x710        MLSE_CMD             WO      MLSE counter clear
0x740        LEVEL_CTRL           RW      Level estimator control
0x744        LEVEL_INIT           RW      Scale, alpha and beta for the initial table
0x748        LEVEL_CMD            WO      Level table initialisation
0x780-0x7BC  LEVEL_TABLE[16]      RW      Level table entries
0x800        CAL_CTRL             RW      Calibration control and steps
0x804        CAL_SAT              RW      Saturation level and count
0x808        CAL_STATUS           RO      Decision level
0x80C        CAL_SATURATED        RO      Saturated slices of the last period
0x810        CAL_UPDATES          RO      Updates made
0x880-0x8FC  CAL_SLICE[32]        RW      Start and manual values per slice
0x900-0x97C  CAL_VALUE[32]        RO      Corrections on the ports per slice
0xA00        MON_CMD              WO      Snapshot, clear and histogram start
0xA04        HIST_CFG             RW      Histogram bins and window
0xA08        HIST_POS             RW      Histogram position subset
0xA0C        HIST_STATUS          RO      Histogram state
0xA10        HIST_INDEX           RW      Bin read by ``HIST_DATA``
0xA14        HIST_DATA            RO      Bin count, advances ``HIST_INDEX``
0xA20        SNR_CFG              RW      SNR window
0xA40        MON_VECTORS          RO      Late-tap vectors, snapshot
0xA44        MON_LOW_REL          RO      Symbols with reliability 0, snapshot
0xA48        MON_MLSE_VECTORS     RO      MLSE vectors compared, snapshot
0xA4C        MON_DISAGREE         RO      Slicer and MLSE disagreements, snapshot
0xA50-0xA54  Reserved             --      Not mapped
0xA58        MON_MERGES           RO      MLSE merge events, snapshot
0xA5C        MON_RELOCKS          RO      Relocks, snapshot
0xA60        MON_LOS_EVENTS       RO      Loss-of-signal events, snapshot
0xA64        SNR_SIGNAL_LO        RO      Signal power ``S``, bits 31:0, snapshot
0xA68        SNR_SIGNAL_HI        RO      Signal power ``S``, bits 47:32, snapshot
0xA6C        SNR_ERROR_LO         RO      Error power ``E``, bits 31:0, snapshot
0xA70        SNR_ERROR_HI         RO      Error power ``E``, bits 47:32, snapshot
0xA74        SNR_RESULT           RO      SNR in dB and window count, snapshot
0xB00-0xBFC  LEVEL_WIDE[64]       RW      Level table of the eight-state build
===========  ===================  ======  =====================================

The words at 0xA50 and 0xA54 are reserved. As at every other address that is
not in the map, an access completes with ``PSLVERR``, reads return 0 and
writes are ignored. The lane counts errors on the selected path with the
PRBS31 checker (``PRBS_ERRORS``).

Fields
------

Every field is listed below with its reset value. Bits not listed read 0 and
ignore writes. Array registers are listed once, at the address of entry 0,
with entry ``i`` at that address plus ``4*i``.

=================  =======  ===============  ======  ==========  ==================================================
Register           Bits     Field            Type    Reset       Description
=================  =======  ===============  ======  ==========  ==================================================
ID                 31:0     VALUE            RO      0x444D0100  Block identifier
CTRL               0        LANE_EN          RW      0           Lane enable
CTRL               1        OUT_EN           RW      0           Output enable
CTRL               2        PRBS_EN          RW      0           PRBS checker enable
CTRL               3        HOST_LOCK        RW      0           Lock status set by the host, sequencer disabled
CTRL               8        COEF_OWNER       RW      0           Shadow bank owner, 0 host, 1 adaptation
DP_CTRL            0        PRECODE_EN       RW      0           Precoding inverse on, shadowed
DP_CTRL            1        PATH_MLSE        RW      0           MLSE path, shadowed
DP_CTRL            2        THR_DERIVED      RW      0           Thresholds from SCALE, shadowed
UPDATE             0        APPLY            WO      0           Apply every shadowed field
STATUS             0        LOS              RO      1           Loss of signal
STATUS             1        PRBS_LOCK        RO      0           PRBS checker locked
STATUS             2        LOCKED           RO      0           Link locked, section 4.4
STATUS             3        PATH_MLSE        RO      0           Active path select
STATUS             4        OWNER            RO      0           Effective shadow bank owner
STATUS             5        COMMIT_PENDING   RO      0           A commit waits for its boundary
STATUS             6        LANE_RESET       RO      --          ``rst_n`` is low
STATUS             7        OUT_ACTIVE       RO      0           Beats are being written
STATUS             8        SEQ_BANK         RO      0           Sequencer holds the active bank
IRQ_STATUS         0        LOS_CHANGE       W1C     0           ``STATUS.LOS`` changed
IRQ_STATUS         1        PRBS_CHANGE      W1C     0           ``STATUS.PRBS_LOCK`` changed
IRQ_STATUS         2        OUT_DROP         W1C     0           A vector was dropped at a full FIFO
IRQ_STATUS         3        COEF_REFUSE      W1C     0           A coefficient request was refused
IRQ_STATUS         4        COMMIT_DONE      W1C     0           A commit took effect
IRQ_STATUS         5        LOCK_CHANGE      W1C     0           ``STATUS.LOCKED`` changed
IRQ_STATUS         6        RELOCK           W1C     0           The sequencer started a relock
IRQ_ENABLE         6:0      ENABLE           RW      0           One enable per ``IRQ_STATUS`` bit
LOS_THRESH         7:0      LOW              RW      4           Low level, mean ``|c|`` in LSB
LOS_THRESH         15:8     HIGH             RW      8           High level, mean ``|c|`` in LSB
LOS_TIME           3:0      WIN_LOG2         RW      8           Window of ``2**WIN_LOG2`` vectors
LOS_TIME           15:8     ASSERT_COUNT     RW      4           Low windows to assert
LOS_TIME           23:16    RELEASE_COUNT    RW      4           High windows to release
SLICER_THR_LO      9:0      THR              RW      0x380       Signed, -128, shadowed
SLICER_THR_MID     9:0      THR              RW      0x000       Signed, 0, shadowed
SLICER_THR_HI      9:0      THR              RW      0x080       Signed, 128, shadowed
SLICER_CFG         8:0      SCALE            RW      64          Target level scale ``L``, shadowed
SLICER_CFG         24:16    MARGIN           RW      16          Reliability margin, shadowed
SLICER_CFG         31       FOLLOW           RW      1           Slicer scale is the adapted ``L``, shadowed
PRBS_CFG           8:0      BURST            RW      64          Errors in one vector that unlock, 0 never
PRBS_ERRORS        31:0     COUNT            RO      0           Saturating
PRBS_BEATS         31:0     COUNT            RO      0           Saturating
PRBS_CTRL          0        CLEAR            WO      0           Clear both PRBS counters
OUT_STATUS         2:0      OCCUPANCY        RO      0           Beats in the FIFO, 0 to 5
OUT_DROPS          31:0     COUNT            RO      0           Saturating
OUT_CTRL           0        CLEAR            WO      0           Clear ``OUT_DROPS``
PI_MANUAL          6:0      CODE             RW      0           Drives ``pi_code``
COEF_CMD           0        COMMIT           WO      0           Commit shadow to active
COEF_CMD           1        PUBLISH          WO      0           Publish staging to preset ``INDEX``
COEF_CMD           5:4      INDEX            WO      0           Preset written by ``PUBLISH``
COEF_STATUS        0        PENDING          RO      0           Same as ``STATUS.COMMIT_PENDING``
COEF_STATUS        3:1      LAST_SOURCE      RO      0           Source of the last commit (below)
COEF_STATUS        31:16    COUNT            RO      0           Commits taken, wraps at 2**16
SHADOW_CURSOR      4:0      CURSOR           RW      0           Refused under adaptation ownership
STAGING_CURSOR     4:0      CURSOR           RW      0
ACTIVE_CURSOR      4:0      CURSOR           RO      0
PRESET_CURSOR      4:0      CURSOR           RO      see below   Preset ``PRESET_SEL.INDEX``
PRESET_SEL         1:0      INDEX            RW      0           Preset read by ``PRESET_CURSOR`` and ``PRESET_COEF``
INGRESS_SLICE      7:0      OFFSET           RW      0           Signed, half-LSB units, shadowed
INGRESS_SLICE      25:16    GAIN             RW      512         Unsigned, 512 is unity, shadowed
INGRESS_SLICE      31       ALIGN            RW      0           Delay this slice one cycle, shadowed
SKEW_TRIM          5:0      TRIM             RW      0           Signed, drives ``skew_trim``
SHADOW_COEF        9:0      COEF             RW      0x100/0     Tap ``i``, refused under adaptation ownership
STAGING_COEF       9:0      COEF             RW      0x100/0     Tap ``i``
ACTIVE_COEF        9:0      COEF             RO      0x100/0     Tap ``i``
PRESET_COEF        9:0      COEF             RO      see below   Tap ``i`` of preset ``PRESET_SEL.INDEX``
CDR_CTRL           0        FREEZE           RW      0           Loop updates stopped
CDR_CTRL           6:4      UPDATE_LOG2      RW      2           Update every ``2**UPDATE_LOG2`` cycles, 0 to 4
CDR_CTRL           13:8     MAX_STEP         RW      32          Largest code step per update
CDR_GAIN           4:0      KP_ACQ           RW      2           Proportional shift, acquisition
CDR_GAIN           12:8     KI_ACQ           RW      9           Integral shift, acquisition
CDR_GAIN           20:16    KP_TRK           RW      5           Proportional shift, tracking
CDR_GAIN           28:24    KI_TRK           RW      13          Integral shift, tracking
CDR_OFFSET         15:0     OFFSET           RW      0           Signed, added to every detector value
CDR_FREQ           15:0     FREQ             RO      0           Signed ``F``, 2**-12 code per cycle
CDR_PHASE          18:0     PHASE            RO      0           ``PH``, code in bits 18:12
ADAPT_CTRL         0        FREEZE           RW      0           Updates and commits stopped
ADAPT_CTRL         1        ALPHA_EN         RW      1           ``alpha``, and ``beta`` in the eight-state build, adapt in MLSE mode
ADAPT_CTRL         2        DITHER           RW      0           ``alpha`` follows the low-margin dither after the gear
ADAPT_CTRL         7:4      MU               RW      12          Tap step ``2**-MU`` coefficient LSB
ADAPT_CTRL         11:8     MU_TARGET        RW      6           Target step ``2**-MU_TARGET``, 0 to 8
ADAPT_CTRL         15:12    COMMIT_LOG2      RW      8           Commit every ``2**COMMIT_LOG2`` cycles, 6 to 15
ADAPT_CTRL         19:16    GEAR_MU          RW      3           Taken off ``MU`` in the acquisition gear
ADAPT_CTRL         23:20    GEAR_TARGET      RW      3           Taken off ``MU_TARGET`` in the acquisition gear
ADAPT_CTRL         31:24    GEAR_TIME        RW      56          Acquisition gear length in units of 256 cycles
ADAPT_INIT         8:0      SCALE            RW      64          Initial ``L``
ADAPT_INIT         23:16    ALPHA            RW      0           ``alpha`` at MLSE enable, 256 is 1.0
ADAPT_INIT         31:24    BETA             RW      0           Signed ``beta`` at MLSE enable, eight-state build
ADAPT_TARGET       8:0      SCALE            RO      64          ``L``
ADAPT_TARGET       23:16    ALPHA            RO      0           ``alpha``
ADAPT_TARGET       31:24    BETA             RO      0           Signed ``beta``, eight-state build
ADAPT_UPDATES      31:0     COUNT            RO      0           Saturating
SEQ_CTRL           0        AUTO             RW      0           Sequencer runs the lane
SEQ_CTRL           1        MLSE             RW      1           Lock in MLSE mode, 0 for slicer mode
SEQ_CTRL           2        PRBS_LOL         RW      0           PRBS checker loss counts as a bad window
SEQ_CTRL           3        TRACK            RW      1           ``L`` follows the scale tracker while acquiring
SEQ_LOCK           3:0      WIN_LOG2         RW      8           Window of ``2**WIN_LOG2`` cycles, 4 to 15
SEQ_LOCK           15:8     DRIFT            RW      16          Largest ``|D|`` of a good window, in codes
SEQ_LOCK           31:16    THRESH           RW      1229        Largest count of a good window
SEQ_FREQ           15:0     STEP             RW      3500        Bin spacing in ``F`` units
SEQ_FREQ           19:16    BINS             RW      11          Bins of the search
SEQ_TIME           7:0      DWELL            RW      8           Windows per bin
SEQ_TIME           15:8     LOCK_GOOD        RW      2           Good windows in a row for phase lock
SEQ_TIME           23:16    TRAIN            RW      16          Windows of FFE training
SEQ_TIME           31:24    MLSE             RW      4           Windows after the path move
SEQ_LIMIT          7:0      PHASE_TIMEOUT    RW      16          Windows before phase lock times out
SEQ_LIMIT          15:8     LOL_COUNT        RW      4           Bad windows in a row for loss of lock
SEQ_STATUS         2:0      STATE            RO      0           Sequencer state, section 4.4
SEQ_STATUS         6:4      CAUSE            RO      0           Cause of the last relock (below)
SEQ_STATUS         11:8     BIN              RO      0           Bin of the search, the last one tried
SEQ_STATUS         13:12    PRESET           RO      0           Preset last loaded by the sequencer
SEQ_STATUS         17:16    LAST             RO      0           Preset that last reached locked
SEQ_STATUS         18       LAST_VALID       RO      0           ``LAST`` holds a preset
SEQ_STATUS         31:24    ORDER            RO      0           Search order, ``order[i]`` in bits ``25+2i:24+2i``
SEQ_RELOCKS        31:0     COUNT            RO      0           Saturating
SEQ_CMD            0        RELOCK           WO      0           Start a relock
SEQ_LOCK_TIME      31:0     CYCLES           RO      0           Saturating
SEQ_RANK           2:0      COUNT            RW      4           Presets ranked and searched, 1 to 4
SEQ_RANK           7:4      LOG2             RW      8           Ranking slot of ``2**(LOG2 + 1)`` cycles, 4 to 10
SEQ_RANK           13:8     STEP             RW      32          Phase step per update in ranking, in codes
SEQ_EARLY          15:0     THRESH           RW      2400        Window count that ends a bin early, 0 never
SEQ_EARLY          23:16    START            RW      1           Windows of a bin before it can end early
SEQ_SCORE01        15:0     SCORE0           RO      0           Ranking score of preset 0, saturating
SEQ_SCORE01        31:16    SCORE1           RO      0           Ranking score of preset 1, saturating
SEQ_SCORE23        15:0     SCORE2           RO      0           Ranking score of preset 2, saturating
SEQ_SCORE23        31:16    SCORE3           RO      0           Ranking score of preset 3, saturating
MLSE_CTRL          0        ENABLE           RW      0           MLSE runs, acts in the cycle after the write
MLSE_CTRL          11:8     STATES           RO      4 or 8      ``MLSE_STATES`` of the build
MLSE_CFG           10:0     MARGIN           RW      64          Reliability margin, shadowed
MLSE_CFG           18:16    SHIFT            RW      3           Branch metric right shift, shadowed
MLSE_MERGES        31:0     COUNT            RO      0           Saturating
MLSE_VECTORS       31:0     COUNT            RO      0           Saturating
MLSE_CMD           0        CLEAR            WO      0           Clear both MLSE counters
LEVEL_CTRL         0        FREEZE           RW      1           Learning stopped, except while ``alpha`` adapts
LEVEL_CTRL         6:4      STEP             RW      5           Update step ``2**STEP`` in 1/64 LSB
LEVEL_INIT         8:0      SCALE            RW      64          Level scale ``L`` for ``INIT``
LEVEL_INIT         23:16    ALPHA            RW      0           Target ``alpha`` for ``INIT``, 256 is 1.0
LEVEL_INIT         31:24    BETA             RW      0           Signed ``beta`` for ``INIT``, eight-state build
LEVEL_CMD          0        INIT             WO      0           Load the table from ``LEVEL_INIT``
LEVEL_TABLE        15:0     ENTRY            RW      see below   Signed accumulator ``E[i]``, 1/64 LSB
LEVEL_WIDE         15:0     ENTRY            RW      see below   Entry ``i`` of the 64-entry table, 1/64 LSB
CAL_CTRL           0        ENABLE           RW      0           Corrections and trims from the calibration
CAL_CTRL           1        FREEZE           RW      0           Updates stopped
CAL_CTRL           4        OFFSET_EN        RW      1           Offsets update
CAL_CTRL           5        GAIN_EN          RW      1           Gains update
CAL_CTRL           6        SKEW_EN          RW      1           Trims update
CAL_CTRL           7        DECIDED          RW      1           Error from decisions, 0 for the plain sample
CAL_CTRL           11:8     WIN_LOG2         RW      12          Accumulation of ``2**WIN_LOG2`` cycles, 4 to 15
CAL_CTRL           18:16    OFFSET_STEP      RW      2           Step ``2**OFFSET_STEP`` in 1/16 offset LSB
CAL_CTRL           22:20    GAIN_STEP        RW      2           Step ``2**GAIN_STEP`` in 1/16 gain LSB
CAL_CTRL           26:24    TRIM_STEP        RW      2           Step ``2**TRIM_STEP`` in 1/16 trim LSB
CAL_SAT            7:0      LEVEL            RW      120         Smallest ``|x|`` that counts as a hit, rail codes aside
CAL_SAT            31:16    COUNT            RW      256         Most hits per period of a slice not saturated
CAL_STATUS         6:0      LEVEL            RO      0           Decision level ``L``
CAL_SATURATED      31:0     SLICE            RO      0           One bit per slice
CAL_UPDATES        31:0     COUNT            RO      0           Saturating
CAL_SLICE          7:0      OFFSET           RW      0           Signed, half-LSB units
CAL_SLICE          13:8     TRIM             RW      0           Signed, 1/1024 UI
CAL_SLICE          25:16    GAIN             RW      512         Unsigned, 512 is unity
CAL_SLICE          31       MANUAL           RW      0           Slice takes these values and is not calibrated
CAL_VALUE          7:0      OFFSET           RO      0           Offset on the port
CAL_VALUE          13:8     TRIM             RO      0           Trim on the port
CAL_VALUE          25:16    GAIN             RO      512         Gain on the port
MON_CMD            0        SNAPSHOT         WO      0           Copy the counters and SNR result
MON_CMD            1        CLEAR            WO      0           Clear the counters
MON_CMD            2        HIST_START       WO      0           Clear the bins and start a collection
HIST_CFG           9:0      BASE             RW      0x200       Signed lower edge of bin 0, -512
HIST_CFG           14:12    SHIFT            RW      2           Bin width ``2**SHIFT``
HIST_CFG           20:16    LOG2             RW      16          Collection of ``2**LOG2`` samples
HIST_POS           7:0      FIRST            RW      0           First position
HIST_POS           15:8     LAST             RW      255         Last position
HIST_POS           23:16    STRIDE           RW      1           Position step
HIST_STATUS        2:0      STATE            RO      0           Histogram state (below)
HIST_INDEX         7:0      BIN              RW      0           Bin of the next ``HIST_DATA`` read
HIST_DATA          31:0     COUNT            RO      0           Bin count, 0 unless DONE
SNR_CFG            4:0      LOG2             RW      16          Window of ``2**LOG2`` samples, 4 to 24
MON_VECTORS        31:0     COUNT            RO      0           Saturating
MON_LOW_REL        31:0     COUNT            RO      0           Saturating
MON_MLSE_VECTORS   31:0     COUNT            RO      0           Saturating
MON_DISAGREE       31:0     COUNT            RO      0           Saturating
MON_MERGES         31:0     COUNT            RO      0           Saturating
MON_RELOCKS        31:0     COUNT            RO      0           Saturating
MON_LOS_EVENTS     31:0     COUNT            RO      0           Saturating
SNR_SIGNAL_LO      31:0     SUM              RO      0
SNR_SIGNAL_HI      15:0     SUM              RO      0
SNR_ERROR_LO       31:0     SUM              RO      0
SNR_ERROR_HI       15:0     SUM              RO      0
SNR_RESULT         15:0     DB               RO      0           Signed, 1/256 dB
SNR_RESULT         31:16    WINDOWS          RO      0           Windows completed, wraps at 2**16
=================  =======  ===============  ======  ==========  ==================================================

Coefficient taps of the shadow, staging and active banks reset to 0x100
for tap 0 and 0 for the others, and their cursors to 0. ``PRESET_CURSOR``
and ``PRESET_COEF`` reset to the set of the preset family that
``PRESET_SEL.INDEX`` selects (section 3.3). Coefficient
registers read back sign-extended to 32 bits, as do the slicer thresholds and
the ingress offset within its byte. ``CDR_OFFSET``, ``CDR_FREQ`` and
``HIST_CFG.BASE`` read back without extension.

A written value outside the range given in a field's description acts as the
nearest end of that range. ``UPDATE_LOG2`` above 4 acts as 4, ``MU_TARGET``
above 8 as 8, ``COMMIT_LOG2`` below 6 as 6, the ``WIN_LOG2`` of
``SEQ_LOCK`` and of ``CAL_CTRL`` below 4 as 4, ``SEQ_RANK.COUNT`` 0 as 1
and above 4 as 4, ``SEQ_RANK.LOG2`` below 4 as 4 and above 10 as 10, and
``SNR_CFG.LOG2`` below 4 as 4 and above 24 as 24. The register reads back the
value written.

``COEF_STATUS.LAST_SOURCE`` takes the following values.

=====  ========================
Value  Source
=====  ========================
0      None since ``presetn``
1      Sequencer preset load
2      Sequencer shadow commit
3      Host
4      Adaptation engine
=====  ========================

``SEQ_STATUS.CAUSE`` takes the following values.

=====  ==================================================
Value  Cause of the last relock
=====  ==================================================
0      None since ``rst_n``
1      Loss of signal
2      Frequency search found no bin
3      Timeout of phase lock, FFE training or MLSE enable
4      Loss of lock
5      ``SEQ_CMD.RELOCK``
=====  ==================================================

``STATUS.LOCKED`` is ``LANE_EN`` and ``HOST_LOCK`` while the sequencer is
disabled. ``SEQ_STATUS``, ``SEQ_RELOCKS``, ``SEQ_LOCK_TIME``,
``SEQ_SCORE01``, ``SEQ_SCORE23``, ``ADAPT_UPDATES``, ``ADAPT_TARGET`` and
``CDR_FREQ`` are reset by ``rst_n``. ``SEQ_RANK`` and ``SEQ_EARLY`` are not
shadowed and act in the cycle after the write, like the other sequencer
settings. ``presetn`` resets ``CDR_PHASE``.

``COEF_STATUS`` is kept through ``rst_n``, except ``PENDING``, which
``rst_n`` clears along with the pending commit.

``LEVEL_TABLE`` entry ``i`` resets to ``4096 * lev(i >> 2)``, that is
-12288, -4096, 4096 and 12288 for current symbols 0 to 3, in the four-state
build. In the eight-state build it is entry ``i`` of the 64-entry table, so
all 16 reset to -12288. It reads back
sign-extended to 32 bits, and a write changes only bytes 0 and 1 as their
strobes allow. The addresses of the range 0x700 to 0x7FC that name no
register complete with ``PSLVERR``.

``CAL_STATUS``, ``CAL_SATURATED``, ``CAL_UPDATES`` and ``CAL_VALUE`` are
reset by ``rst_n``. ``CAL_VALUE`` reads back its offset sign-extended through bit 7 and its trim
sign-extended through bit 15, and shows the calibration ports whether or not
``ENABLE`` is 1. Addresses of the range 0x800 to 0x9FC that name no register
complete with ``PSLVERR``.

``HIST_INDEX``, ``HIST_STATUS`` and every snapshot register are reset by
``rst_n``, and ``HIST_CFG``, ``HIST_POS`` and ``SNR_CFG`` by ``presetn``.
``SNR_RESULT.DB`` is not sign-extended, because ``WINDOWS`` shares the
register. Every read of ``HIST_DATA`` advances ``HIST_INDEX`` once.

Interrupts
----------

A status bit of ``IRQ_STATUS`` is set in the cycle after its event. A change
bit is set on every change of its status while ``presetn`` is high,
including a change caused by ``rst_n``. An event in the same cycle as a clear
of its bit leaves the bit set. ``irq`` is a register output, high in the
cycle after ``IRQ_STATUS`` and ``IRQ_ENABLE`` have a set bit in common, and
``presetn`` clears it at the same edge as ``IRQ_STATUS`` and ``IRQ_ENABLE``.

Requests that meet
==================

The table gives the outcome wherever two requests can meet on one register,
bank or resource.

=================================================  ==================================================================
Case                                               Outcome
=================================================  ==================================================================
Host commit under adaptation ownership             ``PSLVERR``, nothing changes, ``COEF_REFUSE`` set
Host shadow write under adaptation ownership       ``PSLVERR``, nothing changes, ``COEF_REFUSE`` set
Owner change while a commit is pending             ``PSLVERR``, nothing changes, ``COEF_REFUSE`` set
Host commit or publish while ``rst_n`` is low      ``PSLVERR``, nothing changes, ``COEF_REFUSE`` set
Host commit while ``STATUS.SEQ_BANK`` is 1         ``PSLVERR``, nothing changes, ``COEF_REFUSE`` set
``COMMIT`` and ``PUBLISH`` in one write            Both act at the same boundary
Publish in the cycle of a preset load              The load uses the preset from before the publish
Publish and preset load of one preset, one cycle   The load takes the old set, the publish then writes it
``PRESET_SEL`` write and a preset readback         Every read from the next access on shows the new preset
Host commit and a preset load, one cycle           ``PSLVERR`` for the commit, since every load is in the hold
Two commits in one cycle                           The higher-priority one takes effect, section 3.3
Preset load with a pending or same-cycle commit    The preset loads, every other commit is cancelled
Host writes to staging during a publish            Not possible on APB, a publish acts within one cycle
Shadow write after a commit request                The commit copies the shadow as it was at its boundary
``APPLY`` while ``rst_n`` is low                   Accepted, the values apply once the lane runs
Level table write or ``INIT`` in ``rst_n``         Accepted, the table is kept through ``rst_n``
Host table write and learning update, same entry   The host write wins, the update is lost
``INIT`` load and a host table write, one edge     The host write wins for its entry
``INIT`` load and a learning update, one edge      The ``INIT`` value is loaded, the update is lost
``PATH_MLSE`` set while the MLSE is disabled       The slicer decides every vector, path bit 0
MLSE counter clear in the cycle of an increment    The clear wins, the increment is lost
``APPLY`` with a shadowed field written twice      The last written value applies
Counter clear in the cycle of an increment         The clear wins, the increment is lost
W1C clear in the cycle of an event                 The bit stays set
Output enable set while the FIFO drains            Writing starts once the FIFO is empty
``rst_n`` with ``m_axis_tready`` low               The FIFO empties, ``m_axis_tvalid`` falls
``presetn`` with ``m_axis_tready`` low             ``OUT_EN`` clears, the FIFO drains as the sink accepts
Sequencer preset load and a commit, one cycle      The preset loads, every other commit is cancelled
Adaptation commit while the sequencer forbids it   Dropped, ``adapt_cancel``, nothing changes
Host commit in the cycle a relock starts           ``PSLVERR``, the preset load falls in the hold
Host owner change during acquisition               Refused only while a commit is pending
``SEQ_CMD.RELOCK`` while disabled                  No effect
``SEQ_CMD.RELOCK`` and loss of signal, one cycle   One relock, cause loss of signal
``SEQ_CMD.RELOCK`` and a relock of the state       One relock, cause ``SEQ_CMD.RELOCK``
Relock in a cycle that disables the sequencer      Disabled, no relock counted or recorded
Relock and a lock-test window end, one cycle       The relock wins
``MLSE_CTRL`` or ``PATH_MLSE`` with ``AUTO`` at 1  Written and read back, ignored until ``AUTO`` is 0
Sequencer and host ``LEVEL_CMD.INIT``, one cycle   The sequencer's scale, alpha and beta are loaded
``CDR_CTRL`` written between update edges          Acts at the first update edge that takes it, section 4.2
``MANUAL`` or ``ENABLE`` changed in processing     Loads at the update edge, and the load wins over the update
``MANUAL`` set on a slice that saturates           The register values apply, the slice is left out of every sum
``rst_n`` during processing                        The update is dropped, the corrections are kept
Loss of signal in one accumulation cycle           No update for that period, status and level still taken
``WIN_LOG2`` written during a period               Applies from the next period
Monitor clear in the cycle of an increment         The clear wins, the increment is lost
``SNAPSHOT`` and ``CLEAR`` in one write            The snapshot takes the values before the clear
``HIST_START`` during a collection                 The collection ends, the bins clear and a new one starts
``HIST_DATA`` read outside DONE                    Reads 0, ``HIST_INDEX`` advances
``HIST_CFG`` or ``HIST_POS`` written in a run      Used from the next ``HIST_START``
``SNR_CFG`` written within a window                Used from the next window
Access in the first cycle after ``presetn``        Completes normally
Access in the first cycle after ``rst_n``          Completes normally, lane requests accepted
=================================================  ==================================================================

Observation points
==================

The testbench may observe four interface instances inside ``dm_lane``. They
are part of this specification and keep their names.

=============  ==================  =========================================================  ==========
Instance       Type                Contents                                                   Vector v
=============  ==================  =========================================================  ==========
``ffe_out``    ``dm_ffe_if``       ``valid``, ``y``                                           ``v + 9``
``early_tap``  ``dm_decision_if``  ``valid``, ``y``, ``sym``, ``rel`` from the slicer         ``v + 10``
``mlse_out``   ``dm_decision_if``  ``valid``, ``sym``, ``rel`` from the MLSE                  ``v + 59``
``late_tap``   ``dm_decision_if``  ``valid``, ``mlse``, ``y``, ``sym``, ``rel`` after select  ``v + 60``
=============  ==================  =========================================================  ==========

The last column gives the cycle in which vector ``v`` is at the instance.
