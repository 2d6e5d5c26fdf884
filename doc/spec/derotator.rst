Derotator and phase loop
========================

The derotator (``jd_derotator``) removes the carrier phase from every symbol of
a channel. For each symbol pass it reads the channel's phase accumulator and
frequency integrator, applies the second-order loop update of
``jd_phase_loop``, and rotates the symbol by the new phase in a pipelined
CORDIC (``jd_cordic_rotate``). The loop error comes back from the phase
detector through the per-channel error queue, and the two block-rate
corrections (the frequency handoff from the frequency estimator and the phase
step from the frame sync) arrive through pending slots. All of this storage is
inside the derotator. No multiplier is used, and every product with a gain is
formed as a sum of shifted copies.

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
     - frequency integrator after the update of this symbol
       (``freq_integrator_t``), stage s10
   * - ``detector_derotator_error``
     - in
     - ``phase_error_write_t`` from the phase detector into the error queue
   * - ``frame_derotator_step``
     - in
     - ``phase_step_write_t`` from the frame sync into the phase step slot
   * - ``freq_derotator_handoff``
     - in
     - ``freq_handoff_write_t`` from the frequency estimator into the
       frequency handoff slot
   * - ``ingress_ctx_clear``
     - in
     - channel clear (``channel_clear_t``) for the bank, queue and slots

Context
-------

The loop state of a channel takes 119 bits, exactly
``DEROTATOR_CONTEXT_BUDGET``.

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
   * - error queue
     - 4 × 10
     - ``phase_error_t`` of symbols n-4 to n-1 (see the phase detector)
   * - frequency handoff slot
     - 12 + 5 + 1
     - signed value in units of 2\ :sup:`-15` cycle per symbol, apply count
       modulo 32, pending flag
   * - phase step slot
     - 5 + 3 + 1
     - step in units of 11.25 degrees, apply count modulo 8, pending flag

The frequency integrator covers ±0.0625 cycle per symbol, which holds the
specified frequency range of ±0.05. A bank read that returns not valid (after
reset or a channel clear) gives zero phase and zero frequency, which is the
default context.

The slots keep only the low bits of the apply count. With the leads of the
package (``FREQ_LEAD_SYMBOLS`` = 12 and ``STEP_LEAD_SYMBOLS`` = 4), the apply
count lies at most 16 and 4 symbols ahead of the last count read, so a 5-bit
and a 3-bit count match only at the intended symbol.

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
     - integer ``phase_error_t``, where E/128 is the detector output in the
       units of the signal word (see the phase detector)

Loop update
-----------

Every pass with ``valid`` and ``strobe`` set and ``drain`` clear is a symbol
pass. For symbol n (``symbol_count`` = n) the derotator reads, in stage s0:

* the bank word of the channel, giving phase P0 and frequency F0,
* the error queue with count n, giving E, the error of symbol n-4, or zero,
* the frequency handoff slot with count n mod 32, giving H when due, else 0,
* the phase step slot with count n mod 8, giving T when due, else 0.

A due slot is consumed by this read whatever ``loop_hold`` is. When
``loop_hold`` is set, E is replaced by zero.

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
2. S = P0 × 2\ :sup:`7` + T × 2\ :sup:`27` + N + A + B, modulo 2\ :sup:`31`.
   When ``loop_hold`` is set, N is left out of this sum (A and B are zero).
3. New phase P1 = bits 30 to 7 of S, that is ⌊S / 2\ :sup:`7`\ ⌋.
4. New frequency F1 = N + B, clamped to [-2\ :sup:`27`, 2\ :sup:`27` - 1].

Symbol n is rotated by P1, and P1 and F1 are written back. The phase therefore
advances by the updated frequency of the same symbol, which contains the
integral term B, and the fraction below the phase LSB is dropped on every
symbol (floor). The phase sum uses N + B before the clamp, so only the symbol
at which the integrator reaches its limit sees the difference. A phase step T
adds T × 2\ :sup:`19` phase LSBs, a multiple of 11.25 degrees, and a handoff H
adds H × 2\ :sup:`16` fine LSBs to the integrator. Under ``loop_hold`` the
phase changes only by the phase step and the frequency only by the handoff.

