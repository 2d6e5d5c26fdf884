Jayapura-DEMOD interface
========================

The block has one clock (``clk``, 400 MHz) and one active-low reset
(``rst_n``). Samples enter on an AXI4-Stream slave, soft symbols leave on an
AXI4-Stream master, and you control the block through an AXI4-Lite slave with
one level-sensitive interrupt. Every port is sampled and driven on the rising
edge of ``clk``. In the rules below, *cycle t* is the clock period that ends
with the rising edge at which a handshake (VALID and READY both high) takes
place.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, asserted low asynchronously, released through two flops
   * - ``chz_dmd_tdata``
     - in
     - 32
     - sample, I in [15:0] and Q in [31:16], two's complement Q1.15
   * - ``chz_dmd_tdest``
     - in
     - 6
     - channel of the sample
   * - ``chz_dmd_tvalid``
     - in
     - 1
     - sample valid
   * - ``dmd_chz_tready``
     - out
     - 1
     - sample accepted when high together with TVALID
   * - ``dmd_dec_tdata``
     - out
     - 48
     - six LLRs in [35:0] (LLR *i* in [6i+5:6i]), hard decision in [41:36],
       [47:42] reads 0
   * - ``dmd_dec_tuser``
     - out
     - 9
     - [0] frame start, [1] pilot, [3:2] constellation (0 QPSK, 1 8PSK,
       2 16-QAM, 3 64-QAM), [4] phase lock, [5] frame lock, [8:6] slip of the
       previous frame (see `Slips and false-lock corrections`_)
   * - ``dmd_dec_tdest``
     - out
     - 6
     - channel of the symbol
   * - ``dmd_dec_tvalid``
     - out
     - 1
     - symbol valid, held until TREADY
   * - ``dec_dmd_tready``
     - in
     - 1
     - sink ready
   * - ``host_dmd_aw*``, ``dmd_host_awready``
     - 
     - 14, 3
     - write address channel (``awaddr``, ``awprot``, ``awvalid``)
   * - ``host_dmd_w*``, ``dmd_host_wready``
     - 
     - 32, 4
     - write data channel (``wdata``, ``wstrb``, ``wvalid``)
   * - ``dmd_host_b*``, ``host_dmd_bready``
     - 
     - 2
     - write response channel (``bresp``, ``bvalid``)
   * - ``host_dmd_ar*``, ``dmd_host_arready``
     - 
     - 14, 3
     - read address channel (``araddr``, ``arprot``, ``arvalid``)
   * - ``dmd_host_r*``, ``host_dmd_rready``
     - 
     - 32, 2
     - read data channel (``rdata``, ``rresp``, ``rvalid``)
   * - ``dmd_host_irq``
     - out
     - 1
     - interrupt, active high, level

Reset
-----

While ``rst_n`` is low, every control flop is held at its reset value and no
port accepts a transfer: ``dmd_chz_tready``, ``dmd_host_awready``,
``dmd_host_wready`` and ``dmd_host_arready`` are low, and ``dmd_dec_tvalid``,
``dmd_host_bvalid``, ``dmd_host_rvalid`` and ``dmd_host_irq`` are low. The
release of ``rst_n`` passes through a two-flop synchronizer, so the internal
reset ends at the second rising edge after ``rst_n`` goes high. In this
section, cycle 0 is the cycle that begins at that edge.

The configuration and status words are kept in RAMs without a reset. After
the internal reset ends, the block writes every channel's CFG registers with
their reset values and every status word with zero, one channel per cycle, in
cycles 0 to 63. The ports stay closed during this sweep and open as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Port
     - First cycle that can carry a handshake
   * - ``dmd_host_awready``, ``dmd_host_wready``, ``dmd_host_arready``
     - cycle 64, the cycle that begins at the 66th rising edge after
       ``rst_n`` goes high
   * - ``dmd_chz_tready``
     - cycle 65
   * - ``dmd_dec_tvalid``
     - no beat before the first sample has passed the pipeline

A transfer that you present earlier waits and is then accepted normally. If
``rst_n`` is asserted again during the sweep, the sweep starts over, and the
cycles above are counted from the end of the new internal reset.

