=============================================
Domaso-DSP Transmit Lane: Interface Datasheet
=============================================

.. sectnum::

Design
======

The transmit lane ``dm_tx_lane`` is the companion of the receive lane. It
takes 448 Gray-coded bits per cycle from the host-side FEC on an
AXI4-Stream slave and drives a 224-way time-interleaved DAC with one vector
of ``LANE_WIDTH`` signed 8-bit codes in every cycle of the lane clock
``clk`` (480 MHz). ``LANE_WIDTH`` has the meaning and rules it has in the
receive lane: a multiple of 32 from 32 to 224, 224 by default.

The data path is the stream input, the encoder (source select, Gray encode,
optional precoding), an 8-tap symbol FFE, the DAC predistortion and the
output register. Every unit has a fixed latency and never stalls, so the lane
takes one vector slot in every cycle and puts one vector on ``dac_code`` in
every cycle. An APB4 register file controls the lane.

Symbols, slots and vectors
--------------------------

Slot ``v`` is the vector slot of cycle ``v`` at the stream input. While the
lane runs, every slot carries one vector of ``LANE_WIDTH`` symbols: an
accepted beat, a fill vector, a PRBS31 vector or a pattern vector. A slot
that carries none of them is not valid. Position ``p`` of slot ``v`` holds
symbol ``n = LANE_WIDTH*v + p``, and index 0 is the oldest symbol.

The lane runs in cycle ``v`` when ``CTRL.LANE_EN`` is 1, ``rst_n`` is high
and ``presetn`` is high in that cycle. A slot is valid only if the lane runs
in every cycle from ``v`` to ``v + 13``, so stopping the lane or resetting
it discards every slot in flight.

A symbol is a PAM4 level index from 0 to 3 for the levels -3, -1, +1 and +3.
On the stream, symbol ``p`` of a beat occupies ``tdata[2p+1:2p]``, with bit
``2p`` the LSB and bit ``2p+1`` the MSB of its Gray code, exactly as on the
receive lane's output. The serial bit order, used by the PRBS31 generator,
is ``tdata`` bit 0 first.

Numbers are two's complement where signed. Every rounding adds half an LSB
of the result and shifts right arithmetically, so ties round toward plus
infinity. Saturation clips to the most positive or most negative value of
the result width.

Ports
=====

All ports are synchronous to ``clk``. The table lists the ports of the top
module ``dm_tx_lane``. Both resets must be held low for at least four cycles
of ``clk``.

============================  =====  ==========================  ==============================================
Port                          Dir    Width                       Description
============================  =====  ==========================  ==============================================
``clk``                       in     1                           Lane clock, 480 MHz
``rst_n``                     in     1                           Lane reset, synchronous, active low
``presetn``                   in     1                           Register file reset, synchronous, active low
``s_axis_tvalid``             in     1                           Beat valid
``s_axis_tready``             out    1                           Beat accepted when high with ``tvalid``
``s_axis_tdata``              in     2*LANE_WIDTH                Gray-coded symbols, bit 0 first
``dac_code``                  out    8*LANE_WIDTH                Code of position ``p`` in bits ``8p+7:8p``
``psel``                      in     1                           APB4 select
``penable``                   in     1                           APB4 enable
``pwrite``                    in     1                           APB4 write
``paddr``                     in     12                          APB4 byte address
``pwdata``                    in     32                          APB4 write data
``pstrb``                     in     4                           APB4 byte strobes
``pprot``                     in     3                           APB4 protection, ignored
``prdata``                    out    32                          APB4 read data
``pready``                    out    1                           APB4 ready
``pslverr``                   out    1                           APB4 error
``irq``                       out    1                           Interrupt, level, active high
============================  =====  ==========================  ==============================================

``s_axis_tready`` is high in cycle ``c`` exactly when the lane runs in cycle
``c``. It is the AND of the ``CTRL.LANE_EN`` register with both reset inputs,
so no beat is accepted in a cycle in which either reset is low. ``dac_code``
and ``irq`` leave flip-flops.

Data path
=========

Latency
-------

The codes of slot ``v`` are on ``dac_code`` in cycle ``v + 14`` when the slot
is valid. Every other cycle shows code 0 at every position (squelch). The
latency from an accepted beat to its codes is therefore 14 cycles, in every
mode. A lane that starts running in cycle ``s`` shows code 0 up to cycle
``s + 13``, and a lane that stops running in cycle ``e`` shows code 0 from
cycle ``e + 1``. Output therefore starts and stops on vector boundaries, and
no stale or unknown vector reaches the DAC.

Stream input
------------

A beat is accepted in every cycle in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. While the slot's source is the stream (data
mode), the accepted beat is the slot's vector. In the other modes accepted
beats are discarded.

