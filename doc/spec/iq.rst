I/Q imbalance corrector
=======================

Return-link terminals use low-cost quadrature modulators, whose gain and phase
imbalance adds a conjugate image of each symbol. In the loop's frame a
channel's derotated symbol is z = μ·s + ν·s\ :sup:`*`. An imbalance of 1 dB
and 5 degrees puts the image at about -22.8 dB, which costs 64-QAM about 3 dB
at its operating point and biases the lock detector, the classifier and the
SNR estimate. The corrector removes the image per channel with one complex
coefficient w:

.. math::

   y = z - w \cdot z^{*}

The image is gone when w = ν/μ\ :sup:`*`. The corrector is part of the
derotator (``jd_iq_correct`` inside ``jd_derotator``), and every unit that
took the derotated symbol before now takes y: the phase detector and lock
detector, the classifier, the frame sync (pilot correlation and slips), the
frequency estimator, the SNR unit and the gain control's power measure, the
hold buffer and the demapper.

A channel whose corrector is disabled has w = 0 and y = z bit for bit, so it
behaves exactly as a block without a corrector.

Configuration
-------------

Three fields of the channel configuration control the corrector. They are
shadow and active like every other field, so a commit applies them at the
channel's next frame start (at once on a channel without frame lock).

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Field (``chan_config_t``)
     - Reset
     - Meaning
   * - ``iq_enable``
     - 0
     - the corrector is applied and adapted
   * - ``iq_hold``
     - 0
     - w is applied but not adapted
   * - ``iq_rate``
     - 0
     - adaptation gain g = 2\ :sup:`-(2 + iq_rate)`, codes 0 to 3

The register map gives their bits in CFG_MODE, the readback of w and the clamp
event (see the interface specification).

Coefficient
-----------

w = wI + j·wQ is kept in the derotator's bank beside the phase and the
frequency integrator. Each component is a signed 13-bit integer
(``IQ_COEFF_WIDTH``) in units of 2\ :sup:`-14` (``IQ_COEFF_FRAC_BITS``), so
the range is -0.25 to 0.25 - 2\ :sup:`-14`. An imbalance of 2 dB and 10
degrees needs about 0.144.

* A channel clear (restart) and reset give w = 0, because the bank's default
  context is zero.
* A symbol pass whose ``iq_enable`` is 0 uses w = 0 and writes w = 0. A commit
  that turns the corrector on therefore starts from zero. The clearing is done
  by the channel's own passes, but an enabling commit always follows at least
  one symbol pass with the corrector off: on a locked channel the two commits
  apply a frame apart, on an unlocked one at least 32 samples apart, and a
  channel whose CTRL.ENABLE is cleared is restarted, which clears w.
* A loss of frame lock or phase lock keeps w, because the imbalance belongs to
  the terminal and the next pilot step returns the loop to the pilots' frame.
* While the corrector stays enabled, w changes only at the first payload
  symbol of a frame (frame position 36), by the increment that the frame sync
  sends through the derotator's update slot. It is therefore constant from
  position 36 of one frame to position 35 of the next, which covers the
  classification window. A commit that turns the corrector off lands within
  the pilot block, and the passes from there on use zero.

Update at the first payload symbol
----------------------------------

The derotator's block-rate updates share one pending slot and one store per
channel:

* The update slot (``update_slot_ctx_t``) holds
  a kind and an 8-bit payload with a 3-bit apply count. The kinds are a phase
  step T (payload bits 4 to 0), a frequency handoff and a coefficient increment
  (payload = inc\ :sub:`I`). Only the frame sync writes it, at Y13.
* The update store (``update_store_t``) is a per-channel 12-bit word in flops
  with two write ports and no valid flag. The frequency estimator writes the
  rounded handoff value H into it at Y26 of its handoff pass, and the frame
  sync writes inc\ :sub:`Q` (bits 7 to 0) into it at Y13 of its decision
  pass. The derotator reads it at s0 of the pass whose slot read is due.