Reset clears the ingress queue, the egress FIFO, every register to the value
in the register tables, every counter and every pending command. Passes in
flight are lost.

Sample input
------------

A sample is accepted in every cycle in which ``chz_dmd_tvalid`` and
``dmd_chz_tready`` are both high. TREADY is low only while the ingress queue
cannot take another sample or reset is active, so it does not depend on the
channel of the waiting sample. Samples whose TDEST is 64 or higher, or whose
channel is disabled, restarting or draining, are accepted and discarded, and
counted in DISCARD_COUNT. Every accepted sample is counted in INPUT_COUNT. The
issue, queue and commit rules are given in the ingress, scheduler and egress
chapter of the microarchitecture.

Symbol output
-------------

A beat stays on the port with TDATA, TUSER and TDEST unchanged from the cycle
TVALID rises until the cycle of its handshake. Beats of one channel leave in
symbol order. Beats of different channels leave in the order their passes were
issued. Every beat that leaves is counted in OUTPUT_COUNT.

A beat is released by a later pass of its channel, the symbol pass K = 143
symbols on or a drain pass (see the output chapter of the microarchitecture).
It is valid on the port at the earliest 64 cycles after the issue cycle of
that pass, which is itself at the earliest three cycles after the pass's
sample handshake, so no beat comes sooner than 67 cycles after the handshake
of the sample that releases it. The oldest beat inside the block is on the
port from 64 cycles after its pass's issue at the latest, whatever TREADY
does, and a beat is therefore valid from that cycle or from the cycle after
the handshake of the beat ahead of it, whichever is later. For a sink that
holds TREADY high:

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - TREADY
     - Earliest
     - Latest
   * - high in every cycle since no beat was waiting in the block
     - 64
     - 64
   * - high from the pass's issue on
     - 64
     - 190

The figures count cycles from the issue cycle of the releasing pass. The
latest figure applies after a stall, when up to 127 beats wait ahead, which
then leave one per cycle. The issue cycle follows the queue rules of the
ingress chapter.

Control interface
-----------------

The AXI4-Lite slave accepts one write and one read at a time. The write
address and the write data are accepted independently, in either order or in
the same cycle. Once both are held and no write response is waiting, the
write is performed at the next rising edge, and ``dmd_host_bvalid`` rises at
that same edge. A written value is therefore in force from the first cycle in
which BVALID is high, which is called the *write cycle* below. A new address
or data is not accepted while a write is held or its response is waiting.

A read address is accepted when no read is in progress and no read response
is waiting. The read takes the registers as they are in its *read cycle*, and
``dmd_host_rvalid`` rises at the end of the cycle after the read cycle, so
RVALID is first high two cycles after the read cycle. A value changed at the
edge that begins the read cycle is seen, and one changed at the edge that ends
it is not. A write is therefore seen by a read whose read cycle is at or after
the write's write cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Register
     - Read cycle, counted from the AR handshake cycle h
   * - global registers, CTRL, EVENT, EVENT_MASK, status and counter
       registers, CORRECTION_COUNT, IQ_COEFF
     - h + 1, so RVALID is first high in h + 3
   * - CFG_MODE, CFG_PHASE_LOOP, CFG_TIMING_LOOP, CFG_GAIN
     - the first cycle from h + 1 on in which no configuration copy is made
       (see `Commit, restart and drain`_), so RVALID is first high in h + 3
       or later

A configuration copy takes the RAM port that CFG reads use, for one cycle per
copy. Every copy clears a COMMIT bit that was set, so a CFG read waits at most
one cycle for each channel whose COMMIT reads 1 in cycle h + 1, plus one cycle
for each COMMIT write performed while it waits. Without COMMIT writes during
the wait, a CFG read is delayed by at most 64 cycles.

With RREADY and BREADY held high, the block takes a read every four cycles
and a write every three cycles, and a read and a write can be in progress at
the same time. Only CFG reads can be slower, by the delay above. Writes are
never delayed by the block's own activity.

