=====================================
Domaso-DSP Receive Lane: Architecture
=====================================

.. sectnum::

Design
======

The lane equalizes and decides one vector of ``LANE_WIDTH`` PAM4 symbols in
every cycle of a single 480 MHz clock. With 224 symbols a cycle it carries
107.52 GBd. Every unit on the data path is a feed-forward pipeline of fixed
depth, so nothing stalls and nothing can reorder. Loops read aligned copies
of the data path and change it only at vector boundaries, where every
setting travels in step with the vector it first applies to.

Position ``p`` of a vector always comes from ADC slice ``p mod 32``, so
``LANE_WIDTH`` must be a multiple of 32, and the MLSE limits it to seven
blocks (224). The same RTL is laid out unit by unit at reduced widths, most
at 32 (``make pnr``). The ports, registers and arithmetic are specified in
the interface datasheet, and this document does not repeat them.

::

    adc_sample                                                     m_axis_*
        |                                                              ^
        v                                                              |
   +---------+   +-------+   +--------+  delay line  +-------+   +---------+   +--------+
   | ingress |-->|  FFE  |-->| slicer |------------->| path  |-->| decoder |-->| stream |
   +---------+   +-------+   +--------+              |select |   |  PRBS31 |   |  FIFO  |
        |            ^   |   +--------+              |       |   +---------+   +--------+
        |            |   +-->|  MLSE  |------------->|       |
        |            |       +--------+              +-------+
        |            |           ^ table                 | late tap
        | LOS        | banks +--------+                  |
        |            |       | level  |<-----------------+
        v            |       +--------+
   +---------------------------------------------------------------+
   |  dm_regs: APB4, shadowed fields, banks access, interrupts     |----> pi_code, skew_trim, irq
   +---------------------------------------------------------------+
        ^                              ^
   +----------------------+       +-----------------------------------------+
   | TI-ADC calibration   |       | monitor: histogram of the early tap,    |
   | reads the ingress    |       | SNR of the late tap, slicer and MLSE    |
   | output, drives its   |       | disagreements, event counters           |
   | offset, gain, trims  |       +-----------------------------------------+
   +----------------------+

Units
=====

The units of this release are listed below. Each is a module of its own,
and ``dm_lane`` only instantiates and connects them through SystemVerilog
interfaces.

===================  ===================  ===============================================================
Unit                 Module               Structure
===================  ===================  ===============================================================
Ingress              ``dm_ingress``       Input register, alignment with offset, gain multiply, rounding
                                          and saturation, one stage each, with the LOS detector beside
                                          them
FFE                  ``dm_ffe``           Window and cursor shift with Booth recoding, coefficient
                                          multiples, per-position partial-product tree, final add and
                                          rounding, with the banks and commit arbiter in ``dm_ffe_coef``
Slicer               ``dm_slicer``        Slicer stage, delay line in a 1R1W RAM, path select
Level estimator      ``dm_level_est``     Sixteen accumulators with host port, INIT products and the
                                          learning stage on one late-tap position per vector
MLSE                 ``dm_mlse``          Input capture, one chain per 32-symbol block in
                                          ``dm_mlse_block``, traceback, output delay, counters
Decoder              ``dm_decoder``       Precoding inverse and Gray decode, PRBS31 checker with a
                                          pipelined error-count tree
Output stream        ``dm_stream_out``    Five-entry FIFO in flops with the port register at its head
Clock recovery       ``dm_cdr``           Detector terms per sample, two pipelined adder trees, loop
                                          filter with the step formed in parallel for both saturations
Adaptation           ``dm_adapt``         Window capture, window RAM, error sign, target scale and alpha,
                                          shadow write sequence, with the tap accumulators in
                                          ``dm_adapt_taps``
Link sequencer       ``dm_seq``           State machine with timer and window tallies, lock test in
                                          ``dm_seq_lock``
TI-ADC calibration   ``dm_tical``         Sums per slice in ``dm_tical_measure``, period, sign updates
                                          and common-mode removal in ``dm_tical_engine``
Monitor              ``dm_monitor``       Histogram, SNR estimate, slicer and MLSE comparison, event
                                          counters with their snapshot
