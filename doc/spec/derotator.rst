Derotator and phase loop
========================

The derotator (``jd_derotator``) removes the carrier phase and the I/Q image
from every symbol of a channel. For each symbol pass it reads the channel's
phase accumulator, frequency integrator and corrector coefficient, applies the
second-order loop update of ``jd_phase_loop``, and rotates the symbol by the
new phase in a pipelined CORDIC (``jd_cordic_rotate``). The I/Q corrector
(``jd_iq_correct``) forms the conjugate image of the symbol beside the loop
update and subtracts it in the CORDIC's last stage, as the I/Q imbalance
corrector chapter specifies. The loop error comes back from the phase detector
through the per-channel error queue. The block-rate updates (the phase step,
the apply of the frequency handoff and the coefficient increment) arrive
through one update slot and one update store. All of this storage is inside
the derotator. The loop has no multiplier, and every product with a gain is
formed as a sum of shifted copies. The corrector's four products are the
derotator's only multipliers.

A pass enters at stage s0 (cycle Y0 of the symbol section) and leaves as a
``rotated_pass_t`` at s10 (``DEROTATOR_LATENCY`` = 10 cycles later).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``timing_derotator_pass_s0``
     - in
     - ``symbol_pass_t`` from timing recovery, stage s0
   * - ``derotator_symbol_pass_s10``
     - out
     - ``rotated_pass_t`` toward the phase detector, the frequency estimator
       and the SNR unit, stage s10
   * - ``derotator_detector_freq_s10``
     - out
     - frequency integrator after the update of this symbol, in units of
       2\ :sup:`-31` cycle per symbol (``freq_integrator_t``), stage s10
   * - ``derotator_registers_status_s10``
     - out
     - ``derotator_status_t`` toward the registers: the coefficient that the
       symbol pass used and its clamp event, stage s10
   * - ``detector_derotator_error``
     - in
     - ``phase_error_write_t`` from the phase detector into the error queue
   * - ``frame_derotator_update``
     - in
     - ``update_write_t`` from the frame sync into the update slot, and for
       an increment into the update store
   * - ``freq_derotator_handoff``
     - in
     - ``freq_handoff_write_t`` from the frequency estimator into the update
       store
   * - ``ingress_ctx_clear``
     - in
     - channel clear (``channel_clear_t``) for the bank, queue and slot

Context
-------

The state of a channel takes 140 bits (``DEROTATOR_CONTEXT_BUDGET``).

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Field
     - Bits
     - Format
   * - ``phase`` (bank)
     - 24
     - unsigned, one full circle is 2\ :sup:`24`
   * - ``freq`` (bank)
     - 28
     - signed, 2\ :sup:`-31` cycle per symbol, so 7 bits below the phase LSB
       (``FREQ_FRAC_BITS``)
   * - ``coeff`` (bank)
     - 2 × 13
     - corrector coefficient w (``iq_coeff_t``), see the I/Q imbalance
       corrector chapter
   * - error queue
     - 4 × 9
     - queue words (``loop_error_t``) of symbols n-4 to n-1, the phase
       detector's error words clamped to [-255, 255]
   * - update slot
     - 10 + 3 + 1
     - ``update_value_t`` (kind and 8-bit payload), apply count modulo 8,
       pending flag
   * - update store
     - 12
     - the handoff H or the imaginary increment, no valid flag

The frequency integrator covers ±0.0625 cycle per symbol, which holds the
specified frequency range of ±0.05. The bank's clear word is zero, so a read
after reset or a channel clear gives zero phase, frequency and coefficient,
which is the default context.

The update slot keeps only the low 3 bits (``UPDATE_SLOT_COUNT_WIDTH``) of the
apply count. The frame sync writes it ``UPDATE_LEAD_SYMBOLS`` (4) symbols
ahead of the count of its pass, so the apply count lies at most 4 symbols
ahead of the last count read and a 3-bit count matches only at the intended
symbol.

Units
-----

Three fixed-point units appear in this chapter.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Value
   * - phase LSB
     - 2\ :sup:`-24` cycle (360/2\ :sup:`24` degree)
   * - fine LSB
     - 2\ :sup:`-31` cycle, the LSB of the frequency integrator and of the
       loop sums
   * - error word E
     - the 9-bit queue word (``loop_error_t``), where E/128 is the detector
       output in the units of the signal word (see the phase detector)

Loop update
-----------

Every pass with ``valid`` and ``strobe`` set and ``drain`` clear is a symbol
pass. For symbol n (``symbol_count`` = n) the derotator reads, in stage s0:

* the bank word of the channel, giving phase P0, frequency F0 and
  coefficient w,
