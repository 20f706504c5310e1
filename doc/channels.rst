..
   =============================================================================
   channels.rst : channel profiles and TI-ADC model
   =============================================================================

Channel Profiles and ADC Model
==============================

1. Signal Chain
---------------

The testbench drives the lane from a C model of the transmitter, the optical
channel, the phase interpolator and the 32-slice time-interleaved ADC
(``dv/model/dm_chan.c``). The channel is evaluated in continuous time, so the
ADC model can return a sample at any phase the lane commands. Each sample is
the sum of the transmitted levels weighted by the pulse response at the
sampling instant, plus white Gaussian noise, followed by the slice gain and
offset and an 8-bit quantizer.

The pulse response is a one-UI NRZ pulse through a Gaussian low-pass filter
and one real pole. Its peak is placed at ``t = 0``, so pi code 0 with no
offset samples every symbol at the peak of its own pulse. The levels are
AC-coupled (their mean is removed), and level compression and asymmetry
appear as unequal level spacing.

2. Transmitter
--------------

Data comes from a PRBS31 generator (x^31 + x^28 + 1, not inverted) or from a
seeded random source. Symbol ``n`` takes stream bits ``2n`` and ``2n+1``, and
the first stream bit is the first bit the PRBS31 checker sees (``tdata`` bit
0). The PRBS31 state is seeded from the channel seed and is never zero.

The mapping from the two data bits to the level index is given below.

========  ========  ===========  =====
MSB       LSB       Level index  Level
========  ========  ===========  =====
0         0         0            -3
0         1         1            -1
1         1         2            +1
1         0         3            +3
========  ========  ===========  =====

When the precoder is on, the level index ``g[n]`` is replaced by
``p[n] = (g[n] - p[n-1]) mod 4`` with ``p[-1] = 0``. The receiver undoes it
with ``g[n] = (p[n] + p[n-1]) mod 4``.

3. Profiles
-----------

Three profiles are used for verification, and a fourth (``ideal``) has no
ISI, compression, noise or jitter, so every sample is exactly
``32 x {-3, -1, +1, +3}``. The parameters of the verification profiles are
listed below. Levels are shown as sent, after AC coupling, in level units.

===========================  ============  ============  ============
Parameter                    short (0)     long (1)      jittery (2)
===========================  ============  ============  ============
Default seed                 0x5a17c0de    0x10e6c4a1    0x717e7e11
Gaussian -3 dB bandwidth     0.45 baud     0.27 baud     0.38 baud
Pole time constant           0.10 UI       0.50 UI       0.20 UI
Level -3                     -2.970        -2.940        -2.980
Level -1                     -0.930        -0.870        -0.880
Level +1                     +0.990        +0.990        +1.020
Level +3                     +2.910        +2.820        +2.840
Sampled pulse h(-1)          0.052         0.170         0.092
Sampled pulse h(0)           0.893         0.566         0.794
Sampled pulse h(+1)          0.056         0.223         0.113
Sampled pulse h(+2)          0.000         0.033         0.001
Random jitter                0.010 UI rms  0.010 UI rms  0.025 UI rms
Sinusoidal jitter amplitude  0.020 UI      0.020 UI      0.060 UI
Sinusoidal jitter frequency  1e-5 baud     1e-5 baud     2e-5 baud
Default SNR                  26.0 dB       33.0 dB       28.0 dB
SNR for BER 1e-4             19.4 dB       27.2 dB       21.7 dB
ADC gain                     36 LSB/level  38 LSB/level  36 LSB/level
===========================  ============  ============  ============

SNR is the mean square of the transmitted levels over the noise variance, both
taken at the ADC input in level units. The noise is added after the channel,
so the FFE enhances it. The SNR for BER 1e-4 in this table is the point where
the double-precision slicer receiver (full-response FFE at cursor 8,
precoder off, pi code 0) gives a bit error ratio of 1e-4. The precoder
roughly doubles that ratio. The BER tests of the lane use the MLSE points of
section 7 instead. The sinusoidal jitter phase is drawn from the seed.

4. Sampling Instant
-------------------

Sample ``n`` (vector ``v``, position ``p``, ``n = v x LANE_WIDTH + p``) is
taken from slice ``s = p mod 32`` at the time below, in UI.

.. code-block:: text

   t[n] = n + n x ppm x 1e-6 + phase / 128 + offset
            + skew[s] + trim[s] / 1024 + sj x sin(2 pi f_sj n + phi) + rj x N(0,1)