The low two address bits are ignored, and so are ``awprot`` and ``arprot``.
A write changes only the bytes whose ``wstrb`` bit is set, in every register,
as the table below gives. A write with ``wstrb`` zero changes nothing and is
answered as any other write to its address.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Register
     - Effect of ``wstrb``
   * - CFG_MODE, CFG_PHASE_LOOP, CFG_TIMING_LOOP, CFG_GAIN
     - each byte whose strobe bit is set is written, and the other bytes keep
       their value
   * - CTRL
     - ENABLE and LOOP_HOLD are written only if ``wstrb[0]`` is set, together
       with what their change does (a disable sets DRAIN and RESTART, and
       LOOP_HOLD from 0 to 1 clears the S-curve sums). COMMIT, RESTART and
       DRAIN are requested only if ``wstrb[1]`` is set.
   * - EVENT
     - the bits written with 1 are cleared only if ``wstrb[0]`` is set
   * - EVENT_MASK, IRQ_ENABLE
     - written only if ``wstrb[0]`` is set
   * - read-only registers
     - no effect with any strobe

The map has three blocks: the global registers from 0x000, the channel
registers from 0x1000 and the coefficient registers from 0x2000 to 0x20FF.
An access to an unmapped address (a global offset that is not listed, or any
address at or above 0x2100) returns SLVERR, reads return zero and writes have
no effect. A write to a mapped read-only register returns OKAY and has no
effect. Bits that are not listed read zero and ignore writes.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4A440300
     - block identifier, 0x4A44 in [31:16] and the register map version
       (3) in [15:8], see `Register map versions`_
   * - 0x004
     - CAPABILITY
     - RO
     - 0x008F0340
     - [7:0] channels (64), [15:8] loop delay D in symbols (3), [31:16] hold
       depth K in symbols (143)
   * - 0x010
     - IRQ_STATUS
     - RO
     - 0
     - [0] some channel has an EVENT bit set whose EVENT_MASK bit is set
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [0] drives ``dmd_host_irq`` from IRQ_STATUS[0]
   * - 0x018
     - IRQ_CHANNEL_LO
     - RO
     - 0
     - bit *c* is set when channel *c* (0 to 31) has a masked-in event
   * - 0x01C
     - IRQ_CHANNEL_HI
     - RO
     - 0
     - bit *c* is set when channel 32 + *c* has a masked-in event
   * - 0x020
     - DISCARD_COUNT
     - RO
     - 0
     - discarded samples, saturates at 0xFFFFFFFF
   * - 0x024
     - INPUT_COUNT
     - RO
     - 0
     - accepted samples, wraps
   * - 0x028
     - OUTPUT_COUNT
     - RO
     - 0
     - output beats, wraps
   * - 0x100 + 4 × *c*
     - CORRECTION_COUNT
     - RO
     - 0
     - [15:0] false-lock corrections of channel *c* (0 to 63), saturates at
       0xFFFF, [31:16] read zero

IRQ_STATUS and the IRQ_CHANNEL registers are computed from EVENT and
EVENT_MASK and registered, so they follow a change of either one cycle later.
``dmd_host_irq`` is registered once more, two cycles after the change.

Channel registers
-----------------