Register file        ``dm_regs``          APB4 slave, shadow and active copies, interrupt block, with the
                                          loop, calibration and monitor registers in ``dm_regs_loops``,
                                          ``dm_regs_cal`` and ``dm_regs_monitor``
===================  ===================  ===============================================================

Ingress
-------

The alignment stage takes either the current or the previous input register
per slice. The correction multiplies the offset-corrected sample, doubled so
the half-LSB offset is exact, by the 10-bit gain and rounds once at the end.
The loss-of-signal detector accumulates the absolute value of positions 0 to
31 over a window, so its cost does not grow with the lane width.

FFE
---

The FFE is a direct-form lane-parallel filter. Time-domain filtering is used
rather than overlap-save, because the channel is short and frequency-domain
processing needs longer words after the twiddle multiplications
(Energy-Efficient Digital Signal Processing for Fiber-Optic Communication
Systems, section 6.3.4, Fixed-Point Filter Aspects). The samples of one vector
and 31 samples on each side form the window. The window is barrel-shifted once
per vector by the cursor, so the cursor costs one shifter instead of a
multiplexer per tap. Each sample is recoded once into four radix-4 Booth
digits, and the multiples ``+-c`` and ``+-2c`` of each coefficient are formed
once per vector. Every output position then selects 128 partial products and
reduces them in a tree of 4:2 compressors to two rows, which one
carry-propagate adder joins. The per-position work is one module,
``dm_ffe_slice``, so synthesis maps it once.

The four coefficient banks sit in ``dm_ffe_coef``. The active set is copied
into a chain of registers that travels with the data, so a commit reaches
the window, the multiples and the tree together, and every output of a vector
uses one set.

Slicer, delay line and path select
----------------------------------

The slicer compares ``y`` with three thresholds and measures the distance to
the nearest one for the reliability flag. The delay line holds ``y``, the
symbols and the flags of every vector for the MLSE latency in a 1R1W RAM, one
word per vector, written and read every cycle as a circular buffer of 49
words. The read address runs one word ahead of the write address. Built with
``DM_ASAP7_MACROS``, as synthesis is, the RAM wrapper maps an array of more
than 4,096 bits onto the ASAP7 register-file macros, and without it the array
stays in flops.

The macros give no read-during-write behaviour, so a read of the address
written in the same cycle returns an undefined word. Only the histogram of
the monitor makes such a read, when two samples in a row fall in one word,
and the second sample takes the written word from a forwarding register
instead.

Level estimator and MLSE
------------------------

The level estimator keeps its sixteen entries in flops with six fraction
bits, so a sign-error step can be much smaller than one LSB of ``y``. The
rounded table goes to the MLSE combinationally, and the MLSE latches it with
the vector it applies to.

Each 32-symbol block has its own chain of 64 add-compare-select steps, two
per pipeline stage, built from the ``dm_mlse_acs`` step. The step measured
892 ps at the ASAP7 slow corner (``make synth-acs``), so two fit in one
2.08 ns cycle, and 32 stages cover the chain. The branch metrics of a stage
are computed one stage ahead and registered, so a stage holds only the
chained steps on its critical path. The stage is the module
``dm_mlse_stage``, which contains the branch metrics of its two steps with
their registers, the two ACS steps and the path-metric register. Only the
first stage holds its branch metrics under the load enable. Every ``y``
travels beside the chain only until its branch metrics are made, and the
table and settings travel once per vector for all blocks. Decisions are kept
for the decided region alone, and the traceback region is folded into one
map from the end state to the last decided step as it arrives. Two cycles
after the chain, a log-depth composition of the stored decisions gives the
traceback, the flags and the merge check. The result then waits in a
13-stage delay so the MLSE path takes exactly the 50 cycles of the slicer
path.

The MLSE has no clock gate. Its input registers hold while it is disabled,
so the chain stops toggling once it has flushed, and synthesis can map the
load enables onto clock gating where the library allows.