The terms are defined in the following table.

===============  ==========================================================
Term             Meaning
===============  ==========================================================
``phase``        Unwrapped phase in codes. The first step loads the pi code.
                 Every later step adds ``(code - previous) mod 128`` read as
                 a signed step in -64..63, so a wrap across 127/0 is an
                 ordinary step. A larger code samples later.
``ppm``          Frequency offset. The sampling period is
                 ``(1 + ppm x 1e-6)`` symbol periods.
``offset``       Static channel delay, set by the testbench (for example a
                 random start phase for acquisition).
``skew[s]``      Intrinsic slice timing skew in UI. Positive samples later.
``trim[s]``      Skew trim code from the lane, signed, 1/1024 UI per LSB.
                 Positive samples later.
``sj``, ``rj``   Sinusoidal and random jitter of the profile.
===============  ==========================================================

With a phase that follows the frequency offset, the lane keeps sampling the
same symbols. ``dm_chan_symbol_offset`` gives the transmitted symbol nearest
to sample ``n`` minus ``n``, so a test can align decoded data with
``dm_chan_tx_bits`` after the phase has moved by whole UIs.

5. TI-ADC
---------

Every slice applies its own gain and offset to the received signal in LSB
units and then quantizes it. The per-slice controls are listed below. All of
them default to an ideal slice.

=====================  =======  ============================================
Control                Default  Effect
=====================  =======  ============================================
Gain                   1.0      Multiplies the signal before the offset.
Offset                 0 LSB    Added before rounding.
Skew                   0 UI     Adds to the sampling instant.
Retiming latency       0        With 1, the sample of vector ``v`` appears
                                at its position in vector ``v - 1``. It is
                                taken with the pi code of that earlier step.
Saturation             off      High forces 127, low forces -128, clip
                                multiplies the input by 8 before the
                                quantizer.
=====================  =======  ============================================

The quantizer rounds to nearest (half up) and saturates to -128..127. The
ADC input before rounding is available per position for the
double-precision model (``dm_chan_last_analog``), at the same positions as
the samples.

6. FFE Design
-------------

``dm_chan_design_ffe`` computes a 32-tap MMSE equalizer for a 1+0D target
from the sampled pulse at pi code 0 with no frequency or static offset. The
tap convention is ``y[n] = sum c[k] x[n + C - k]`` with ``C`` the cursor. The
design accounts for the noise of the current SNR setting, the quantizer and
the level nonlinearity. Coefficients are 10-bit signed with 1.0 = 256, and
the main tap is 256 unless another tap would exceed 500. The returned level
scale ``L`` holds for ``y = round(sum c x / 64)``, so the PAM4 levels at the
FFE output are ``L x {-3, -1, +1, +3}`` and the slicer thresholds are 0 and
``+/-2L``. ``dm_chan_design_ffe_scaled`` scales the same taps to a
requested ``L``.

For the MLSE the equalizer is designed for a partial-response target
``1 + alpha D``, a main cursor of 1 and a first post-cursor ``alpha`` (0 to 1)
in level units. The first post-cursor is then left to the Viterbi instead of
being cancelled, which takes away much of the FFE's noise enhancement on a
channel with a large post-cursor. The design functions are listed below.

==============================  ==============================================
Function                        Result
==============================  ==============================================
``dm_chan_design_target_real``  Real taps on ADC input values, unit main tap,
                                and the level scale of ``z = sum c x``
``dm_chan_design_levels``       Expected ``z`` for every pair of current
                                symbol ``a`` and previous symbol ``a'``, at
                                index ``4a + a'``
``dm_chan_design_target``       10-bit taps, the level scale ``L`` of ``y``
                                and the level table in ``y`` LSB
==============================  ==============================================

The level table includes the level compression and asymmetry of the profile.
It takes only the current and previous symbols into account, because the
AC-coupled levels have zero mean, so the other symbols add nothing to the
expected output. The lane takes ``round(256 alpha)`` in its ``ALPHA``
register fields.

The integer form scales the taps as far as four limits allow: the main tap at
most 256, every tap at most 500, every table entry at most 400 ``y`` LSB and
every step between adjacent levels of the table at most 144 ``y`` LSB. The
entry limit leaves room for the noise in the 10-bit ``y``. The step limit is
set by the MLSE branch metric, which clips ``|y - T|`` at 127 (see section 8).
The limits are applied before the taps are rounded to integers, so the table
of the rounded taps can pass a limit by about one LSB (a step of 145 on the
short and jittery profiles in section 8). The full-response functions above
are the same design at ``alpha = 0``, without the last two limits, and the
slicer-mode bring-up of the lane uses them.