The registers of channel *c* are placed at 0x1000 + 0x40 × *c*.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - CTRL
     - mixed
     - 0
     - see the table below
   * - 0x04
     - CFG_MODE
     - RW
     - 0x00000621
     - shadow, [2:0] constellation mode (0 blind, 1 QPSK, 2 8PSK, 3 16-QAM,
       4 64-QAM), [6:4] detector (0 to 4 for e1 to e5, see below), [8] hierarchical
       decisions, [11:9] frame miss limit, [13:12] log2 of the pilot blocks per
       frequency estimate, [16] gain freeze, [20] I/Q corrector enable, [21]
       I/Q coefficient hold, [23:22] I/Q adaptation rate code (see
       `I/Q imbalance corrector`_)
   * - 0x08
     - CFG_PHASE_LOOP
     - RW
     - 0x00002E26
     - shadow, [7:0] alpha, [15:8] beta
   * - 0x0C
     - CFG_TIMING_LOOP
     - RW
     - 0x00003027
     - shadow, [7:0] alpha, [15:8] beta
   * - 0x10
     - CFG_GAIN
     - RW
     - 0x02001000
     - shadow, [15:0] initial gain (Q4.12), [23:16] power target, [26:24]
       block length code (blocks of 2\ :sup:`code+4` symbols, at most 1,024
       under frame lock)
   * - 0x14
     - SCURVE_SUM
     - RO
     - 0
     - signed sum of phase detector errors taken while LOOP_HOLD is set, wraps
   * - 0x18
     - SCURVE_COUNT
     - RO
     - 0
     - number of errors in SCURVE_SUM, wraps
   * - 0x1C
     - CLASS_COUNT
     - RO
     - 0
     - [15:0] classifier verdicts with a constellation change, [31:16]
       ambiguous verdicts, each saturating
   * - 0x20
     - STATUS
     - RO
     - 0
     - see the table below
   * - 0x24
     - SNR
     - RO
     - 0
     - [15:0] noise power, [31:16] LLR scale
   * - 0x28
     - FREQ
     - RO
     - 0
     - frequency integrator of the phase loop, signed
   * - 0x2C
     - GAIN
     - RO
     - 0
     - [15:0] current gain, Q4.12
   * - 0x30
     - SYMBOL_COUNT
     - RO
     - 0
     - timing NCO strobes, wraps
   * - 0x34
     - LOCK_COUNT
     - RO
     - 0
     - [15:0] slips, [31:16] frame lock losses, each saturating at 0xFFFF
   * - 0x38
     - EVENT
     - RW1C
     - 0
     - [0] frame lock acquired, [1] frame lock lost, [2] phase lock lost,
       [3] slip, [4] constellation change, [5] classifier ambiguity, [6]
       false-lock correction, [7] I/Q coefficient clamp
   * - 0x3C
     - EVENT_MASK
     - RW
     - 0
     - [7:0] interrupt mask, one bit per EVENT bit

A loop gain byte is a mantissa in [7:5] times 2 to the power of minus the
exponent in [4:0]. The reset values of the CFG registers are those of
``CONFIG_RESET`` in ``rtl/jd_pkg.sv``.

.. list-table:: CTRL
   :header-rows: 1
   :widths: 10 14 10 66

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ENABLE
     - RW
     - channel processes its samples when set
   * - 1
     - LOOP_HOLD
     - RW
     - loops are frozen and SCURVE_SUM accumulates, written from 0 to 1 it
       clears SCURVE_SUM and SCURVE_COUNT
   * - 8
     - COMMIT
     - W1S
     - requests a commit of the shadow configuration, reads 1 while pending
   * - 9
     - RESTART
     - W1S
     - restarts the channel, reads 1 while in progress
   * - 10
     - DRAIN
     - W1S
     - empties the hold buffer, reads 1 while in progress

Writing 0 to a W1S bit has no effect. Writing ENABLE from 1 to 0 also sets
DRAIN and RESTART, so a disable is carried out as a drain followed by a
restart.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Meaning
   * - 0
     - ENABLE as written
   * - 1
     - frame lock
   * - 2
     - phase lock, as carried by the channel's latest retired pass with a beat
   * - 4:3
     - constellation in use (0 QPSK, 1 8PSK, 2 16-QAM, 3 64-QAM)
   * - 7:5
     - rotation resolved at the latest pilot block, in report units (see
       `Slips and false-lock corrections`_)
   * - 8
     - commit pending (CTRL.COMMIT)
   * - 9
     - restart in progress (CTRL.RESTART)
   * - 10
     - drain in progress (CTRL.DRAIN)
   * - 11
     - hold buffer filled
   * - 13:12
     - constellation of the latest classifier verdict (0 QPSK, 1 8PSK,
       2 16-QAM, 3 64-QAM)
   * - 14
     - the classifier has found a winner since the last restart

Coefficient registers
---------------------

The I/Q coefficient of channel *c* is placed at 0x2000 + 4 × *c*, so the
block ends at 0x20FC.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 8 54

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x2000 + 4 × *c*
     - IQ_COEFF
     - RO
     - 0
     - [15:0] real part and [31:16] imaginary part of the coefficient w of
       channel *c* (0 to 63), each a 13-bit signed value sign-extended to 16
       bits, in units of 2\ :sup:`-14`