The eight-state build (``MLSE_STATES`` 8) uses the same modules with a
``STATES`` parameter. Its step keeps the survivor bit of ``a[n-2]`` beside
each path metric and selects each candidate's branch metric by the source
state's survivor bit, which arrives with its metric, so the 64 metrics of a
step are still made a stage ahead. The step measured 1,019 ps
(``make synth-acs MLSE_STATES=8``), so two still fit in one cycle and the
chain, the traceback and the latency are those of the four-state build. The
level estimator holds 64 entries, and clock recovery looks up each
position's expected value in the 64-entry table, which costs about 228,000
cells at full width. The adaptation engine forms the two-tap target at its
one position per vector, and the ``beta`` accumulator sits beside the
``alpha`` accumulator with its own pull of tap ``C + 2``.

Decoder and PRBS31 checker
--------------------------

The precoding inverse adds each symbol to the one before it modulo 4, with
the last symbol and flag of a vector carried into the next. The PRBS31
checker runs 448 bits a cycle. Its reference advances by a fixed XOR matrix
of the 31-bit state, worked out by a constant function at elaboration, and
its error count is a pipelined adder tree, so the counters lag the vector by
a fixed number of cycles.

Output stream
-------------

The source cannot stall, so the FIFO only absorbs sink stalls. It holds the
beat on the port and four more, which is the sink contract of the interface
datasheet. Writing starts only with the FIFO empty, so every period of
active writing starts with the full allowance of stall cycles.

Register file
-------------

Shadowed fields have a written copy and an active copy. ``UPDATE.APPLY``
copies every shadowed field in one cycle, and the units delay the active
copy to the stage that uses it. The coefficient banks are read and written
through the FFE's host port, and refusals are decided in the access phase
from the effective owner, the pending state and ``rst_n``.

Loops
=====

Clock recovery
--------------

The detector works on the expected FFE outputs ``d``, the scaled levels
``L a`` on the early tap and the learned level table on the late tap, so an
alpha error or a level compression no longer moves the lock point. Each
vector first reads the 16-entry expected-value table of its tap, and the
sums are regrouped by sample, so each ``y[p]`` meets the one difference
``d[p-1] - d[p+1]``. The products are exact radix-4 Booth rows of ``y``
selecting 0, 1 or 2 times the difference, stored with inverted sign bits so
that one constant corrects every row, and reduced with the carried end terms
in a pipelined carry-save tree. The sum is rounded by ``2**6`` back to the
units of ``y``, so the gains keep the meaning they had with the symbol
detector, and the detector latency stays at 6 cycles. The proportional and
integral shifts decode from gains picked one cycle ahead, and the phase step
is formed for the unsaturated ``F'`` and for both saturation limits in
parallel, each with its clamp test. The update then only selects among them.
In preset ranking the write edge turns the phase by ``min(STEP, MAX_STEP)``
whole codes instead of an update, so the step bound holds there as well.

Adaptation
----------

The engine captures the 32-sample window of one position per vector from the
ingress output and its predecessor, and holds it in a 64-word RAM through the
wrapper until the vector's decisions reach the late tap. The error sign is
found without forming the target: the product ``L alpha`` is kept in a
register, so the sign needs only additions in the update cycle. A second
error sign at the position before takes the same terms. Twenty-nine tap
accumulators and ``LA`` update in that cycle. The ``alpha`` step decided
from the two signs is registered and taken by ``AA`` one cycle later, which
keeps both late signs off the candidate products of ``L alpha``. Tap
``C + 1`` is updated one more cycle later from registers: its own step, the
error sign and the pull (the held main tap shifted by ``8 - MU_TARGET``)
are registered and added behind a 32-way read of its accumulator, so the
pull adds no adder to the late paths of the other taps. The shadow bank is
written one word per cycle from the rounded accumulators, followed by the
commit request.

The acquisition gear is a 16-bit down-counter loaded at the start of MLSE
mode. Its nonzero flag is a register, and the geared step sizes are chosen
by a 4-bit multiplexer between ``MU`` and ``MU - GEAR_MU`` (and likewise for
``MU_TARGET``), both formed from register fields, so the gear adds one
multiplexer level ahead of the step shifters. The flag also reaches the
sequencer, which holds the lock decision of MLSE enable until it falls.

The alpha dither is a phase register with a 12-bit timer and two 18-bit
counts. The low-margin flags of positions 0 to 31 of the late tap are
registered ahead of their popcount, as in the lock test. The dither issues
its steps through the same registered step request as the error-sign
criterion, with a registered ramp flag that selects a step of one integer
LSB of ``alpha`` and the matching pull shift, so every step stays within the
nine product candidates.