The designed taps at cursor 8 and the default SNR are shown below. Taps 0
to 2 and 13 to 31 are zero for every profile.

=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
Profile  L     c3    c4    c5    c6    c7    c8    c9    c10   c11   c12
=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
short    125   0     0     0     1     -15   256   -16   1     0     0
long     62    -1    3     -8    27    -85   256   -103  28    -7    2
jittery  107   0     0     0     3     -30   256   -37   5     -1    0
=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

6.1 Preset Family
~~~~~~~~~~~~~~~~~

The four FFE presets of the lane reset to a family of fixed equalizers that
covers the bandwidth range of the profiles, so the sequencer can open the eye
of an unknown channel from a cold start. ``dv/model/gen_presets.c`` designs
the family and writes ``rtl/pkg/dm_preset_pkg.sv`` and
``dv/model/dm_presets.h`` (``make presets``). Neither file may be edited by
hand.

Each set is the MMSE equalizer for a one-UI NRZ pulse through a Gaussian
low-pass filter, sampled at the pulse peak, without a pole, level compression
or jitter. The design uses the target ``1 + 0D``, 32 taps at cursor 8 in the
tap convention above, 36 LSB per level, and a noise loading of white noise at
an SNR of 19 dB (as defined in section 3) plus the quantizer noise of 1/12
LSB\ :sup:`2`. The taps are scaled so that the level scale of
``y = round(sum c x / 64)`` is 64 on that channel, and are then rounded to 10
bits. Set ``i`` has a -3 dB bandwidth of ``0.37 x 0.8^i`` baud, so index 0 is
the widest.

The narrowest set lies near the -3 dB bandwidth of the long profile with its
pole (0.20 baud). The widest lies below that of the short profile (0.43 baud),
because a set at 0.37 baud opens the short profile about as well at the best
phase (3.6 % against 3.0 % of unreliable positions, measured as below) and
keeps it open over a wider phase range (a mean of 29.9 % against 32.5 % over
all pi codes), which the ranking rewards. The sets are listed below. They are
symmetric about the cursor because the Gaussian pulse is.

======  =========  ======  ====  ========  =========  ============
Preset  Bandwidth  Cursor  c8    c7, c9    c6, c10    Nonzero taps
======  =========  ======  ====  ========  =========  ============
0       0.370      8       138   -13       1          c6 to c10
1       0.296      8       165   -29       5          c5 to c11
2       0.237      8       216   -61       15         c4 to c12
3       0.189      8       313   -116      28         c1 to c15
======  =========  ======  ====  ========  =========  ============

The check mode of the generator counts the early-tap positions that the lock
test of the interface datasheet (Link sequencer) would call unreliable with
each set. Every profile runs at its SNR point of section 7 with its own seed,
jitter and ADC gain, at each of the 128 pi codes for 256 vectors of 224
samples, the first two of which fill the taps. The output ``y`` is formed from
the 8-bit samples as the lane forms it. The slicer uses derived thresholds at
the scale ``S = mean |y| / 2`` of the run and a margin of 25 (the reset
``SLICER_CFG.MARGIN``), and a position counts when its flag is 0 or ``y`` lies
outside ``t +/- B``. The scale tracker and the window timing of the sequencer
are not modelled. The figures were measured with the commands below.

.. code-block:: text

   make build/model/gen_presets
   build/model/gen_presets --check dv/tests/cases/snr_points.txt

The fractions at the best pi code of each set are listed below, with the
level scale ``S`` at that code in parentheses.

========  ========  =============  =============  =============  =============
Profile   SNR       Preset 0       Preset 1       Preset 2       Preset 3
========  ========  =============  =============  =============  =============
short     19.21 dB  3.6 % (67)     17.0 % (77)    37.2 % (101)   26.4 % (145)
long      23.91 dB  54.5 % (42)    47.4 % (47)    23.9 % (56)    12.6 % (75)
jittery   20.94 dB  5.7 % (58)     4.9 % (68)     27.7 % (85)    39.7 % (124)
========  ========  =============  =============  =============  =============