The frequency handoff keeps its apply point (position 47), and its
re-estimates are applied at position 166: the frame sync's pass at position
43 of the handoff frame, or at position 162 of every armed frame, writes the
slot with the handoff kind and the matching apply count, and the derotator
then adds H × 2\ :sup:`16` to its integrator. Both writers of the store can
write one channel within one pilot block, the increment at Y13 of position
32 and the estimator at Y26 of position 36. The derotator reads the increment
at s0 of position 36, before the estimator's write of that same pass, so the
increment is never overwritten, and the estimator's value is never
overwritten before position 47 or 166 reads it. An increment is read at least
3 cycles after its store write (Y13 of position 32 against s0 of position 36
at the minimum spacing), and a handoff value at least 17 cycles after it (the
store write at Y27 of position 36 against s0 of position 47). The writing pass
writes the handoff kind whatever its ``loop_hold``, because the derotator
consumes a due update whatever ``loop_hold`` is. The derotator rounds and clamps the estimator's
value to H in the cycle after the estimator's write, by the formula of the
derotator chapter, and stores H.

The increments inc\ :sub:`I` and inc\ :sub:`Q` are signed 8-bit integers in
units of 2\ :sup:`-14` (``IQ_INCREMENT_WIDTH``). When the slot is due with an
increment, the derotator forms for that symbol pass

.. code-block:: text

   wI' = clamp(wI + incI, -4096, 4095)
   wQ' = clamp(wQ + incQ, -4096, 4095)
   clamp event = either sum lies outside [-4096, 4095]

and uses w' for the pass's own symbol and writes it back. A due increment on
a pass whose ``iq_enable`` is 0 is consumed and ignored. The clamp event goes
with the pass's status report and raises EVENT bit 7.

Arithmetic
----------

The product w·z\ :sup:`*` is not formed after the derotator's CORDIC, because
the error write of the phase loop is already 14 cycles after the queue read and
the queue allows less than 16. With z = K·e\ :sup:`-jθ`·r, where r is the
symbol from timing recovery, θ the phase P1 of the derotator and K the CORDIC
gain,

.. math::

   w \cdot z^{*} = \overline{K e^{-j\theta} u}, \qquad u = \overline{w} \cdot r

so the corrector forms u from r while the phase is updated, rotates it by -θ in
a second CORDIC that follows the direction bits of the main one, and conjugates
the result. Only the final difference joins the loop path, and it is folded
into the rounding of the main CORDIC's last stage.

1. Coefficient. w\ :sub:`u` is w' after a due increment, w otherwise, and 0
   when ``iq_enable`` is 0. After reset or a clear the bank word is zero, so
   a due increment on the first pass steps w from zero.
2. Product. With the symbol (I, Q) of the pass (16-bit signed),

   .. code-block:: text

      U_X0 = (wI*I + wQ*Q) >>> 9
      U_Y0 = (wI*Q - wQ*I) >>> 9

   The four products are exact (13 by 16 bits) and the shift is arithmetic
   (floor). U\ :sub:`X0` and U\ :sub:`Y0` are in the units of the main
   CORDIC's words (input LSB × 2\ :sup:`-5`) and fit 21-bit signed words
   (``IQ_CORDIC_WIDTH``), because \|u\| ≤ 2\ :sup:`14` input LSBs and the CORDIC
   gain stays below 2\ :sup:`0.72`.
3. Pre-rotation by -q × 90 degrees with the main CORDIC's quadrant q, using
   exact negation: q = 0 gives (X, Y), 1 gives (Y, -X), 2 gives (-X, -Y), 3
   gives (-Y, X). No overflow is possible in 21 bits.
4. Ten micro-rotations, i = 0 to 9 (``IQ_CORDIC_STEPS``), with the direction
   d\ :sub:`i` of the main CORDIC's micro-rotation i: X' = X + d·(Y >>> i),
   Y' = Y - d·(X >>> i), from the values before the step. The corrector has no
   angle datapath of its own.
5. Output. With X\ :sub:`14`, Y\ :sub:`14` the main CORDIC's words after its
   fourteen micro-rotations and U\ :sub:`X`, U\ :sub:`Y` the corrector's after
   ten,

   .. code-block:: text

      I_out = clamp((X14 - U_X + 16) >>> 5, -32768, 32767)
      Q_out = clamp((Y14 + U_Y + 16) >>> 5, -32768, 32767)

With w\ :sub:`u` = 0 every corrector word is zero and the output is the
derotator's output of the derotator chapter bit for bit. The residual angle of
ten micro-rotations is below atan(2\ :sup:`-9`), 0.11 degrees, so the
corrector's term is off by at most 0.2 % of itself, about -76 dB of the
signal at an image of -22.8 dB.