The stream has started once a beat has been accepted in data mode. Running
stops, ``rst_n`` and a switch of the source into data mode clear the started
state, and the slot of the switch is the first one that can start it again.
A data-mode slot of a running lane with ``s_axis_tvalid`` low is an
underflow if the stream has started before it. The slot then carries a fill
vector from the pattern source, ``UNDERFLOWS`` counts it and
``IRQ_STATUS.UNDERFLOW`` is set. A data-mode slot without a beat before the
stream has started is not valid and leaves as code 0.

For an underflow in slot ``v``, ``UNDERFLOWS`` and ``IRQ_STATUS.UNDERFLOW``
show it from cycle ``v + 2``. The count is made at the end of cycle ``v + 1``
whether or not the lane still runs then, so an underflow is counted even
when ``rst_n`` falls or the lane stops in cycle ``v + 1``. ``presetn`` low in
cycle ``v + 1`` resets the counter and the status bit instead.

An ``UPDATE.APPLY`` that leaves the source at 0 is not a switch into data
mode and keeps the started state. While the source is not the stream the
started state keeps its value, and it has no effect until the next switch
into data mode clears it.

Sources
-------

``ENC_CTRL.SOURCE`` selects the source of a slot, and ``ENC_CTRL.PRECODE``
the precoding. Both are shadowed: an ``UPDATE.APPLY`` written in cycle ``t``
applies them to slot ``t + 1`` and later. Each source gives a vector of
``2*LANE_WIDTH`` bits in ``tdata`` order.

======  ========  ==============================================================
Value   Source    Bits of the slot
======  ========  ==============================================================
0       Stream    The accepted beat, or a fill vector on an underflow
1       PRBS31    The next ``2*LANE_WIDTH`` bits of the generator
2       Pattern   Bit ``i`` is ``PATTERN`` bit ``i mod 64``
======  ========  ==============================================================

A fill vector is the pattern vector. The pattern is 32 symbols long, so it
repeats within every vector at every width. ``PATTERN`` and ``PRBS_SEED``
written in cycle ``t`` apply to slot ``t + 1`` and later.

The PRBS31 generator produces ``b[k] = b[k-31] xor b[k-28]``, not inverted,
which is the sequence the receive lane's checker locks to. It is loaded from
``PRBS_SEED`` for the first slot of every PRBS period (a PRBS slot of a
running lane whose previous slot was not a PRBS slot of a running lane):
``SEED`` bit ``j`` is ``b[j-31]``, so bit 30 is the last bit before the
first bit sent, and the first bit sent is ``SEED[0] xor SEED[3]``. Each later
PRBS slot continues the sequence. The seed is never 0.

Gray encode and precoding
-------------------------

The two bits of each position, (MSB, LSB), are mapped to a level index: 00
to 0, 01 to 1, 11 to 2 and 10 to 3. With precoding off the symbol sent is
``p[n] = s[n]``. With precoding on it is::

    p[n] = (s[n] - p[n-1]) mod 4

so that the receive lane's inverse ``(p[n] + p[n-1]) mod 4`` returns
``s[n]``. ``p[n-1]`` of position 0 is the last symbol sent in the previous
slot that carried a vector, with precoding on or off. It is 0 for the first
slot of every period in which the lane runs, and it is kept across slots that
carry no vector.

FFE
---

The FFE filters the levels ``l[n]`` of the symbols sent, -3, -1, +1 or +3,
where every symbol of a slot that carries no vector counts as level 0. With taps
``c[k]`` (``k`` from 0 to 7) and the cursor ``C`` of the active FFE set::

    sum[n] = c[0] l[n+C] + c[1] l[n+C-1] + ... + c[7] l[n+C-7]
    y[n]   = sat10((sum[n] + 1) >> 1)

Tap ``C`` multiplies the current symbol, taps below it the following
symbols and taps above it the preceding ones. ``sum`` is exact, and ``y`` is
a signed 10-bit value in quarter DAC codes. The window reaches 7 symbols into
the neighbouring slots. A set has 8 signed 9-bit taps and a 3-bit cursor.

Predistortion
-------------

The predistortion maps ``y`` to a DAC code through 16 linear segments with
17 signed 9-bit breakpoint codes ``B[0]`` to ``B[16]`` of the active table.
Segment ``i`` covers ``y`` from ``-512 + 64i`` to ``-449 + 64i``, and ``f`` is
``y - (-512 + 64i)``, from 0 to 63::

    code = sat8(B[i] + (((B[i+1] - B[i]) * f + 32) >> 6))

The identity table, ``B[i] = -128 + 16i``, gives ``code = (y + 2) >> 2``,
that is ``y`` in DAC codes rounded.