Preset 0 fits the short profile, preset 1 the jittery profile and preset 3
the long profile, each below the 15 % of the reset ``SEQ_LOCK.THRESH``.
Preset 2 is the best set on none of the three.

The means over all 128 pi codes are listed below. They stand for the
ranking, in which the phase turns through the UI while the counts are
summed.

========  ========  ========  ========  ========
Profile   Preset 0  Preset 1  Preset 2  Preset 3
========  ========  ========  ========  ========
short     29.9 %    31.5 %    40.1 %    38.8 %
long      58.6 %    55.0 %    45.0 %    34.2 %
jittery   37.9 %    31.9 %    37.0 %    41.9 %
========  ========  ========  ========  ========

The mean ranks the best set of the previous table first on every profile.
The margin is smallest on the short profile, 1.6 percentage points between
presets 0 and 1, and preset 1 gives 17.0 % there at its best code.

7. Double-Precision Receiver
----------------------------

``dv/model/dm_float.c`` runs the designed FFE with real coefficients on the
unquantized ADC input, a three-threshold slicer at 0 and ``+/-2L``, the
precoding inverse and the Gray decode. Its outputs for a vector are
available one step later, because the taps before the cursor read the next
vector. ``dm_float_ber`` and ``dm_float_find_snr`` run a profile at pi code 0
and return the bit error ratio or the SNR for a target ratio.

The same model also runs a four-state MLSE. ``dm_float_design`` designs its
FFE for the target ``1 + alpha D`` and loads the level table of that design,
and a Viterbi with squared Euclidean branch metrics and a traceback of at
least 256 symbols decides on it. ``dm_float_mlse_ber`` can train the table
on transmitted symbols instead, as the mean FFE output for each pair.

The BER tests of the lane run at the SNR points in
``dv/tests/cases/snr_points.txt``, which ``dv/model/gen_snr_points.c``
generates (``make snr-points``, about four minutes). For each profile the
generator finds the SNR where the MLSE receiver at ``alpha = 0.5`` gives a
bit error ratio of 1e-4. It then runs the receiver at that SNR for every
``alpha`` from 0 to 1 in steps of 1/16, over 2x10^6 symbols each, and
keeps the one with the lowest BER (the smaller ``alpha`` on a tie). The SNR
is found again for that ``alpha``, and the pick is repeated until it stands,
at most three times. Every run uses the profile's own seed, so the grid
compares receivers on the same noise. The SNR search is a bisection down to
0.04 dB over 6x10^6 symbols per run, interpolated in log BER, and the result
is rounded to 0.01 dB.

The file also gives three bit error ratios at the chosen SNR, each over 6x10^6
symbols: the chosen receiver, the MLSE at ``alpha = 0`` and the slicer on the
full-response FFE. The points are listed below.

========  =======  =====  ============  ===============  ===============
Profile   SNR      alpha  MLSE BER      MLSE, alpha 0    Slicer, alpha 0
========  =======  =====  ============  ===============  ===============
short     19.21    0.125  1.001e-4      1.238e-4         1.301e-4
long      23.91    0.625  9.95e-5       3.174e-3         3.644e-3
jittery   20.94    0.250  9.98e-5       2.117e-4         2.433e-4
========  =======  =====  ============  ===============  ===============

The long profile gains most. At the same SNR the full-response MLSE is 32
times worse there, so the partial-response target moves its 1e-4 point by
about 3 dB. The short profile has little post-cursor to leave, and its
optimum is near 0.

Eight-State Receiver
~~~~~~~~~~~~~~~~~~~~

The model also runs the reduced-state trellis of the eight-state MLSE build
on the target ``1 + alpha D + beta D^2``, with the states, the candidate
order and the per-survivor ``a[n-2]`` of the datasheet, real metrics and the
same traceback of at least 256 symbols. ``dm_float_design2`` designs the FFE
by MMSE for the two-tap target and loads the 64-entry table of that design.
The branch metric is the squared error, or the absolute error after
``dm_float_set_metric``.

Its points are in ``dv/tests/cases/snr_points_8.txt``, which
``dv/model/gen_snr_points8.c`` generates (``make snr-points-8``, about 15
minutes on three cores). For each profile the generator starts from the
four-state ``alpha`` with ``beta = 0`` and finds the SNR for a BER of 1e-4
as above. At that SNR it runs a grid of ``alpha`` from 0 to 1 and ``beta``
from -0.25 to 0.75 in steps of 1/8, then the eight neighbours of the best
point in steps of 1/16, over 2x10^6 symbols each. The lowest BER wins, and a
tie goes to the smaller ``alpha``, then to the smaller ``|beta|``. The SNR
and the pick are repeated as for the four-state points. The gain is the
four-state SNR of the previous table less the eight-state SNR.