* the error queue with count n, giving E, the error of symbol n-4, or zero,
* the update slot with count n mod 8, which is due or not,
* the update store of the channel.

A due update gives the phase step T, the handoff H or the coefficient
increment, as the update slot section below describes, and the others are 0.
A due update is consumed by this read whatever ``loop_hold`` and
``iq_enable`` are. When ``loop_hold`` is set, E is replaced by zero.

The gains ``phase_alpha`` and ``phase_beta`` of the pass's configuration are
each a mantissa m (0 to 7) and an exponent x (0 to 31), for a gain of
m × 2\ :sup:`-x`. A gain turns E into an increment in fine LSBs:

.. math::

   G(E, m, x) = \lfloor E \cdot m \cdot 2^{21-x} \rfloor

For x up to 21 the product is exact. For x above 21 the exact product E × m is
shifted right by x-21 bits with the floor (arithmetic shift). With this
scaling a gain g and a detector output e in signal units move the phase by
g × e / 8 cycle, which is g × e × π/4 radian.

The update of symbol n is computed in this order, with A = G(E, alpha) and
B = G(E, beta):

1. N = F0 + H × 2\ :sup:`16`, exact.
2. S = P0 × 2\ :sup:`7` + T × 2\ :sup:`26` + N + A + B, modulo
   2\ :sup:`31`. When ``loop_hold`` is set, N is left out of this sum (A and
   B are zero).
3. New phase P1 = bits 30 to 7 of S, that is ⌊S / 2\ :sup:`7`\ ⌋.
4. New frequency F1 = N + B, clamped to [-2\ :sup:`27`, 2\ :sup:`27` - 1].

Symbol n is rotated by P1, and P1, F1 and the coefficient of the pass are
written back. The phase therefore advances by the updated frequency of the
same symbol, which contains the integral term B, and the fraction below the
phase LSB is dropped on every symbol (floor). The phase sum uses N + B before
the clamp, so only the symbol at which the integrator reaches its limit sees
the difference. A phase step T adds T × 2\ :sup:`19` phase LSBs, a multiple
of 11.25 degrees, and a handoff H adds H × 2\ :sup:`16` fine LSBs (H ×
2\ :sup:`-15` cycle per symbol) to the integrator. Under ``loop_hold`` the
phase changes only by the phase step and the frequency only by the handoff.

The integrator leaves the derotator on ``derotator_detector_freq_s10`` as it
is, in units of 2\ :sup:`-31` cycle per symbol. The phase detector passes it
on to the FREQ status register unchanged.

As an example, e3 on 16-QAM without noise has a slope of 1.265 per radian, so
a loop with BL·Ts = 10\ :sup:`-3` and a damping of 0.7 needs alpha of about
3 × 2\ :sup:`-10` and beta of about 2\ :sup:`-18`. The integral term stays
exact for beta exponents up to 21, which covers BL·Ts down to about
4 × 10\ :sup:`-4`.

The error of symbol n is read by the pass of symbol n+4, whose update rotates
symbol n+4 itself. The error of symbol n therefore first acts on symbol n+4 at
any spacing of the passes, which is the loop delay D = 3 of the package.

Passes that are not symbol passes read nothing, write nothing and consume no
update. Their ``symbol`` field and ``derotator_detector_freq_s10`` leave the
derotator as zero, and they give no status report.

Update slot and update store
----------------------------

The frame sync writes an ``update_write_t`` into the update slot in the cycle
it arrives, with ``value`` and the low 3 bits of ``apply_count``. A new write
replaces a value that is still pending. A write of kind ``UPDATE_INCREMENT``
also writes ``increment_q``, sign-extended, into the channel's update store in
the same cycle.

A ``freq_handoff_write_t`` carries ``freq`` in units of 2\ :sup:`-32` cycle
per symbol. The derotator registers the write for one cycle and then writes

.. math::

   H = \mathrm{clamp}(\lfloor (\mathit{freq} + 2^{16}) / 2^{17} \rfloor,\ -2048,\ 2047)

into the channel's update store. The sum is taken without overflow.

The store is a flop array of one 12-bit word per channel with these two write
ports. It has no valid flag, so neither reset nor the channel clear changes
it. The pass reads the word of its channel at s0 together with the slot, and a
store write presented in the same cycle is not seen. When the slot is due, the
kind of its value decides what the pass applies.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Kind
     - Applied by the due pass
   * - ``UPDATE_PHASE_STEP``
     - T = payload bits 4 to 0, in units of 11.25 degrees
   * - ``UPDATE_HANDOFF``
     - H = the store word read as a signed 12-bit number
   * - ``UPDATE_INCREMENT``
     - inc\ :sub:`I` = the payload and inc\ :sub:`Q` = store bits 7 to 0,
       each a signed 8-bit number

