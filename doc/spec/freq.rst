Frequency acquisition
=====================

The frequency estimator (``jd_freq_est``) measures a channel's residual
carrier frequency once per frame lock and hands it to the phase loop's
frequency integrator. It correlates each pilot-stripped pilot symbol with the
one before it, sums the products over 2^``freq_blocks_log2`` pilot blocks, and
takes the angle of the sum with a pipelined vectoring CORDIC. The estimator
works at any carrier phase, and its range is abs(df*Ts) up to 0.05 cycles per
symbol.

The estimator sits inside the frame sync, which owns the shared context union
and passes it the union word read at Y9. It takes the derotated pass
(``rotated_pass_t``) and its ``frame_flags_t`` at Y10, like the phase detector
and the SNR unit.

Handoff rule
------------

Let B = 2^``configuration.freq_blocks_log2`` (1, 2, 4 or 8). Block 0 is the
pilot block in which frame lock was found, and the frame sync counts the blocks
after it in ``blocks``, which saturates at 15 and never falls within a lock. A
block is found when at least ``FRAME_CONFIRM_THRESHOLD`` (18) of the
differential labels of its positions 1 to 35 match, and missed otherwise, as
the frame sync chapter gives. The sum that a pilot 35 reads from the union
(the products of positions 1 to 34, before the pass adds its own) is weak when
abs(S_i) < 2^14 and abs(S_q) < 2^14, and strong otherwise. A block at unit
symbol energy adds about 1,024 per product, so a sum that spans one such block
is strong.

The estimator sums the pilots of every block from block 1 on. It hands the
estimate off at the first pilot 35 whose ``blocks`` is at least B, provided
that the block is found, the sum it read is strong, the channel is still frame
locked after that pass and its ``loop_hold`` is clear. The estimate spans the
blocks since block 1 or since the last restart. With a constant B and every
block found and strong, it therefore spans blocks 1 to B. If you lower B
within a lock below the blocks already summed, the handoff comes at the next
pilot 35 that meets the other conditions, and if you raise it before the
handoff the sum goes on to the new block B.

A missed block or a weak sum before the handoff restarts the sum. At such a
pilot 35, when the channel keeps frame lock, the estimator makes no handoff
and writes the union's sum as zero, without the pass's own product, so the
next block's products start from zero. ``blocks`` counts on, so the handoff
comes at the first found pilot 35 with a strong sum and ``blocks`` at least B,
and spans at least one block. The restart applies whatever ``blocks`` and
``loop_hold`` are, and never after the handoff.

The frame sync knows the found block and the loss of lock at Y11, and the
estimator registers the weak test at Y11 from the union word read at Y10.
Either cancels the handoff there, and the weak bit also keeps the frame sync
from setting ``handed_off`` in the word it writes at Y13.

The handoff value is the estimate when the phase lock state L that the pilot
35 pass read from the lock detector's bank is clear, and zero when L is set.
A locked phase loop's integrator already holds the frequency far closer than
the estimate, so the derotator's update store is then written with zero and
the apply adds nothing. The frame sync takes L from the phase detector's sign
pair of the pass at Y12.

A handoff sets ``handed_off`` in the frame sync's frame bank, whatever its
value, and no pilot is summed while it is set, so there is exactly one
handoff per frame lock and a later change of B never starts a second
estimate. A pilot 35 at or beyond block B with ``loop_hold`` set makes no
handoff and leaves ``handed_off`` clear. The sum then goes on over the next
block, and the handoff comes at the first pilot 35 with ``loop_hold`` clear
that meets the other conditions. The 22-bit sum reaches its limit
after about 58 blocks at unit symbol energy, so only a much longer hold
distorts the estimate. A channel that loses frame lock before its handoff
starts again at its next frame lock. The union is the estimator's from frame
lock until the handoff, and the classifier takes it from the first frame that
starts after the handoff.

Products are formed between pilots of one block only, so the phase step at the
first payload symbol and the loop's motion during the payload do not enter the
sum.

Every write of the estimator is a whole union word (``union_freq_t``). Its
unused upper bits are zero, except bits 70 to 96, which hold the I/Q
imbalance corrector's field. The frame sync writes them back as the pass read
them, so the estimator carries the field through. The field is never live in
the estimator's frames, because it comes alive only at position 164 of an
armed frame.