The minimum-MSE ``beta`` is found as the adaptation would settle. The main
tap is 1, the first precursor keeps its value from the minimum-BER design
and ``alpha`` stays at its pick, while the other taps, ``L`` and the weight
``L beta`` of ``a[n-2]`` are fitted by least squares over 2x10^6 symbols of
the channel at the eight-state SNR. The receiver is then run at that
``beta``. The absolute-error metric is run at the same target, and its own
SNR for 1e-4 is given. Every BER in the table below is measured over 6x10^6
symbols at the eight-state SNR.

========  =====  =====  ======  =====  ==========  =========  ===========  =========  ===========
Profile   SNR    alpha  beta    Gain   BER         MSE beta   BER at MSE   Absolute   Absolute
                                (dB)                          beta         error BER  error SNR
========  =====  =====  ======  =====  ==========  =========  ===========  =========  ===========
short     19.21  0.125  0       0.00   1.001e-4    0.010      1.016e-4     1.722e-4   19.58
long      23.65  0.750  0.1875  0.26   9.94e-5     0.265      1.104e-4     2.683e-4   24.30
jittery   20.90  0.313  0.0625  0.04   9.98e-5     0.076      9.93e-5      2.897e-4   21.79
========  =====  =====  ======  =====  ==========  =========  ===========  =========  ===========

The second post-cursor gains 0.26 dB on the long profile and almost nothing
on the other two. The short profile keeps ``beta = 0``, where the trellis
decides as the four-state one does. The minimum-MSE ``beta`` lies 0.077
above the minimum-BER point on the long profile and raises its BER by 11 %,
while the gap is below 0.015 with no measurable cost on the short and
jittery profiles. The absolute-error metric costs 0.4 to 0.9 dB.

8. Measured Results
-------------------

The bit error ratios below are printed by the model self-test
``model/chan`` (``make test``), at pi code 0 with the designed FFE at cursor
8 and the slicer. The integer path uses the 8-bit samples, the 10-bit taps
and ``y = round(sum c x / 64)``, and runs 224,000 symbols with the precoder
off and on. The double-precision path runs 1,000,000 symbols.

===========  =============  ==========================  ======================
Profile      SNR            Integer path                Double precision
===========  =============  ==========================  ======================
short        26.0 dB        0 in 448,000 bits, both     not run
long         33.0 dB        0 in 448,000 bits, both     not run
jittery      28.0 dB        0 in 448,000 bits, both     not run
short        19.4 dB        not run                     9.2e-5
long         27.2 dB        not run                     1.01e-4
jittery      21.7 dB        not run                     9.7e-5
===========  =============  ==========================  ======================

The lane's branch metric was checked against these scales by
``dv/model/mlse_scale.c`` (``make mlse-scale``). It runs the integer design
of each profile at its SNR point over 4x10^6 symbols with the 8-bit samples,
``y = round(sum c x / 64)`` saturated to 10 bits, the table rounded as the
lane rounds it, and a full-length Viterbi with the lane's metric
``min(min(|y - T|, 127)**2 >> SHIFT, 2047)``. The same run with the plain
squared error shows what the clip and the cap cost. The results are listed
below, with the largest step between adjacent levels and the table peak in
``y`` LSB.

========  ===  =====  =====  ========  ==========  ========  ========  ========
Profile   L    Step   Peak   Model     Unclipped   SHIFT 2   SHIFT 3   SHIFT 4
========  ===  =====  =====  ========  ==========  ========  ========  ========
short     69   145    237    9.79e-5   1.011e-4    1.015e-4  1.011e-4  1.010e-4
long      66   144    334    1.03e-4   1.066e-4    1.240e-4  1.065e-4  1.067e-4
jittery   66   145    256    1.01e-4   1.034e-4    1.035e-4  1.032e-4  1.034e-4
========  ===  =====  =====  ========  ==========  ========  ========  ========