The value in the store must have been written by the writer of the kind, the
frequency estimator for a handoff and the frame sync's increment write for an
increment. A value is read correctly when it was written at least one cycle
before the read and no other write of that channel came in between. The
frame sync writes the increment at its Y13, four symbols ahead, so at the
minimum spacing the increment is read 3 cycles after its write. The handoff
is written at Y27 of the pass at position 36 and applied at position 47, 17
cycles after its write or more. The checker requires at least 3 cycles
(``update_store_age``).

Rotation and correction
-----------------------

The CORDIC turns the symbol (I, Q) by -P1 and scales it by the CORDIC gain

.. math::

   K = \prod_{i=0}^{13} \sqrt{1 + 2^{-2i}} = 1.6467602540

Gain control absorbs K, because it measures power on the derotated symbols.
The arithmetic is exact as follows.

1. Inputs. X = I × 2\ :sup:`5` and Y = Q × 2\ :sup:`5`, 23-bit signed words
   with 17 fractional bits.
2. Quadrant. q = (P1[23:22] + P1[21]) mod 4, and the residual angle
   Z = P1[21:0] read as a 22-bit signed number, in [-2\ :sup:`21`,
   2\ :sup:`21`) phase LSBs (±45 degrees).
3. Pre-rotation by -q × 90 degrees, where ~v is the bitwise inverse (the
   value -v-1): q = 0 gives (X, Y), q = 1 gives (Y, ~X), q = 2 gives (~X, ~Y),
   q = 3 gives (~Y, X).
4. Fourteen micro-rotations, i = 0 to 13. With d = +1 when Z ≥ 0 and d = -1
   otherwise, X' = X + d × (Y >> i), Y' = Y - d × (X >> i) and
   Z' = Z - d × A\ :sub:`i`, all computed from the values before the step. The
   shift >> is arithmetic (floor).
5. Output. I\ :sub:`out` = clamp(⌊(X - U\ :sub:`X` + 16) / 32⌋, -32768,
   32767) and Q\ :sub:`out` = clamp(⌊(Y + U\ :sub:`Y` + 16) / 32⌋, -32768,
   32767), where U\ :sub:`X` and U\ :sub:`Y` are the corrector's words.

The corrector forms its words from the coefficient w\ :sub:`u` of the pass and
the symbol, pre-rotates them by the same quadrant with exact negation and
turns them through micro-rotations 0 to 9 with the directions d of the main
CORDIC, as the I/Q imbalance corrector chapter gives. ``jd_cordic_rotate``
hands its quadrant and its directions out for this, and with zero corrector
words its output is the plain rotation.

The angle table holds A\ :sub:`i` = round(atan(2\ :sup:`-i`) × 2\ :sup:`24` /
(2π)) in phase LSBs. It is written out in ``rtl/jd_cordic_rotate_table_pkg.sv``,
which ``scripts/jd_cordic_rotate_table.py`` generates.

.. list-table::
   :header-rows: 1

   * - i
     - A\ :sub:`i`
     - i
     - A\ :sub:`i`
   * - 0
     - 2097152
     - 7
     - 20860
   * - 1
     - 1238021
     - 8
     - 10430
   * - 2
     - 654136
     - 9
     - 5215
   * - 3
     - 332050
     - 10
     - 2608
   * - 4
     - 166669
     - 11
     - 1304
   * - 5
     - 83416
     - 12
     - 652
   * - 6
     - 41718
     - 13
     - 326

No word overflows. The pre-rotated vector has a magnitude below
2\ :sup:`15.5` input LSBs, and K times that stays below 2\ :sup:`22` in the
23-bit words. The sum with the corrector's word is taken in 24 bits. The
residual angle after the last step is below atan(2\ :sup:`-13`), so an output
of magnitude r LSBs is off by about r × 1.2 × 10\ :sup:`-4` LSBs plus the
rounding of the 17-bit words.