Link sequencer
--------------

The sequencer is one state register with a timer, a window counter and a
run counter of good or bad windows. The lock test counts the unreliable
flags of positions 0 to 31 of the selected tap in a registered popcount, and
sums the proportional terms of the clock recovery updates into a 36-bit
drift sum, so the compare is exact for any window length.

The preset ranking is a module of its own beside the state register. It
counts the slots of the ranking from the sequencer timer, requests each
preset load with its index, and adds the per-cycle count of the lock test
into a saturating 16-bit score during the second half of each slot. The
four scores are compared pairwise as they settle, so at the end of the
ranking the stable order only selects among precomputed compares, with the
last locked preset moved to the front. The search walks that order, loading
each preset at its bin 0, and the early fail compares the running window
count with ``SEQ_EARLY.THRESH`` in every cycle of a bin once ``START``
windows have passed. The hold flag of the coefficient banks is a register
loaded from the next state, set from wait for signal to FFE training.

The scale tracker sums ``|y|`` over the same 32 positions of the early tap
in one registered adder tree and moves ``TA`` by the rounded difference to
``64 (TA >> 8)`` over 32 in the next cycle. It drives the load port of
``LA`` in the adaptation engine, which also takes ``ADAPT_INIT.SCALE`` at
the acquisition start and at the host's shadow commit, so ``L`` needs no
second accumulator and the product ``L alpha`` is formed as for any load.
The slicer takes ``L`` into its settings pipeline in place of
``SLICER_CFG.SCALE``, so a new ``L`` reaches the comparators with the
vector it belongs to.

Calibration and monitor
=======================

TI-ADC calibration
------------------

The calibration reads positions 0 to 31 of the ingress output, one sample of
every slice in every vector, so its size does not grow with the lane width.
Each slice has four accumulators (error, magnitude, skew term and hits).
After the accumulation window the sums are read out one slice per cycle
through one shared pipeline in 72 processing cycles. A first pass forms the
sums over the updating slices, and a second pass forms every slice's sign
step and removes the common mode with a constant table of ``round(4096 / n)``,
so no divider is needed. The corrections are kept with four fraction bits
and change only at the update edge, so the ingress and ``skew_trim`` switch
between two vectors.

Monitor
-------

The histogram keeps two 32-bit bins per word in a 128-word RAM through the
wrapper. A sample is binned in two register stages and then read, added and
written back, with the last written word forwarded, so samples of
consecutive cycles that fall into one word are counted correctly. The
comparison of slicer and final decisions holds the early-tap symbols for
50 cycles in a RAM through the wrapper and counts the differences and the
unreliable flags in a two-stage tree of popcounts over groups of 32
positions. The SNR estimate squares one sample per vector, and
its dB value comes from two piecewise-linear base-2 logarithms of the
window sums, so it needs no divider either.

Latency
=======

The latency budget is fixed in ``dm_pkg`` and met exactly by construction.
The ``latency`` and ``latency_mlse`` tests of ``make test`` measure it at
the ports. The budget by stage is given below.

=======================  ======  ========================================
Stage                    Cycles  Content
=======================  ======  ========================================
Ingress                  4       Register, alignment and offset, gain,
                                 rounding and saturation
FFE                      5       Cursor shift and recode, partial products
                                 and four compressor levels, two levels,
                                 final add and rounding, output register
Slicer or MLSE path      50      Slicer, RAM delay, output register, or
                                 input, block wait, 32 ACS stages,
                                 traceback, result delay
Path select              1
Decoder                  2       Precoding inverse, Gray decode
Output FIFO              1       Port register
Total                    63      Requirement at most 64 in MLSE mode
=======================  ======  ========================================

Verification
============

The testbench is SystemVerilog with a C reference model over DPI-C. The
model has three parts: the channel, TI-ADC and phase-interpolator model, the
bit-true transaction model of the lane, and a double-precision model of the
same receiver. The bit-true model follows the interface datasheet and shares
no code with the RTL. It runs on the samples the lane actually received, so
closed-loop runs compare exactly. The channel profiles are given in the
channel datasheet.