Status and counters
-------------------

The units report status per pass, and the block applies every report of one
pass together, in one status update of the channel (the pass's *update*). An
update reads the channel's status word in its update read cycle u and writes
it in its update write cycle w. Both are fixed offsets from the pass's issue
cycle, given in the status chapter of the microarchitecture. Updates of one
channel are at least four cycles apart, and every report is applied, whatever
else happens in the same cycle. The status registers, counters and S-curve
sums change at the edge that ends w, so a read sees the update if its read
cycle is after w. The update also raises the EVENT bits of its reports at the
edge that ends w.

A W1C write of EVENT clears the written bits at the edge that begins its write
cycle W. A bit raised by an update whose write cycle is W − 1 or later stays
set, and one raised by an update whose write cycle is W − 2 or earlier is
cleared by the write.

INPUT_COUNT and DISCARD_COUNT include a sample from the third cycle after its
handshake on the sample input, and OUTPUT_COUNT includes a beat from the second
cycle after its handshake on the symbol output.

When a channel's restart completes (the channel clear), the channel's status
mirror is cleared: STATUS bits 1 to 7 and 11 to 14, SNR, FREQ, GAIN and
IQ_COEFF read zero from the first read cycle in which CTRL.RESTART reads 0,
and a read whose read cycle is earlier returns the values before the clear. The next update of
the channel starts from zero in these fields. SYMBOL_COUNT, LOCK_COUNT,
CLASS_COUNT, CORRECTION_COUNT, SCURVE_SUM, SCURVE_COUNT, EVENT and EVENT_MASK
are kept. Only a reset clears SYMBOL_COUNT, LOCK_COUNT, CLASS_COUNT and
CORRECTION_COUNT.

Detector selection
~~~~~~~~~~~~~~~~~~

CFG_MODE[6:4] selects the phase detector of the channel (codes 5 to 7 select
e3). The detectors e2, e4 and e5 are scaled by 1/8, so the reset gains of
CFG_PHASE_LOOP give every detector a loop bandwidth BL·Ts between
2.4 × 10\ :sup:`-3` and 2.0 × 10\ :sup:`-2` at the operating points of the
parameter chapter and 6 dB above them. A blind channel (constellation mode 0)
with e2, e4 or e5 selected tracks with e3 on every symbol, because those
detectors cannot follow a payload decided with a constellation other than its
own, which a blind channel cannot rule out. The phase lock of STATUS bit 2
and of TUSER is judged on the e3 output of every channel, whatever detector
is selected.

SCURVE_SUM adds the error of every phase detector report whose pass was
accepted with LOOP_HOLD set, and SCURVE_COUNT counts them. The errors of e2,
e4 and e5 are 1/8 of the detector output in the units of e1 and e3. A
blind channel with e2, e4 or e5 selected adds the unscaled e3 error, so you
measure the S-curves of e2, e4 and e5 on announced channels. When LOOP_HOLD is
written from 0 to 1 with write cycle W, both read zero from W on. An update
whose read cycle is W or later starts from zero and adds its error, and the
error of an update whose read cycle is before W is dropped.

Slips and false-lock corrections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Frame sync resolves the carrier rotation at every pilot block of a channel
with frame lock and corrects it by a phase step at the first payload symbol.
The step is resolved to 90 degrees for QPSK and the unused mode codes, to 45
degrees for 8PSK, and to 22.5 degrees for 16-QAM, 64-QAM and blind channels,
in the configuration that pilot 32 of the block is processed with. The steps
of the first B + 1 pilot blocks after frame lock, with B = 2 to the power of
CFG_MODE[13:12], are acquisition and are neither counted nor raised. A later
step that is not zero is one of these:

* a slip, when it is a multiple of the symmetry angle of the constellation
  that the previous frame was demapped with (90 degrees for QPSK, 16-QAM and
  64-QAM, 45 degrees for 8PSK) and that constellation was identified, as
  given below for blind channels. A slip raises EVENT bit 3, increments
  LOCK_COUNT[15:0] and is reported on the next frame-start beat in
  TUSER[8:6],
* a false-lock correction otherwise. It raises EVENT bit 6 and increments
  CORRECTION_COUNT, and TUSER[8:6] of the next frame-start beat reads 0.

The slip in TUSER[8:6] and the rotation in STATUS[7:5] are given in report
units, 90 degrees for QPSK, 16-QAM, 64-QAM and the unused codes, and 45
degrees for 8PSK and blind channels, modulo a full turn. STATUS[7:5] holds
the step of the latest pilot block rounded to the nearest report unit, a tie
away from zero (a 22.5-degree step of a blind channel reads 1, a 45-degree
step of a 16-QAM channel reads 1 and a 22.5-degree one reads 0). A slip is a
whole number of report units and TUSER[8:6] carries it exactly. The
arithmetic is given in the frame sync chapter of the microarchitecture.

The symmetry angle and the report unit are those of the configuration in
force at the frame-start symbol of the pilot block, which is the
configuration of the previous frame. A commit that applies within the pilot
block (rule 4 of `Commit, restart and drain`_ places it near pilot 16 when
the channel is locked) changes the resolution of that block but not its
symmetry or unit. For example, a 45-degree step on a channel committed from
8PSK to 16-QAM at that frame start is a slip of 1 in 45-degree units, and a
45-degree step on a channel committed from 16-QAM to 8PSK is a correction.

For a blind channel the constellation is the latest classifier winner, which
STATUS[13:12] shows after each verdict. A blind channel that has had no
winner since the last reset or restart uses the constellation of the
announced mode it was committed from, when that commit was made after the
last reset or restart. A blind channel that has had neither a winner nor an
announced mode since the last reset or restart has never identified its
constellation, and its payload was delivered without one. No symmetry
applies to it, so every step that it reports after acquisition is a
false-lock correction (EVENT bit 6, CORRECTION_COUNT, TUSER[8:6] reads 0)
and never a slip, and STATUS[7:5] still gives the step in 45-degree units.
The rule is taken with the mode in force at pilot 32, so a commit from such
a channel to an announced mode that applies within the pilot block is
classified against QPSK's 90 degrees.

Announced QPSK and 8PSK channels resolve only multiples of their symmetry
angle and therefore report no corrections. The one exception is the pilot
block in which a commit to 8PSK from QPSK, 16-QAM or 64-QAM applies. A
channel with LOOP_HOLD set reports its steps the same way but does not
correct them, so the same step is normally reported again at the next pilot
block. Both counts stop at 0xFFFF.
They are status counters and follow the update and read rules above, so a
read whose read cycle is after an update's write cycle w sees its count, and
a read in w or earlier does not.

Classifier verdicts
~~~~~~~~~~~~~~~~~~~

The classifier of a blind channel (CFG_MODE constellation mode 0) reports one
verdict per classified frame, at the end of its classification window. A
verdict carries the constellation that the rest of the frame is demapped with,
and two flags. A verdict has a winner when the best candidate's squared error
over the window lies under the ceiling of its constellation and the 8PSK
candidate's squared error lies under the level ceiling (Constellation
classifier, Ceiling). It is ambiguous when there is no winner, and it then
carries the channel's previous constellation. A payload of noise that is 6 dB
or more under the gain's target, or 2 dB or more above it, ends ambiguous in
practically every frame. Noise within a few dB of the target still yields a
winner in up to about 30 % of its frames, and such a frame can raise a
change (Carrier loop accuracy targets, Ambiguous windows). It is a change when there is a winner and the
channel already had a winner or an announced constellation since the last
reset or restart, different from the new winner. Every verdict writes
STATUS[13:12], and a verdict with a winner sets STATUS[14]. A change sets EVENT
bit 4 and increments CLASS_COUNT[15:0], and an ambiguous verdict sets EVENT
bit 5 and increments CLASS_COUNT[31:16]. Both counts stop at 0xFFFF.