With a coefficient w the output is compared with y = z - w·z\ :sup:`*`, where
z = K·e\ :sup:`-jθ`·r is the exact rotation. The corrector's term adds two
errors. The floors of its products and of micro-rotations 1 to 9 each lose
less than one word LSB (2\ :sup:`-5` input LSB) per part, and the following
turns grow them by at most K, which gives less than
10 × √2 × K / 32 = 0.75 LSB. Ten turns leave an angle below
atan(2\ :sup:`-9`), an error of at most 2.0 × 10\ :sup:`-3` × K·\|w\|·\|r\|.
The unit testbench accepts an error of 1 LSB plus 1.3 × 10\ :sup:`-4` times
K·\|r\| in each component, and with a nonzero coefficient another 0.75 LSB
plus 2.0 × 10\ :sup:`-3` times K·\|w\|·\|r\|.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Stage
     - Loop and rotation
     - Corrector
   * - s0
     - bank, queue, slot and store reads of a symbol pass
     -
   * - s1
     - read data, E × m for both gains, N, and the base
       P0 × 2\ :sup:`7` + T × 2\ :sup:`26` + N
     - w', the clamp event and w\ :sub:`u`
   * - s2
     - gain shifts, S, and N + B
     - the four products
   * - s3
     - P1 and F1, pre-rotation and micro-rotations 0 and 1
     - U\ :sub:`X0` and U\ :sub:`Y0`, registered with the quadrant and the
       directions of micro-rotations 0 and 1
   * - s4
     - bank write of P1, F1 and w\ :sub:`u`, micro-rotations 2 and 3
     - pre-rotation and micro-rotations 0 and 1
   * - s5 to s8
     - micro-rotations 4 to 11, two per stage
     - micro-rotations 2 to 9, two per stage
   * - s9
     - micro-rotations 12 and 13, the corrector's words, rounding and clamp
     -
   * - s10
     - ``derotator_symbol_pass_s10`` and ``derotator_detector_freq_s10``
     - ``derotator_registers_status_s10``

The bank is read at s0 and written at s4, inside the window that the context
store allows at the four-cycle spacing. The queue read of symbol n is at s0,
and the phase detector writes the error of symbol n at its own stage s4, which
is Y14, 14 cycles after the read. Every field of ``rotated_pass_t`` other than
``symbol`` is the input field delayed by 10 cycles.

Assertions
----------

The checker ``jd_derotator_checker`` is bound into every ``jd_derotator``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``reads_on_symbol``
     - the bank, the queue and the update slot are read exactly for symbol
       passes, so drain and non-strobe passes touch no loop state
   * - ``bank_write_after_read``
     - every bank write comes 4 cycles after a bank read of the same channel,
       and every read is followed by its write
   * - ``output_aligned``
     - every input pass leaves 10 cycles later with the same channel, symbol
       count, strobe and drain
   * - ``idle_output_zero``
     - a pass without a symbol leaves with a zero symbol and frequency and no
       status report
   * - ``handoff_registered``
     - every frequency handoff reaches the update store exactly one cycle
       later
   * - ``iq_one_output_per_pass``
     - every symbol pass at s0 gives exactly one corrected symbol and one
       status report at s10 with its channel and symbol count
   * - ``iq_coefficient_at_apply``
     - the written w differs from the read w only on a pass with a due
       increment, or on a disabled pass that writes zero
   * - ``iq_disabled_zero``
     - a pass with ``iq_enable`` 0 writes w = 0, reports w = 0 and has zero
       corrector words
   * - ``update_store_age``
     - a store word that a due handoff or increment reads was written at
       least 3 cycles before the read, after the last clear of the channel
   * - ``update_store_single_write``
     - the store word that a due update reads comes from the writer of its
       kind, and no store write of the channel came between the slot write
       and the read (for an increment, other than its own)
   * - ``update_store_ports_apart``
     - the two writers never write one channel's store word in the same cycle

Verification
------------

The unit testbench ``dv/unit/derotator`` keeps a per-channel model of the loop
update and of the coefficient written from this chapter and compares every
bank write and every reported integrator with it exactly. It checks every
rotated symbol exactly against the arithmetic above and against
y = z - w·z\ :sup:`*` in real arithmetic with the tolerances given above, and
every status report against the model. Its cases are random phases and
vectors with queue words over the whole 9-bit range, phase wrap over long
runs at constant frequencies with and without a fraction, both integrator
limits, one error at spacings of 4, 5, 7 and 13
cycles, the phase step and the handoff apply at their exact symbol count with
and without hold, drain and non-strobe passes, coefficient increments into
each of the four limits with their clamp events, an increment on a disabled
pass and on the first pass after a clear, corrected symbols over the whole
coefficient range, one channel alone and among three others (bit-identical,
with the corrector on for most of the run), and a reset in mid-traffic
followed by a pass in the first cycle after the bank's sweep. It keeps off the
stores during the sweep and clears as the ingress does, at most once per
``CLEAR_SPAN`` cycles, for a channel with no pass in flight and in a cycle
without a pass.

The unit testbench ``dv/unit/cordic_rotate`` checks the rotation exactly
against the same arithmetic, with zero corrector words and with random
corrector words up to the full 21-bit range, and checks the quadrant and the
direction bits that the CORDIC hands out in each stage.