Arithmetic
----------

Pilot stripping. For the derotated symbol (I, Q) in Q4.12 at frame position p
(a pilot), the 12-bit values I >> 4 and Q >> 4 (floor) are rotated by
-90*m(p) degrees with the table of the frame sync chapter, a negation
saturating -2048 to 2047. The result z(p) = a + jb lies at the residual phase
plus 45 degrees for every pilot.

Lag-one product. At positions 1 to 35, with the previous stripped pilot
c + jd read from the union, the product z(p) * conj(z(p-1)) is

.. code-block:: text

   k1 = c * (a + b)
   k2 = a * (-d - c)
   k3 = b * (c - d)
   re = k1 - k3          # a*c + b*d
   im = k1 + k2          # b*c - a*d

These are the three multipliers of the unit (12 by 13 bits). The term added to
the sum is (re >> 6, im >> 6), floor, and each 22-bit sum saturates at
+-(2^21 - 1). Position 0 of block 1 clears the sum. Position 0 of every block
stores z(0) as the previous symbol and leaves the sum. Positions 1 to 35 store
z(p) and the new sum, except that a pilot 35 that restarts the sum stores a
sum of zero.

Normalization. At the handoff the sum (S_i, S_q) is scaled so that its larger
component has its leading one at bit 13. Let m be abs(S_i) OR abs(S_q) and e
the index of its leading one. For e > 13 both components are shifted right by
e - 13 (floor), and for e < 13 left by 13 - e. A sum of zero hands off zero.

Vectoring CORDIC. ``jd_cordic_vector`` takes x and y as 16-bit signed values,
works on 18 bits, and accumulates the angle z in 20 bits (units of 2^-20
cycle, wrapping):

.. code-block:: text

   if x < 0: x, y, z = -x, -y, 2^19   else: z = 0
   for i in 0 .. N-1:
     if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + A(i)
     else:      x, y, z = x - (y >> i), y + (x >> i), z - A(i)

The shifts are arithmetic (floor). A(i) is round(atan(2^-i) / (2*pi) * 2^20),
held in the generated package ``jd_cordic_vector_table_pkg``
(``scripts/jd_cordic_table.py``):

.. code-block:: text

   131072 77376 40884 20753 10417 5213 2607 1304
      652   326   163    81    41   20   10    5

The estimator runs N = 16 iterations, and the frame sync's symbol angle runs
N = 6. The pre-rotation is one stage and each further stage holds two
iterations.

Handoff value. The angle z, read as a signed 20-bit value, is the frequency in
units of 2^-20 cycle per symbol. The handoff value is z * 2^12 in the 32-bit
``freq_t``, so its unit is 2^-32 cycle per symbol, or zero under phase lock
as the handoff rule gives. ``freq_handoff_write_t``
carries the channel and this value, and no apply count. The derotator rounds
the value into its update store and adds it to its frequency integrator when
its update slot says so, as the derotator chapter gives.

Apply. The frame sync writes the apply into the derotator's update slot from
position 43 of the frame whose pilot 35 made the handoff, with the apply count
of position 47 (see the frame sync chapter, Frequency handoff apply). That is
the symbol of release 1.0, ``FREQ_LEAD_SYMBOLS`` (12) after the handoff pass,
because frame lock is lost only at a pilot 35 and the eight passes from 35
to 43 carry consecutive symbol counts, so 8 + ``UPDATE_LEAD_SYMBOLS`` = 12. No
other update of the channel is pending then. The step or increment of
position 32 was consumed at position 36, and the next one comes from position
32 of the next frame. No increment writes the store in the handoff frame,
because neither that frame nor the one before it is armed.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Operation
   * - Y9
     - union read
   * - Y10
     - pilot stripping, the three pre-additions, weak test of the sum read
   * - Y11
     - three multiplications, restart and handoff cancel
   * - Y12
     - post-additions and the shift by 6, lock state L of the pass
   * - Y13
     - saturating accumulation
   * - Y14
     - union write, leading-one search of the final sum
   * - Y15
     - normalization shift, zero value for a zero sum or L set
   * - Y16
     - CORDIC pre-rotation
   * - Y17 to Y24
     - CORDIC iterations, two per stage
   * - Y25
     - handoff value
   * - Y26
     - ``freq_handoff_write_t`` registered