An ambiguous verdict of a channel that already has a winner or an announced
constellation holds the rest of that frame. The frame is still demapped with
the kept constellation, but the carrier, timing and lock loops ignore its
payload, and the next pilot block corrects the phase at 11.25 degrees instead
of 22.5 degrees. A frame of noise therefore leaves the next frame with the
loop state of the frame before it. The lock bit of the output (TUSER) keeps
its value through a held payload.

EVENT bit 4 is raised by verdicts only. A channel with an announced
constellation changes it only through your own commit, so the commit raises no
event. STATUS[4:3] gives the constellation of the latest symbol in the hold
buffer and follows a blind channel's verdict from the symbol at which it
applies, a few symbols after STATUS[13:12].

A verdict is applied by its pass's update together with the pass's other
reports, so its event bits are raised with theirs and its counts are never
lost. A W1C write of EVENT in the same cycle keeps the raised bits as given
above. A restart clears STATUS bits 12 to 14 only once no pass of the channel
is in flight, so a verdict is never lost to the clear and never lands after
it.

I/Q imbalance corrector
~~~~~~~~~~~~~~~~~~~~~~~

Each channel can remove the conjugate image that a terminal's quadrature
modulator adds to its symbols, with one complex coefficient w that the channel
adapts from its own decisions (I/Q imbalance corrector chapter of the
microarchitecture). Three fields of CFG_MODE control it. They are shadow
fields like the others and take effect with a commit, as `Commit, restart and
drain`_ gives.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Reset
     - Meaning
   * - [20]
     - 0
     - enable: w is applied to every symbol and adapted at most once per
       frame
   * - [21]
     - 0
     - hold: w is applied but not adapted
   * - [23:22]
     - 0
     - rate code: adaptation gain 2\ :sup:`-(2 + code)`