As an example, e3 on 16-QAM without noise has a slope of 1.265 per radian, so
a loop with BL·Ts = 10\ :sup:`-3` and a damping of 0.7 needs alpha of about
3 × 2\ :sup:`-10` and beta of about 2\ :sup:`-18`. The integral term stays
exact for beta exponents up to 21, which covers BL·Ts down to about
4 × 10\ :sup:`-4`.

The error of symbol n is read by the pass of symbol n+4, whose update rotates
symbol n+4 itself. The error of symbol n therefore first acts on symbol n+4 at
any spacing of the passes, which is the loop delay D = 3 of the package.

Passes that are not symbol passes read nothing, write nothing and consume no
slot. Their ``symbol`` field and ``derotator_detector_freq_s10`` leave the
derotator as zero.

Frequency handoff and phase step writes
---------------------------------------

A ``freq_handoff_write_t`` carries ``freq`` in units of 2\ :sup:`-32` cycle per
symbol. The derotator registers the write for one cycle and stores

.. math::

   H = \mathrm{clamp}(\lfloor (\mathit{freq} + 2^{16}) / 2^{17} \rfloor,\ -2048,\ 2047)

with the low 5 bits of ``apply_count``. The sum is taken without overflow.
Because of the register, the frequency estimator must write at least one cycle
before the pass of ``apply_count`` reaches s0. A ``phase_step_write_t`` is
written into its slot in the cycle it arrives, with ``step`` as T and the low
3 bits of ``apply_count``. A new write replaces a value that is still pending.

Rotation
--------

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
5. Output. I\ :sub:`out` = clamp(⌊(X + 16) / 32⌋, -32768, 32767), and
   Q\ :sub:`out` likewise from Y.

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
23-bit words. The residual angle after the last step is below
atan(2\ :sup:`-13`), so an output of magnitude r LSBs is off by about
r × 1.2 × 10\ :sup:`-4` LSBs plus the rounding of the 17-bit words. The unit
testbench accepts an error of 1 LSB plus 1.3 × 10\ :sup:`-4` times the output
magnitude in each component.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - bank, queue and slot reads of a symbol pass
   * - s1
     - read data, E × m for both gains, N, and the base
       P0 × 2\ :sup:`7` + T × 2\ :sup:`27` + N
   * - s2
     - gain shifts, S, and N + B
   * - s3
     - P1 and F1, pre-rotation and micro-rotations 0 and 1
   * - s4
     - bank write of P1 and F1, micro-rotations 2 and 3
   * - s5 to s8
     - micro-rotations 4 to 11, two per stage
   * - s9
     - micro-rotations 12 and 13, rounding and clamp
   * - s10
     - ``derotator_symbol_pass_s10`` and ``derotator_detector_freq_s10``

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
     - the bank, the queue and both slots are read exactly for symbol passes,
       so drain and non-strobe passes touch no loop state
   * - ``bank_write_after_read``
     - every bank write comes 4 cycles after a bank read of the same channel,
       and every read is followed by its write
   * - ``output_aligned``
     - every input pass leaves 10 cycles later with the same channel, symbol
       count, strobe and drain
   * - ``idle_output_zero``
     - a pass without a symbol leaves with a zero symbol and frequency
   * - ``handoff_registered``
     - every frequency handoff reaches its slot exactly one cycle later

Verification
------------

The unit testbench ``dv/unit/derotator`` keeps a per-channel model of the loop
update written from this chapter and compares every bank write with it
exactly. It checks every rotated symbol against the rotation in real
arithmetic with the tolerance given above. Its cases are random phases and
vectors, phase wrap over long runs at constant frequencies with and without a
fraction, both integrator limits, one error at spacings of 4, 5, 7 and 13
cycles, slots at their exact symbol count with and without hold, drain and
non-strobe passes, one channel alone and among three others (bit-identical),
and a reset in mid-traffic followed by a pass in the first cycle after it.