The handoff leaves at Y26. The apply from position 43 leaves the frame sync at
Y13 of that pass, at least 45 cycles after the handoff pass entered, and the
derotator reads the store at s0 of position 47, at least 48 cycles after it.

Accuracy
--------

The lag-one estimate over one block of 35 products has a standard deviation of
about 0.0024 cycles per symbol at 10 dB Es/N0, falling to 0.0017, 0.0012 and
0.0008 for 2, 4 and 8 blocks (floating-point simulation of the estimator).

Unit test
---------

The testbench in ``dv/unit/freq`` drives the frame sync with 16 channels and
a derotator model that holds a zero phase, so every estimate sees the whole
offset. Three trials run 48 first handoffs at 10 dB, with offsets spread
evenly over -0.05 to 0.05 cycles per symbol and random phases, half with
B = 1 and half with B = 4. Each estimate must lie within five times the
figure above, the root mean square error of each half within 1.5 times it,
and the four-block error must be smaller than the one-block error. A fourth
trial gives the first payload symbol L set, and its 16 handoffs must be zero.
A fifth sends block 1 at an eighth of the level (found, weak) and block 2
without pilots (missed), so B = 1 must hand off at position 36 of block 3 and
B = 4 at position 36 of block 4 after exactly two restarts, and the
re-estimate of the next block, whose pass 36 has ``loop_hold`` set, must be
zero. A sixth runs ten blocks with B = 1 and L clear through block 8, and
expects the shifts 1, 1, 2, 2, 2, 2, 3 and a zero re-estimate under L. Its
even channels carry an I/Q image of 1 dB and 5 degrees at zero offset and
30 dB, and the mean of their one-block estimates must stay within the floor
terms of the products and four standard errors of zero. A seventh sends
noise-free blocks that sum to W - 1 and to W at power targets of -32, -48,
-64 and 32, and expects a restart, the handoff, a zero re-estimate and a
value in blocks 1 to 4.

An eighth trial checks the quiet gate. From the block of the first handoff
on, the first payload symbol reads quiet set with L clear at the first
handoff and at one re-estimate, both clear at another, and both set at the
last. The two quiet handoffs must be zero although their sums are found,
strong and of a non-zero angle, and the re-estimate with both clear must
carry the reference value, which is not zero. In every trial the first
payload symbol's judgement is the one the trial gives, pilot 35 and every
other frame pass read the opposite, and cycles without a frame pass
alternate, so a gate that takes the judgement of another pass gives a wrong
value. Pilot 35 likewise reads the opposite L except in
the sixth trial.

The testbench applies the handoff rule to every locked frame pass with its
own reference of the estimator (``tb_freq_model_pkg``: stripping, products 1
to 34, floor shifts, the weak threshold of the power target, normalization,
CORDIC and the gain shift), which also serves the frame classification test.
Every handoff must leave 16 cycles after its pass 36 and equal the reference
bit for bit. Each pilot's union write must hold the reference's sums and
previous symbol at bits 3 to 48 and 97 to 118 and put back every other bit.
Pilot 35 and a pass 36 that does not restart write nothing, and a restart
writes both sums zero. The first handoff's apply must come from position 43 of its own frame
with the apply count of position 47, each re-estimate's from position 162 of
its armed frame with the count of position 166, and no other handoff apply
may appear. The unit is reset once in mid-traffic, one cycle after a summed
pilot, and no lock, handoff or union write of the estimator may follow within
16 cycles.

The frame classification test (``dv/unit/frame_class``) checks the handoffs
of 12 blind and announced carriers against the same reference, bit for bit:
B lowered from 8 to 1 and raised from 1 to 8 in block 3, ``loop_hold`` over
block 1, and a carrier with B = 2 that misses block 2 and must hand off at
position 36 of block 3. L is bit 0 of the pass's symbol count. The first
payload symbol reads quiet on even carriers and clear on odd ones before the
first handoff, and bit 2 of its count after it, which turns with every frame
because a frame is 4 modulo 64 symbols, so re-estimates alternate; every
other pass reads the opposite of its frame's first payload symbol. The test
fails unless first handoffs and re-estimates whose sums would hand off each
occur with L clear and quiet clear and with L clear and quiet set. Its
applies follow the rule above, and at least 24 of them must come from
position 162.