With the enable bit at 0 the channel behaves exactly as in register map
version 2: IQ_COEFF reads 0 and EVENT bit 7 is never raised. A channel whose
corrector is disabled holds w at zero, so a commit that enables it starts from
zero, and a reset or a restart also sets w to zero. A loss of frame lock or
phase lock keeps w. While the corrector stays enabled, w changes only at the
first payload symbol of a frame. The step of the adaptation grows with the
signal-to-noise ratio, so use rate code 3 on carriers above 35 dB Es/N0
(I/Q imbalance corrector chapter, Convergence).

IQ_COEFF shows the coefficient that the channel's latest retired symbol pass
used. It is a status register and follows the update and read rules above, so
a read whose read cycle is after the update's write cycle w sees the new
value. Passes without a timing strobe and drain passes leave it unchanged, and
a pass with the corrector disabled sets it to zero. The restart rule above
clears it.

When a pass adds the frame's increment to w and either part of the sum lies
outside -4096 to 4095, the part is clamped to that range and the pass's
update raises EVENT bit 7. The bit follows the W1C and interrupt rules of
every EVENT bit.

Commit, restart and drain
-------------------------

The shadow configuration (CFG_MODE to CFG_GAIN) is written by you at any time
and has no effect until a commit copies it to the channel's active
configuration. While ENABLE is 1, the copy is made by one of the channel's
samples, the applying sample, in its selection cycle (the cycle in which the
ingress picks it for issue and reads its configuration, one cycle before its
issue cycle, as the ingress chapter of the microarchitecture defines them).
The applying sample and every later sample use the new configuration, and
every earlier sample uses the old one. The applying sample is found from the
write cycle of the COMMIT write and the channel's samples alone:

1. Number the channel's accepted samples from 0, counting from reset or the
   last completed restart, modulo 64. Samples discarded by the ingress are
   not counted.
2. The request is seen by every accepted sample whose lookup cycle is at or
   after the write cycle, up to the applying sample.
3. Among these samples, take the first whose pass produces a symbol (a strobe
   of timing recovery) with frame lock clear or frame start set. These are
   the flags of that symbol as frame sync computes them, reported in TUSER
   bits 5 and 0.
4. If that sample has number n, the sample numbered n + 32 (modulo 64) is
   the applying sample.

A channel without frame lock therefore applies a commit 32 samples after its
first symbol that sees the request. A locked channel waits for the next frame
start, and if it loses frame lock first, its first symbol without frame lock
decides. The sample-input timing of the other channels has no effect on the
outcome. The ingress, scheduler and egress chapter of the microarchitecture
describes how the request reaches frame sync and comes back.