With ``SHIFT`` at 3, as the BER tests set it, the clip costs no BER, and no
sent pair had ``|y - T|`` above 127. ``SHIFT`` 2 costs 16 % on the long
profile, whose outer levels lie further apart, because the metric reaches its
2047 cap once ``|y - T|`` passes 90. With the step limit of section 6
taken out of the design (``L`` 117 and a step of 229 on the short profile),
the same target gave 1.59e-4 at ``SHIFT`` 3 against 9.94e-5 unclipped on
the short profile, and 1.13e-4 against 1.03e-4 on the jittery profile.

9. DAC Model
------------

The transmit lane drives a DAC whose model (``dv/model/dm_dac.c``) maps a
signed code ``c`` from -128 to 127 to an output in LSB, where an ideal DAC
gives the code itself. With ``x = c / 128`` the output is

.. code-block:: text

   out(c) = c (1 - k x^2) - b x^2 + e(c)

The first term is a cubic compression, which pulls the outer levels in more
than the inner ones. The second is a quadratic INL bow of ``b`` LSB at code 0
against the line through the end codes, with its offset removed so that code
0 gives 0. It makes the upper and lower eyes unequal. The last term is a
random error of each code, drawn once from a Gaussian with the seed. It has
no structure that a segment table could follow, so it sets the floor of any
correction. ``dm_dac_out_static`` gives the output without it, and
``dm_dac_ideal`` sets every term to 0.

The default figures are listed below. They are chosen so that the
uncorrected DAC misses the ratio level mismatch target and a 16-segment table
meets it.

=========================  ======  ==============
Parameter                  Symbol  Default
=========================  ======  ==============
Compression                k       0.20
INL bow                    b       1.5 LSB
Random error per code      r       0.15 LSB rms
Seed                               0x0dac5eed
=========================  ======  ==============

At these figures the output reaches 100.5 LSB at code 127, so a linear
target ``y / 4`` above about 400 ``y`` LSB cannot be reached.

``dm_dac_fit`` returns the 17 breakpoint codes of the transmit
predistortion. It starts from the inverse of the static transfer at every
breakpoint and then moves one breakpoint at a time by one code while the
squared error against ``y / 4`` falls, over every ``y`` whose target lies
within the output range. The codes stay within the signed 9-bit range of the
table.

The results below are printed by the model self-test ``model/tx``
(``make test``). The ratio level mismatch is taken on the four levels of the
reset FFE set (codes -48, -16, +16 and +48 through the identity table). The
deviation is that of the static output from ``y / 4`` over 24,704 symbols of
a PRBS31 run of the transmit model, with the taps -24, 160 and -32 at cursor
1 so that ``y`` takes many values. The targets are a mismatch of at least
0.98, and a deviation of at most 0.5 LSB rms and 1 LSB peak.

================================  ==============  ============
Figure                            Identity table  Fitted table
================================  ==============  ============
Ratio level mismatch              0.962           0.981
Deviation from ``y / 4``, rms     2.31 LSB        0.283 LSB
Deviation from ``y / 4``, peak    7.09 LSB        0.636 LSB
================================  ==============  ============

10. Loopback
------------

In the loopback testbench (``dv/loopback``) the channel takes its levels from
the transmit lane instead of its own source. ``dm_chan_set_external`` is
called once before the first step with the nominal level of each symbol,
which then serves for the SNR and the FFE design in place of the profile's
levels. Each cycle ``dm_chan_push_level`` appends the DAC output of every
position of the lane's vector, divided by 16 LSB per level unit, so code 48
is level 3. Every level is AC-coupled by the mean of the nominal levels. Four
vectors of silence are pushed first, because the pulse reaches 9 symbols
ahead of the sample. A sample that would reach a symbol not yet pushed is
counted (``dm_chan_external_starved``), and every loopback run requires that
count to be 0.

Both lanes run at width 32 with the transmit lane's reset FFE set and a
PRBS31 source. The receive lane is brought up as in its BER tests, with the
host-loaded design for the target ``1 + alpha D`` of the profile, and
decides on the MLSE path. Its PRBS31 checker counts the bit errors, and the
receive scoreboard compares the decoded bits with the source bits as well.
The transmit lane's ports are compared with its bit-true model in every
cycle. The runs at the default SNR measure 20,000 cycles, in which the
checker counts 20,005 vectors, and must be error-free with precoding off and
on at both ends. The results of ``make loopback`` are listed below.