Adaptation
----------

The coefficient is adapted from the decision error against the phase
detector's decision. With ŝ the full decision of the symbol's constellation
(the configured one, or the class constellation on a blind channel) and
ε = y - ŝ, E[ε·ŝ] = (ν - w·μ\ :sup:`*`)·E\ :sub:`s` for every decision set
with 90-degree symmetry, so its mean points from w to the image-free value.
Each symbol gives one sign pair, with sgn(0) = 0:

.. code-block:: text

   a_re = sgn(epsI)*sgn(sI) - sgn(epsQ)*sgn(sQ)      # -2 .. 2
   a_im = sgn(epsI)*sgn(sQ) + sgn(epsQ)*sgn(sI)      # -2 .. 2

The phase detector forms the pair from its own full decision and difference
and hands it to the frame sync at Y12 (``iq_signs_t``), together with the lock
state L that the pass read from the lock detector's bank.

Sums and their field
~~~~~~~~~~~~~~~~~~~~

The frame sync keeps the two sums S\ :sub:`re` and S\ :sub:`im` (signed 13
bits, saturating at ±4095) and a flag ``live`` in a 27-bit field of the shared
union (``union_iq_t``): ``live`` at bit 96, S\ :sub:`re` at bits 95 to 83
and S\ :sub:`im` at bits 82 to 70. The field lies in the unused bits of the
verdict word and of the frequency estimator's word, and in the bits that the
differential window writes as zero. The frequency estimator carries the field
through. The verdict pass and the clear at position 164 write it as the table
below gives. The window passes of the classifier overwrite it, which is
harmless because the field is consumed before the window starts.

A field write is a whole-word union write that puts back every bit outside
bits 70 to 96 as the pass read it, so ``verdict.held``, the winner and the
constellation survive. The rule of the frame sync chapter that a whole-word
write zeroes the bits its layout leaves unused applies to the other layouts
only.

A pass fails the adaptation when any of these holds (each as carried by the
pass):

* ``iq_enable`` is 0 or ``iq_hold`` is 1,
* ``loop_hold`` is 1,
* the pass is not frame locked,
* L is 0 on a forced 16-QAM or 64-QAM channel with ``hierarchical`` set,
  whose decisions depend on the lock state,
* the channel is blind and ``class_known`` of the track word that the pass
  read is 0,
* the frame is held (``verdict.held`` of the word that the pass read, for
  passes from position 165 on).

On every other channel the phase lock is taken from the pilots, as it is for
blind channels: the zero step that the decision requires shows that the loop
sits within half a resolution step of the pilots' frame. Gating such a channel
on L would keep the corrector off wherever the image itself keeps the lock
detector's variance above its threshold (16-QAM at 17 dB with full decisions
is one such point), which is where the corrector is needed most.