Commits
=======

The host writes the shadow FFE set and the shadow predistortion table, and a
commit copies a shadow into its active bank. The FFE computes every position
of a slot with one set and the predistortion with one table, so every DAC
vector uses exactly one set and one table, old or new.

A commit written in cycle ``t`` applies to slot ``t + 1`` and every later
slot. The FFE set is copied at the end of cycle ``t + 6`` and the table at
the end of cycle ``t + 10``. Until then the commit is pending. The table
lists the commit timing.

=============  ====================  ===============  ==========  =========================
Commit         Pending               Active readback  First slot  ``IRQ_STATUS`` bit
=============  ====================  ===============  ==========  =========================
FFE set        ``t+1`` to ``t+6``    From ``t+7``     ``t+1``     ``FFE_DONE``, ``t+7``
Predistortion  ``t+1`` to ``t+10``   From ``t+11``    ``t+1``     ``PD_DONE``, ``t+11``
=============  ====================  ===============  ==========  =========================

The commit timing is the same whether or not the lane runs. While a commit is
pending, a write to that bank's shadow registers with a byte strobe set and
another commit of that bank are refused with ``PSLVERR``. A shadow write
with no strobe set completes without error, as elsewhere. One write can commit both banks. A write
that commits both banks while either is pending is refused whole and
changes nothing.

A commit is refused with ``PSLVERR`` in a cycle in which ``rst_n`` is low. A
commit that is pending when ``rst_n`` falls is not lost. Its copy is made at
the end of the first cycle with ``rst_n`` low, and its ``IRQ_STATUS`` bit is
set then, so every slot after the reset uses the new set or table.

Resets
======

The two resets act on different parts of the lane. The table lists what each
does alone.

=======================  ========================================  ========================================
Part                     ``rst_n`` low                             ``presetn`` low
=======================  ========================================  ========================================
Pipeline                 Every slot in flight discarded, code 0    Lane stops (``LANE_EN`` is reset to 0),
                         from the next cycle                       every slot discarded, code 0
``s_axis_tready``        Low                                       Low
Precoding carry, PRBS    Reset to 0, generator reloaded at the     Reset to 0, generator reloaded at the
generator, stream start  next PRBS slot, stream not started        next PRBS slot, stream not started
Registers, active banks  Kept, a pending commit completes          Reset to the values in section 5
Counters and interrupts  Kept                                      Reset
APB                      Works, commits refused                    No transfer completes, ``pready`` low
=======================  ========================================  ========================================

After ``presetn`` the active FFE set is the reset set (cursor 0, tap 0 at
128, the other taps 0) and the active table is the identity, so a level of
+3 leaves as code +48 and +1 as code +16.

Registers
=========

Conventions
-----------

The register file is an APB4 slave with zero wait states and the conventions
of the receive lane. ``pready`` is high in every access phase while
``presetn`` is high. ``paddr[1:0]`` and ``pprot`` are ignored. Reads return
data in the access phase. A write in cycle ``t`` acts from cycle ``t + 1``.
Outside an access phase ``pready`` is high while ``presetn`` is high, and
``prdata`` and ``pslverr`` are 0.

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
set to a mapped RW, WO or W1C address completes without error and changes
nothing. A write to an RO register completes with ``PSLVERR`` whatever its
strobes. An
access to an address that is not in the map completes with ``PSLVERR`` and
changes nothing, and reads return 0. A refused write changes nothing at all.
A write that would set ``ENC_CTRL.SOURCE`` to 3 or ``PRBS_SEED`` to 0 is
refused.

An event and a clear in the same cycle leave the event: a W1C clear of an
``IRQ_STATUS`` bit whose event comes in the same cycle leaves the bit at 1,
and ``UNDERFLOW_CTRL.CLEAR`` with an underflow counted in the same cycle
leaves ``UNDERFLOWS`` at 1. ``irq`` is high in cycle ``c + 1`` when
``IRQ_STATUS`` and ``IRQ_ENABLE`` share a set bit in cycle ``c`` and
``presetn`` is high in cycle ``c``. ``prdata`` is 0 in a write access.

Map
---

The map is 4 KB. The table lists every register.