===========  =========  ==========================  =============================
Profile      SNR        Precoding off               Precoding on
===========  =========  ==========================  =============================
short        26.0 dB    0 in 1,280,320 bits         0 in 1,280,320 bits
long         33.0 dB    0 in 1,280,320 bits         0 in 1,280,320 bits
jittery      28.0 dB    0 in 1,280,320 bits         0 in 1,280,320 bits
===========  =========  ==========================  =============================

At the SNR point of each profile from section 7, the same run over 62,500
cycles gives the bit error ratios below, with precoding off. They are the
scoreboard's ratios over the 4,000,384 decoded bits it compares with the
transmitter, the count the README gives as well. The three runs of a profile use the same channel seed, so they draw the
same noise sequence, scaled to the SNR of their own nominal levels. Each run
designs the receive lane for its own nominal levels, so the level table
follows the uncorrected DAC as well. The bit error ratio is reported and not
held to a target, apart from a bound of 1e-3 that catches a broken link.

========  ========  ======================  ==========  ======================
Profile   SNR       Nonlinear, fitted       Ideal DAC   Nonlinear, identity
========  ========  ======================  ==========  ======================
short     19.21 dB  1.107e-4                1.077e-4    1.230e-4
long      23.91 dB  8.52e-5                 8.37e-5     1.077e-4
jittery   20.94 dB  8.27e-5                 7.97e-5     9.10e-5
========  ========  ======================  ==========  ======================

The same run with precoding on at both ends and the fitted table
(``loopback_ber_precode_p0`` to ``p2``) uses the channel seed of the BER run
of its profile. It is held to twice the specification's BER target of 1.5
times the double-precision model at the SNR point, because an isolated
symbol error of a precoded stream decodes as two. The model's figure is the
``ber`` column of section 7, taken with precoding off. The results are
listed below.

========  ========  ==========  ===============  ==========
Profile   SNR       BER         Ratio to model   Limit
========  ========  ==========  ===============  ==========
short     19.21 dB  2.050e-4    2.05             3.003e-4
long      23.91 dB  7.30e-5     0.73             2.985e-4
jittery   20.94 dB  1.585e-4    1.59             2.995e-4
========  ========  ==========  ===============  ==========

A programmed transmit FFE is given to the channel with
``dm_chan_set_design_filter``, in the transmit lane's tap convention with
unity at 1.0. The FFE design then works on the pulse filtered by it, while
the sampling is unchanged, since the pushed levels already carry the
filter. The noise is still set from the nominal levels of the reset set, so
a pre-emphasis lowers the received signal as it would on a real link. The
model self-test ``model/chan`` checks the tap convention on the ideal profile
with the filter -0.15, 0.6, -0.25 at cursor 1. The design with the filter
decides 200 vectors of 224 symbols without error, and the design given the
mirrored filter gives 4,812 bit errors.

``loopback_ffe_p1`` runs the long profile at its default SNR with the two
sets of ``dv/tests/cases/loopback_tx_ffe.txt``, a short pre-emphasis at
cursor 1 whose tap magnitudes add up to 128. The peak code therefore stays
at 48, as with the reset set. The first set is committed before the lane
enable and the second after 10,000 measured cycles, while data flows, and
the active taps are read back after each commit. After the second commit
the host reloads the receive lane's design for the new set. The run must be
error-free, and it is listed below.

=======================================  =============================
Figure                                   ``loopback_ffe_p1``
=======================================  =============================
Bit errors after the MLSE switch         0 in 1,290,240 bits
PRBS31 lock after the lane enable        69 cycles
Transmit cycles against the model        20,755, no mismatch
=======================================  =============================

Note that the design of the first set, left in place after the second
commit, gave 2 bit errors in the 10,000 cycles after it. The errors came
one at a time, 4,000 and 5,500 cycles after the commit, and not at the
commit itself.

11. Special Cases
-----------------

Loss of signal scales the received signal by 0.01 and keeps the noise, so
the samples carry noise only (about 4 LSB rms on the short profile).

A burst sends symbols ``start`` to ``start + length - 1`` at level index
``(p + shift) mod 4``, with a shift of 2 unless set otherwise. The precoder
state and the data bits are not changed. With the precoder on and a shift of
2, only the first burst symbol and the symbol after the burst decode wrongly.
A shift of 1 or 3 corrupts every decoded symbol from the first burst symbol
to the symbol after the burst.

The transmitted symbols are kept in a ring of 2^18 symbols (1,170 vectors of
224), which covers the lane latency and several hundred UI of phase
movement.