The field goes through one frame as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Position
     - Action
   * - 33 to 163
     - every locked frame pass ORs its failure into ``iq_spoiled``, a flag
       kept in the frame bank in the bits of the coherent pilot sum, which are
       not used between position 33 and the next position 0. The pass at 33
       starts the flag from its own failure.
   * - 164
     - the pass that writes the verdict word of an armed frame (on an
       announced channel, the word that used to be all zero) writes the field
       with both sums zero and ``live`` = not ``iq_spoiled`` and not failing.
   * - 165 to 1475
     - a pass that reads ``live`` set writes the union word back with the
       field updated: ``live`` cleared when the pass fails, and from position
       166 on the sign pair added to the sums (saturating).
   * - 0 to 31
     - as above, without the sums.
   * - 32
     - the decision pass, given below, which writes ``live`` = 0 when it read
       ``live`` set (on an unarmed frame it writes nothing, so it never meets
       the frequency estimator's write of the same pass).

The decision pass at position 32 applies the sums when ``live`` is set in the
word it read, it does not fail itself, its match count including its own
label is at least ``FRAME_CONFIRM_THRESHOLD`` (18), so that the pilot block
is detected, and the step that its pilot sum resolves is zero (including the
fine step after a held payload). The match test is the one that lets the
frame sync's resolution act, so a block that the decision takes is always
one whose step the frame sync would write. It then writes the update slot
with the increment kind and inc\ :sub:`I`, and the store with inc\ :sub:`Q`, where

.. code-block:: text

   incI = clamp(S_re >>> (2 + iq_rate), -127, 127)
   incQ = clamp(S_im >>> (2 + iq_rate), -127, 127)

with the apply count of position 36. Otherwise the sums are dropped. A step
and an increment never go out from the same pass, because an increment
requires a zero step. The ``iq_rate`` is that of the pass at position 32.

Because the match count through position 32 never exceeds that of the whole
block, an increment is never written for a block that frame sync misses. The
rule keeps w in the frame that the pilots define: a slip or a test offset
under loop hold leaves the loop in a rotated frame, where the target of w is
turned by twice the angle, and a missed pilot block can hide a slip.

Convergence
~~~~~~~~~~~

The expected sign pair per symbol is about 1.6·E\|sI\|/σ times
ν - w·μ\ :sup:`*`, with σ the noise per dimension, so the change of w per
frame is a fraction λ ≈ 0.124·g·E\|sI\|/σ of the remaining error (0.10 at
QPSK 10 dB and about 0.4 at 64-QAM 23 dB for g = 1/4). The clamp of the
increment at 127 (0.0078) slows the first frames of a large imbalance. λ grows
with the signal-to-noise ratio, and at the default rate code it passes 2 above
about 36 dB, where w settles into a cycle at the increment clamp and leaves an
image of -42 to -50 dB. Use rate code 3 (g = 1/32) on carriers above 35 dB
Es/N0, which keeps λ below 1 up to 50 dB.
The convergence figures are measured by the floating-point model and the
top-level tests (see the loop accuracy targets).

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Corrector work (derotator stage)
   * - s1
     - bank, slot and store data, w' and the clamp event, w\ :sub:`u`
   * - s2
     - the four products
   * - s3
     - U\ :sub:`X0`, U\ :sub:`Y0`, the main CORDIC's quadrant and first
       directions registered
   * - s4 to s8
     - pre-rotation and micro-rotations 0 to 9, two per stage, one stage
       behind the main CORDIC
   * - s9
     - the difference inside the main CORDIC's rounding
   * - s10
     - ``derotator_registers_status_s10`` with w\ :sub:`u` and the clamp event

The bank write at s4 carries w\ :sub:`u`. The error write of the phase loop
stays at Y14, so D stays 3 and the error queue is unchanged. The four products
are the only multipliers of the corrector, which brings the block to 23.

In the frame sync, the sums are read with the union at Y9, the sign pair
arrives at Y12, the sums and ``live`` are registered at Y13 and written with
the union at Y14. ``iq_spoiled`` is written with the frame bank at Y13.

Context
-------

The corrector adds 26 bits of w to the derotator's bank. The update slot and
the update store take the place of the frequency handoff slot (12-bit value,
5-bit apply count and pending flag, 18 bits) and of the 5-bit phase step
value: the slot value grows to 10 bits (kind and payload) and the store holds
12 bits, so the derotator's context grows by 26 + 5 + 12 - 18 = 25 bits. The
sums, ``live`` and ``iq_spoiled`` use no context bit. The corrector's three
configuration bits live in the shadow and active configuration and w's
readback in the status RAM, which are host state and not counted.

Six cuts, 26 bits in all, pay for them: the timing recovery's history
samples (6 bits), Gardner words (4) and error queue (8), the phase loop's
queue word (4), the symbol count (2) and the sample count (2). The context
chapter lists them with the reason that each keeps the targets.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``iq_one_output_per_pass``
     - every symbol pass at s0 gives exactly one corrected symbol at s10 with
       its channel and symbol count
   * - ``iq_coefficient_at_apply``
     - the written w differs from the read w only on a pass with a due
       increment, or on a disabled pass that writes zero
   * - ``iq_disabled_zero``
     - a pass with ``iq_enable`` 0 writes w = 0 and has zero corrector words
   * - ``a_iq_drop_on_fail`` (``jd_frame_sync_checker``)
     - a field write never sets ``live`` on a failing pass, and a decision
       pass that fails or has a step writes no increment
   * - ``producer_in_time`` (``jd_ctx_queue_checker`` on the phase loop's
       error queue)
     - the phase error of symbol n is written less than 16 cycles after the
       queue read of symbol n, so before the read of symbol n + 4 at the
       minimum spacing, with stuffs as well