===========  ===================  ======  =====================================
Offset       Name                 Type    Description
===========  ===================  ======  =====================================
0x000        ID                   RO      Block identifier, 0x444D_5401
0x004        CTRL                 RW      Lane enable
0x008        ENC_CTRL             RW      Source and precoding, shadowed
0x00C        UPDATE               WO      Apply shadowed fields
0x010        STATUS               RO      Lane status
0x014        IRQ_STATUS           W1C     Interrupt status
0x018        IRQ_ENABLE           RW      Interrupt enable
0x01C        INFO                 RO      Width and latency
0x020        UNDERFLOWS           RO      Underflow slots, saturating
0x024        UNDERFLOW_CTRL       WO      Underflow counter clear
0x030        PRBS_SEED            RW      PRBS31 seed
0x038        PATTERN_LO           RW      Pattern bits 31:0
0x03C        PATTERN_HI           RW      Pattern bits 63:32
0x040        COMMIT               WO      Commit requests
0x044        COMMIT_STATUS        RO      Pending commits
0x048        FFE_SHADOW_CURSOR    RW      Shadow FFE cursor
0x04C        FFE_ACTIVE_CURSOR    RO      Active FFE cursor
0x080-0x09C  FFE_SHADOW_COEF[8]   RW      Shadow FFE taps
0x0A0-0x0BC  FFE_ACTIVE_COEF[8]   RO      Active FFE taps
0x100-0x140  PD_SHADOW[17]        RW      Shadow breakpoint codes
0x180-0x1C0  PD_ACTIVE[17]        RO      Active breakpoint codes
===========  ===================  ======  =====================================

Fields
------

Every field is listed below with its reset value, which ``presetn`` loads.
Bits not listed read 0 and ignore writes. Array registers are listed once,
at the address of entry 0, with entry ``i`` at that address plus ``4*i``.
Signed fields read back sign-extended to 32 bits and take the low bits of a
write.

=================  =======  ===============  ======  ==========  ==================================================
Register           Bits     Field            Type    Reset       Description
=================  =======  ===============  ======  ==========  ==================================================
ID                 31:0     VALUE            RO      0x444D5401  Block identifier
CTRL               0        LANE_EN          RW      0           Lane enable
ENC_CTRL           1:0      SOURCE           RW      0           0 stream, 1 PRBS31, 2 pattern, shadowed
ENC_CTRL           4        PRECODE          RW      0           1/(1+D) mod-4 precoding, shadowed
UPDATE             0        APPLY            WO      0           Apply ``ENC_CTRL`` from the next slot
STATUS             0        RUNNING          RO      0           The lane ran in the previous cycle
STATUS             1        STARTED          RO      0           The stream had started in the previous cycle
STATUS             5:4      SOURCE           RO      0           Applied source
STATUS             8        PRECODE          RO      0           Applied precoding
IRQ_STATUS         0        UNDERFLOW        W1C     0           An underflow was counted
IRQ_STATUS         1        FFE_DONE         W1C     0           An FFE commit took effect
IRQ_STATUS         2        PD_DONE          W1C     0           A predistortion commit took effect
IRQ_ENABLE         2:0      ENABLE           RW      0           One bit per ``IRQ_STATUS`` bit
INFO               8:0      WIDTH            RO      LANE_WIDTH  Symbols per vector
INFO               20:16    LATENCY          RO      14          Cycles from a slot to its codes
UNDERFLOWS         31:0     COUNT            RO      0           Saturates at ``2**32 - 1``
UNDERFLOW_CTRL     0        CLEAR            WO      0           Clear ``UNDERFLOWS``
PRBS_SEED          30:0     SEED             RW      0x7FFFFFFF  Generator state loaded at a PRBS start
PATTERN_LO         31:0     BITS             RW      0xE4E4E4E4  Pattern bits 31:0
PATTERN_HI         31:0     BITS             RW      0xE4E4E4E4  Pattern bits 63:32
COMMIT             0        FFE              WO      0           Commit the shadow FFE set
COMMIT             1        PD               WO      0           Commit the shadow predistortion table
COMMIT_STATUS      0        FFE_PENDING      RO      0           FFE commit pending
COMMIT_STATUS      1        PD_PENDING       RO      0           Predistortion commit pending
FFE_SHADOW_CURSOR  2:0      CURSOR           RW      0           Main tap of the shadow set
FFE_ACTIVE_CURSOR  2:0      CURSOR           RO      0           Main tap of the active set
FFE_SHADOW_COEF    8:0      TAP              RW      see below   Signed tap
FFE_ACTIVE_COEF    8:0      TAP              RO      see below   Signed tap
PD_SHADOW          8:0      CODE             RW      see below   Signed breakpoint code
PD_ACTIVE          8:0      CODE             RO      see below   Signed breakpoint code
=================  =======  ===============  ======  ==========  ==================================================

Tap 0 of both FFE banks resets to 128 and the other taps to 0. Entry ``i`` of
both predistortion banks resets to ``-128 + 16i``. The pattern's reset value
sends the symbols 0, 1, 3 and 2 in turn. ``STATUS.SOURCE`` and
``STATUS.PRECODE`` change in the cycle after the ``UPDATE.APPLY`` write.