The applying sample is fixed once a symbol has decided, and it is not moved
when frame lock is found in the 32 samples that follow. On a channel that
acquires frame lock in that time, the commit therefore lands in the payload
of the frame that brings frame lock, not at a frame start. At two samples per
symbol, a symbol without frame lock at sample n and frame lock found at
pilot 35 by sample n + 10 put the applying sample at frame position 46, the
eleventh payload symbol of that frame. That frame is never classified, so
every classified frame is processed with one configuration throughout. If
your test needs the new configuration from a frame start, write COMMIT while
the channel has frame lock.

Every copy (at issue, at a channel clear, or without a sample while ENABLE
reads 0) reads the shadow in one cycle, the *copy cycle*, and COMMIT reads 0
from the cycle after it. The rules are these:

* A copy takes the shadow with every CFG write whose write cycle is at or
  before the copy cycle. A CFG write whose write cycle is the cycle after the
  copy cycle is not part of the copy. It stays in the shadow for the next
  commit, although COMMIT reads 0.
* COMMIT reads 1 from the write cycle of the COMMIT write until the copy
  cycle. A COMMIT write while COMMIT reads 1 has no further effect, and the
  applying sample stays the one of the first write.
* A COMMIT write whose write cycle is the cycle after the copy cycle leaves
  COMMIT set, so the new request is applied by a second copy. While ENABLE is
  1, the first sample that sees it is the first one looked up after the copy
  cycle.
* The copy at issue is made in the applying sample's selection cycle, and
  the configuration of that pass is the copied shadow.
* When a channel's restart completes, a pending commit is copied in the cycle
  of the channel clear, so COMMIT reads 0 from the same cycle as RESTART. A
  request seen by earlier samples is dropped. The numbering of rule 1 restarts
  at 0, and nothing of a commit applied before the restart affects the next
  one.
* While ENABLE reads 0, a pending commit is copied without a sample, in the
  first cycle in which ENABLE reads 0, COMMIT reads 1, the channel has no
  sample in the ingress queue and no drain in progress, no lower channel meets
  the same conditions, and no copy at issue or at a channel clear is made.
  Samples looked up with ENABLE at 0 are discarded, so the wait is for the
  samples queued before ENABLE was written to 0, plus one cycle for every
  other copy made meanwhile.
* A drain does not start while such a copy is pending. When you write ENABLE
  from 1 to 0 with COMMIT pending, the commit is therefore copied after the
  channel's queued samples have been issued and before its first drain pass,
  and the drain passes use the new configuration.
* If you write ENABLE to 1 before the copy without a sample is made, the
  commit stays pending and is applied by an applying sample as above.
* A channel that is enabled but receives no samples keeps COMMIT at 1.

Restart, disable and drain are specified in the ingress, scheduler and egress
chapter of the microarchitecture, with the cycle bounds of a restart. A
restart completes once the channel has no sample queued and no pass in flight
or draining, and RESTART and COMMIT read 0 from the cycle after its channel
clear. Restarts of several channels complete one at a time, in round-robin
order from the channel after the last one restarted, at the spacing that the
ingress chapter gives. While a restart waits, the ingress may leave one issue
cycle free to complete it, so a restart can delay the other channels'
samples by one cycle. A W1S write to RESTART or DRAIN while the
same bit reads 1 has no further effect. A write performed at the same edge as
the completion sets the bit again, and the command is carried out once more.

Register map versions
---------------------

ID[15:8] gives the version of this map. Each version keeps the registers and
bits of the one before and adds those listed.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Version
     - ID
     - Change
   * - 2
     - 0x4A440200
     - CORRECTION_COUNT and EVENT bit 6 (false-lock correction)
   * - 3
     - 0x4A440300
     - CFG_MODE bits 20 to 23 (I/Q corrector), the IQ_COEFF block at 0x2000
       to 0x20FC and EVENT and EVENT_MASK bit 7 (I/Q coefficient clamp).
       Addresses 0x2000 to 0x20FF answered SLVERR in version 2.
