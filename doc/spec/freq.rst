Frequency acquisition
=====================

The frequency estimator (``jd_freq_est``) measures a channel's residual
carrier frequency from its pilot blocks and hands it to the phase loop's
frequency integrator. It correlates each pilot-stripped pilot symbol with the
one before it, sums the products over 2^``freq_blocks_log2`` pilot blocks, and
takes the angle of the sum with a pipelined vectoring CORDIC. The estimator
works at any carrier phase, and its range is abs(df*Ts) up to 0.05 cycles per
symbol.

After this first handoff the estimator goes on measuring one pilot block per
frame for as long as the channel keeps frame lock. While the phase loop is
not settled, each of these re-estimates hands a fraction of the measured
residual to the integrator, so a loop that was left beside the true frequency
by the first estimate's error is moved closer to it at every pilot block
until it locks. A settled loop gets a handoff of zero, first or later, so a
loop that has pulled in is not stepped by one block's noise. The lock
detector judges whether a loop is settled, and for the hierarchical and
nested decision sets the pilots of the block can find it settled as well.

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
the frame sync chapter gives.

The estimator sums the products of pilot positions 1 to 34 of a block. Every
decision is taken by the frame pass at position 36, the first payload symbol,
which reads the finished sum from the union. The block that ended at pilot 35
is found when the ``misses`` field of the pass's track word is 0, because a
found block clears ``misses`` and a missed one increments it. A pass at
position 36 is always frame locked, because frame lock is lost only at a
pilot 35.

The sum (S_i, S_q) read by that pass is weak when abs(S_i) < W and
abs(S_q) < W, and strong otherwise. The threshold W follows the channel's
power target. With k = (``gain_target`` + 8) >>> 4, the target in half octaves
of power rounded to the nearest (formed in 9 bits, so a target of 120 to 127
gives 8), W is

.. code-block:: text

   W = 2^(14 + k/2)                     k even
   W = floor(23170 * 2^((k - 1)/2))     k odd (23170 = round(2^14.5))

so W = 2^14 at a target of 0. A block at the target's symbol energy adds about
1,024 × 2^t per product (t = ``gain_target`` / 32), so a sum that spans one
such block is strong at every target. A block of noise alone stays below W
with a margin of more than three standard deviations.

First handoff. While ``handed_off`` is clear, the pass at position 36 of
block 1 or a later block acts as follows. The pass at position 36 of block 0
takes no decision and writes nothing, because block 0 is not summed.

* It hands off when ``blocks`` is at least B, the block is found, the sum is
  strong, its ``loop_hold`` is clear and the handoff is not deferred for the
  quadrant (below), and it sets ``handed_off``. The value is the estimate, or
  zero when the loop is settled (below).
* Otherwise, when the block is missed or the sum is weak, it restarts the sum.
  It writes the union with both sums zero, so the next block's products start
  from zero, and with its own symbol (I >> 4, Q >> 4) as the previous symbol,
  which position 0 replaces before any use. ``blocks`` counts on.
* Otherwise the sum goes on over the next block. This is the case while
  ``blocks`` is below B, for a found and strong block whose pass has
  ``loop_hold`` set, and for a deferred handoff.

Quadrant deferral. The frame sync resolves a block's rotation at position 32
only once frame lock holds, so the first block that it resolves is block 1,
the block of a first handoff with B = 1. A loop that pulled in before frame
lock sits at one of the four rotations of the QAM symmetry, and in three of
four cases its first trusted block needs a step of 90, 180 or 270 degrees,
which the pass at position 36 of that block applies. Its pilots then do not
read aligned, so they cannot settle it (below). The pass at position 36 of a
channel announced as 16-QAM or 64-QAM with ``hierarchical`` set therefore
defers the first handoff when ``blocks`` equals B and the pass read
``pilots_quadrant`` set: the pass at position 32 of the same block found it
trusted and its pilot sum within 11.25 degrees of a rotation by 90, 180 or
270 degrees (r32 of 7, 8, 15, 16, 23 or 24, frame sync chapter). The sum goes
on over the next block, whose pilots the step has turned back, and its pass
at position 36 makes the first handoff from both blocks, judged as any other.
A handoff is deferred at most once while B stays constant, because
``blocks`` exceeds B after it. A loop that still turns and meets block B near
a quadrant rotation by chance, in three blocks of sixteen at a uniform phase,
takes its first handoff one frame later from two blocks, when block B+1 is
found, strong and clear of ``loop_hold``. Its loop may then pull in during
block B+1's payload at any of the four rotations, which block B+2 resolves,
so the frame sync counts block B+2 of these channels as acquisition (frame
sync chapter, Slips and corrections). With B = 8 a deferred sum spans nine
blocks, which saturates the 22-bit sum from a power target of about 88.

The deferral asks for ``blocks`` equal to B and needs no context bit, so it
does not cover every way in which a pulled-in loop can meet its first
handoff at another rotation. When block B is missed, weak or untrusted, or
its pass at position 32 has ``loop_hold`` set and writes no step, the block
that makes the first handoff has ``blocks`` above B and is not deferred, so
such a loop takes the estimate as in the releases before the deferral.
Raising B within the lock after a deferral can defer the handoff a second
time. A pulled-in loop that slips by a quadrant in a later frame reads its
next block's pilots turned, so that block's re-estimate is not settled on
the pilots and steps the loop by the shifted estimate. A loop that turns by
a whole number of cycles per frame and meets block B at a quadrant rotation
is aligned by that block's step, so block B+1 and every later block can
read aligned and hand off zero. With the deferral this happens in four
blocks of sixteen at a uniform phase of block B, against one in sixteen
without it.

The estimate therefore spans the blocks since block 1 or since the last
restart. With a constant B and every block found and strong, it spans blocks 1
to B. If you lower B within a lock below the blocks already summed, the
handoff comes at the next position 36 that meets the other conditions, and if
you raise it before the handoff the sum goes on to the new block B. A missed
block or a weak sum never hands off, and a handoff always spans at least one
block.

Re-estimates. In every frame of the lock after the one that made the first
handoff, the sum restarts at pilot 0 and spans that frame's block alone. The
pass at position 36 hands off the estimate shifted right by s,

.. code-block:: text

   s = min(3, floor(log2(blocks)))      1 for blocks 2 and 3, 2 for 4 to 7, 3 from 8

when the loop is not settled, the block is found, the sum is strong,
``loop_hold`` is clear and the channel is not blind, and hands off zero
otherwise. A blind channel's lock detector judges with the QPSK thresholds
until its first winner, so neither L nor the settled judgement shows whether
its loop has pulled in, and a blind channel keeps the first handoff alone. The gains 1/2, 1/4 and
1/8 follow the running mean of the blocks measured since lock, so the
integrator's error falls about as the inverse square root of the block count
while the loop stays unsettled. The 1/8 floor keeps a loop that lost its
phase lock within reach of later blocks. A re-estimate never restarts
anything and never changes ``handed_off``.

Settled loop. For the first handoff and for every re-estimate of an
announced channel, the loop is settled when the pass at position 36 read the
phase lock state L set from the lock detector's bank, when the lock detector
finds the word that the pass read settled, whether or not the pass then
writes that word, or when the loop is settled on its pilots (below). A word is
settled when it is quiet (its variance and mean below the entry thresholds, as
the phase detector chapter gives) and either the pass judged it with the
thresholds of a full decision set or its count C of quiet ticks is at least 4.
A blind channel's first handoff is zero under L alone, as its lock detector
judges with the QPSK thresholds until its first winner.

The full sets' entry thresholds rule out every phase error from θ\ :sub:`T`
to the hang-up point, so a quiet word under a full decision shows a loop that
has pulled in. It takes a handoff of zero even while it still waits for the
eight quiet ticks of L, because a 64-QAM loop at 27 dB that has pulled in
loses over a hundred decisions to one block's error. The hierarchical and
nested sets have wide entry thresholds, and a loop that still turns by
several 1e-4 cycle per symbol reads quiet at position 36 of many frames.
Such a loop crosses the hang-up region, where the variance is high, at least
once a quadrant, so it rarely collects four quiet ticks in a row. The word
alone cannot show a hierarchical or nested loop that has pulled in either:
the nested mean's self-noise keeps it near T\ :sub:`mean` at 27 dB, so a
pulled-in nested 64-QAM loop at BL·Ts = 1e-3 often reads a word that is not
quiet, or has fewer than four quiet ticks, at position 36 of every block, and
a step of one block's estimate error (1e-4 to 3.4e-4 cycle per symbol at
27 dB) costs it one to four frames.

Settled on its pilots. A pass at position 36 whose channel is announced
16-QAM or 64-QAM with ``hierarchical`` set (the sets that the lock detector
judges with the hierarchical or nested thresholds while L = 0) also finds the
loop settled when both hold:

* the pass read ``pilots_aligned`` set in the frame bank's pilot fields: the
  pass at position 32 of the same block found the block trusted and its
  coherent pilot sum within 11.25 degrees of the right rotation (r32 of 0 or
  31, so the block needs no phase step, frame sync chapter, Quadrant
  resolution), and
* the estimate of this pass is below 2^-9 cycle per symbol in magnitude,
  that is the angle z of the vectoring CORDIC (a signed 20-bit value in units
  of 2^-20 cycle) lies in -2,047 to 2,047.

The pilots are the one part of a block whose points are known. A loop that
has pulled in holds them within a few degrees of their points: at
BL·Ts = 1e-3 the phase jitter of a pulled-in nested 64-QAM loop at 27 dB or a
hierarchical 16-QAM loop at 20 dB reckons at about half a degree from the
error variances and S-curve slopes of the parameter chapter, and the
coherent sum of 32 pilots adds under one degree at 20 dB. A loop that still
turns meets the pilot block at any phase, and at a uniform phase it would lie
within 11.25 degrees of the right rotation in one block of sixteen, so it
keeps most of its re-estimates. The estimate bound keeps most loops that
turn faster than 2^-9 (about 2e-3) cycle per symbol from being taken as
settled by such a chance alignment, because a zero first handoff would leave
them to the halved re-estimates. It is a cut on a noisy estimate, so a loop
just above it still passes in some blocks. The bound lies 3.9 deviations of
a one-block estimate out at 20 dB (5e-4), where a hierarchical 16-QAM loop
at BL·Ts = 1e-3 that has pulled in loses frames to a one-block step, and
further at the higher Es/N0 of nested 64-QAM (a deviation of about 2.1e-4 at
27 dB) or with more blocks.

A loop that turns by a whole number of cycles per frame (about 6.8e-4 and
1.36e-3 cycle per symbol for one and two, both inside the bound) meets every
pilot block at the phase of the one before, so once the frame sync's step
has aligned it, its pilots read aligned at every block and it keeps only the
re-estimates whose estimate happens to fall outside the bound. Such a loop
still pulls in through its own integrator, but later than with every
re-estimate. Full decision sets, QPSK, 8PSK and blind channels
do not use the pilots, so their handoffs follow the lock detector alone as
before.

The frame sync takes L from the phase detector's sign pair at Y12, the
settled judgement from the phase detector at Y14, and ``pilots_aligned`` and
``pilots_quadrant`` from its own frame bank read at Y8 of the pass at
position 36. The lock
detector's judgement zeroes the value at Y15, and the pilots' judgement,
which needs z, at Y25.

The pass at position 36 judges the word as the last written pass left it.
After a ``loop_hold`` over the end of the payload that word is older than the
hold, so the first handoff that follows a long hold is zero if the loop was
settled before it.

Every handoff, first or later, zero or not, writes the derotator's update
store. The first is applied at position 47 of its frame and a re-estimate at
position 166, after the classification window, as `Apply`_ gives. A settled
loop's integrator already holds the frequency far closer than one block's
estimate, so a zero handoff leaves the channel's output exactly as it would
be without it.

A channel that loses frame lock starts again at its next frame lock with
``handed_off`` clear. The 22-bit sum reaches its limit after about 60 blocks
at unit symbol energy, so only a ``loop_hold`` held that long before the first
handoff distorts the estimate.

Pilot span
----------

The products of positions 1 to 34 are summed, and pilot 35 adds nothing. The
span makes the estimate immune to the I/Q image of the terminal's modulator.
After stripping, the image of pilot p carries the sign (-1)^m(p) of its
quadrant index. Its cross terms with the wanted pilot then add up to a real
number, which does not turn the angle of the sum, only when the first and the
last pilot of the span have quadrant indices of equal parity. m(0) = 0 and
m(34) = 0 meet this, while m(35) = 3 would leave a bias of about
2·abs(ν/μ)/35 radians per symbol, or -5.4e-4 cycles per symbol for an
imbalance of 1 dB and 5 degrees.

Products are formed between pilots of one block only, so the phase step at the
first payload symbol and the loop's motion during the payload do not enter the
sum.

Union word
----------

The estimator's fields of the union word (``union_freq_t``) avoid the bits
that other owners keep through the pilot block.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Content
   * - ``sum_q``
     - 118 to 97
     - S_q, signed
   * - ``previous_q``, ``previous_i``
     - 48 to 37, 36 to 25
     - the previous stripped pilot
   * - ``sum_i``
     - 24 to 3
     - S_i, signed

Every write of the estimator puts back bits 0 to 2, 49 to 96 and 119 as the
pass read them. The verdict's winner and constellation (bits 0 to 2),
``verdict.held`` (bit 119) and the I/Q corrector's field (bits 70 to 96) of an
armed frame therefore survive the pilot writes of its re-estimate, and the pass
at position 32 reads them as the verdict pass left them. Where the corrector's
write-back or its decision pass writes the union on the same pass as the
estimator, the frame sync makes one write of the word as read with both fields
replaced.

The estimator writes the union on the pilots at positions 0 to 34 of every
locked frame, and at position 36 only for a restart. The classifier's window
overwrites the word from position 36 of an armed blind frame, after the pass
at position 36 has read the sum.

Arithmetic
----------

Pilot stripping. For the derotated symbol (I, Q) in Q4.12 at frame position p
(a pilot), the 12-bit values I >> 4 and Q >> 4 (floor) are rotated by
-90*m(p) degrees with the table of the frame sync chapter, a negation
saturating -2048 to 2047. The result z(p) = a + jb lies at the residual phase
plus 45 degrees for every pilot.

Lag-one product. At positions 1 to 34, with the previous stripped pilot
c + jd read from the union, the product z(p) * conj(z(p-1)) is

.. code-block:: text

   k1 = c * (a + b)
   k2 = a * (-d - c)
   k3 = b * (c - d)
   re = k1 - k3          # a*c + b*d
   im = k1 + k2          # b*c - a*d

These are the three multipliers of the unit (12 by 13 bits). The term added to
the sum is ((re + 32) >> 6, (im + 32) >> 6), rounded half up, and each 22-bit
sum saturates at +-(2^21 - 1). A floor would take half an LSB from each term
on average, which turns the sum by about -0.5 / \|z\|\ :sup:`2` radian per
product, and \|z\|\ :sup:`2` falls with the power target. Over 3,000 blocks
at 20 dB Es/N0 with no offset, the mean of the one-block estimate is

.. list-table::
   :header-rows: 1

   * - Target
     - Floor
     - Rounded
   * - 0
     - -8.5e-5
     - -0.7e-5
   * - -64 (-6 dB)
     - -2.9e-4
     - +1.9e-5
   * - -96 (-9 dB)
     - -5.9e-4
     - +3.2e-5
   * - -128 (-12 dB)
     - -1.23e-3
     - +1.7e-5

in cycles per symbol, with a deviation of 5.0e-4 to 5.3e-4 either way
(``python3 dv/model/handoff_study.py --section terms``, whose means have a
standard error of at most 1e-5). Position 0 of block 1, and of every block after the first
handoff, clears the sum. Position 0 of every other block leaves the sum. Each
position 0 stores z(0) as the previous symbol, and positions 1 to 34 store
z(p) and the new sum.

Normalization. The sum (S_i, S_q) read at position 36 is scaled so that its
larger component has its leading one at bit 13. Let m be abs(S_i) OR abs(S_q)
and e the index of its leading one. For e > 13 both components are shifted
right by e - 13 (floor), and for e < 13 left by 13 - e. A sum of zero hands
off zero.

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
units of 2^-20 cycle per symbol. A first handoff carries z * 2^12 in the
32-bit ``freq_t`` and a re-estimate (z >>> s) * 2^12, both in units of 2^-32
cycle per symbol, and either is zero where the handoff rule says so.
``freq_handoff_write_t`` carries the channel and this value, and no apply
count.

Apply
-----

The estimator's write leaves at Y26 of the pass at position 36, and the
derotator rounds it to H as the derotator chapter gives and writes it into its
update store a cycle later. For the first handoff, the frame sync's pass at position 43 of the
frame whose track word has ``handed_off`` set and ``armed`` clear writes the
update slot with the handoff kind and the apply count of position 47. For a
re-estimate, the pass at position 162 of a frame whose track word has
``armed`` set writes it with the apply count of position 166 (see the frame
sync chapter, Frequency handoff apply). The derotator adds H to its frequency
integrator at that symbol. A re-estimate therefore never changes the
frequency while a blind frame's loop coasts through its classification
window (positions 36 to 165).

The store has a second writer, the corrector's increment of position 32, which
the derotator reads at s0 of position 36. The estimator's write comes at Y26
of that same pass, after the read, so the two never overwrite each other at
any spacing of the channel's passes, and nothing else writes the store before
position 47 or 166 reads it. The store word is read at s0 of position 47 at
least 44 cycles after the pass at position 36 entered, and the slot write of
position 43 leaves at least 41 cycles after it.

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
     - three multiplications, restart, handoff cancel and quadrant deferral
   * - Y12
     - post-additions and the shift by 6, lock state L of the pass
   * - Y13
     - saturating accumulation
   * - Y14
     - union write, leading-one search of the sum read
   * - Y15
     - normalization shift, zero value for a zero sum, a cancelled handoff or
       a settled loop (settled judgement of the pass from Y14)
   * - Y16
     - CORDIC pre-rotation
   * - Y17 to Y24
     - CORDIC iterations, two per stage
   * - Y25
     - handoff value and the shift by s, zero for a loop settled on its
       pilots
   * - Y26
     - ``freq_handoff_write_t`` registered

Accuracy
--------

The lag-one estimate over one block has a standard deviation of about 0.0024
cycles per symbol at 10 dB Es/N0, falling to 0.0017, 0.0012 and 0.0008 for 2,
4 and 8 blocks (floating-point simulation of the estimator over 35 products,
which 34 products change by about 3 %). At 20 dB one block gives about 5e-4.
The floating-point study ``dv/model/handoff_study.py`` gives the phase lock of
a 16-QAM loop at BL·Ts = 1e-3 and 20 dB after a one-block handoff, with and
without the re-estimates, and the bias of both pilot spans under an I/Q
image. The 22-bit sum of B = 8 blocks reaches its limit from a power target
of about 94 (+8.8 dB).

Unit test
---------

The testbench in ``dv/unit/freq`` drives the frame sync with 16 channels and
a derotator model that holds a zero phase in all but the last trial, so every
estimate sees the whole offset. Three trials run 48 first handoffs at 10 dB,
with offsets spread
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
30 dB, and the mean of their one-block estimates must stay within four
standard errors of zero and the mean error of the rounded product terms
(1/128 LSB each, because ties round up). A seventh sends noise-free blocks
that sum to W - 1 and to W at power targets of -32, -48, -64 and 32, and
expects a restart, the handoff, a zero re-estimate and a value in blocks 1
to 4.

An eighth trial checks the settled gate in four groups of four channels, each
with a sum that is found, strong and of a non-zero angle at every handoff.
From the block of the first handoff on, the first payload symbol reads the
settled judgement and L of a table. On QPSK channels with B = 1 the first
handoff reads the judgement set and L clear and must be zero, and on QPSK
channels with B = 4 it reads both clear and must carry the reference value,
which is not zero. Their three re-estimates read the judgement clear, then
set, with L clear (in the opposite order for B = 4), and then both set, so
only the re-estimate with both clear may carry a value. The blind channels
stop after the first handoff, which reads the judgement set and L clear with
B = 1 and must carry the reference value, and reads L set with B = 4 and
must be zero. In every trial the first payload symbol's judgement is the one
the trial gives, while pilot 35 and every other frame pass read the opposite
and cycles without a frame pass alternate, so a gate that takes the
judgement of another pass gives a wrong value. Pilot 35 likewise reads the
opposite L except in the sixth trial.

A ninth trial checks the loop settled on its pilots. Before the run the
testbench builds 13 kinds of noise-free block, each for an angle z and a
residual r32 of the pilot sum at position 32: z of 2,044, -2,044, 2,054 and
-2,054 at r32 of 0 and of 31, z within 64 of 600 or -900 at r32 of 0, 31, 1
and 30, and a damaged block near 600 at r32 of 0 whose pilots 2, 6 to 30 are
turned by 90 degrees in alternate directions, so that it is found with 19
matches but untrusted with 16 through pilot 32. The angle is a sum of
+-A(i), which is always even and never lies from 2,045 to 2,049, so a block
of 2,047 or 2,048 cannot be built. 2,044 and 2,054 and their negatives are
the nearest angles on either side that the build finds. Every channel
acquires on an aligned block and then sends the four blocks of its plan with
B = 1 and L and the settled judgement clear, so block 1 makes the first
handoff and blocks 2 to 4 re-estimate. Eleven channels are hierarchical
16-QAM or nested 64-QAM, two run 16-QAM and 64-QAM without the hierarchical
bit, and three set the bit on QPSK, 8PSK and blind. The derotator model takes
off a random phase that turns every block's timing symbols and hands on the
built symbols. Each handoff must come from a block with its kind's angle and
residual, be zero exactly where the plan gives a loop settled on its pilots
or a blind re-estimate, and equal the reference bit for bit. The plan holds
5 first handoffs and 17 re-estimates settled on the pilots, 3 and 7 outside
the bound, 2 and 6 at r32 of 1 or 30, 1 and 3 from the untrusted block, 5
and 12 of the other modes or without the hierarchical bit, and 3 blind
re-estimates, and the run must meet each count.

A tenth trial checks the quadrant deferral with the same build and eight more
kinds: six turned by 90, 180 or 270 degrees to r32 of 8, 7, 16, 15, 24 and 23
at angles within 64 of 600 or -900, and two within 64 of 3,000, outside the
bound, one turned to r32 of 16 and one aligned. Every channel acquires on an
aligned block and sends the six blocks of its plan with L and the settled
judgement clear. Nine hierarchical 16-QAM or nested 64-QAM channels meet a
turned block at block B (six with B = 1, two with B = 2 and one with B = 4),
and their pass at position 36 must defer without a restart. Their first
handoff comes at block B + 1 and must carry the angle of the sum of blocks 1
to B + 1, which the testbench forms from the sums of the built blocks. It is
zero on the five channels whose block B + 1 is aligned with that angle inside
the bound, and carries the estimate on two whose block B + 1 is aligned
outside the bound or lies at r32 of 30, and on two whose block B + 1 is
turned again, which is not deferred because ``blocks`` exceeds B. Five
channels hand off a turned block B without deferral: 16-QAM with B = 1 and
64-QAM with B = 2 without the hierarchical bit, and QPSK, 8PSK and blind with
it. A nested 64-QAM channel turned in block 1 hands off at its B = 2, and a
hierarchical 16-QAM channel hands off at block 1 and is raised to B = 2 in
block 2, whose turned re-estimate must carry its value. Every re-estimate of
the trial is zero exactly where the channel is blind, or is hierarchical or
nested and its own block is aligned with its angle inside the bound. The run
must meet the plan's count of each outcome:

* 9 deferrals,
* 5 zero and 2 non-zero first handoffs one block late from a block that needs
  no step, and 2 from a block turned again,
* 5 first handoffs from a turned block of a channel outside the rule, and 2 at
  block B from a block that needs no step,
* 4 re-estimates of a turned block among 64 re-estimates.

The testbench applies the handoff rule to every locked frame pass with its own
reference of the estimator (``tb_freq_model_pkg``: stripping, products 1 to
34, rounded terms, the weak threshold of the power target, normalization,
CORDIC, the gain shift, the settlement on the pilots and the quadrant
deferral), which also serves the frame classification test. The reference
forms the coherent pilot sum and r32 of the frame sync chapter from the
derotated symbols, and counts a block as trusted when 18 or more of its labels
of pilots 1 to 32 lie within 45 degrees of the pilot's. Every handoff must leave 16 cycles after its pass 36
and equal the reference bit for bit. Each pilot's union write must hold the
reference's sums and previous symbol at bits 3 to 48 and 97 to 118 and put
back every other bit. Pilot 35 and a pass 36 that does not restart write
nothing, except that the classifier's window takes the union from pass 36 of
an armed blind frame, and a restart writes both sums zero. The first handoff's
apply must come from position 43 of its own frame with the apply count of
position 47, each re-estimate's from position 162 of its armed frame with the
count of position 166, and no other handoff apply may appear. The unit is
reset once in mid-traffic, one cycle after a summed pilot, and no lock,
handoff or union write of the estimator may follow within 16 cycles.

The frame classification test (``dv/unit/frame_class``) checks the handoffs of
14 blind and announced carriers against the same reference, bit for bit, and
takes a block as trusted when each of its pilots came. None of its carriers
sets the hierarchical bit, so the pilots never settle or defer its loops. It gives B
lowered from 8 to 1 and raised from 1 to 8 in block 3, ``loop_hold`` over
block 1, and a carrier with B = 2 that misses block 2 and must hand off at
position 36 of block 3. L is bit 0 of the pass's symbol count. Before the
first handoff the first payload symbol reads the settled judgement set on the
announced carriers and on even blind carriers, and clear on odd blind
carriers. After it the judgement is bit 2 of its count, which turns with every
frame because a frame is 4 modulo 64 symbols, so re-estimates alternate. Every
other pass reads the opposite of its frame's first payload symbol. The test
fails unless first handoffs and re-estimates whose sums would hand off each
occur with L clear and the judgement clear and with L clear and the judgement
set, counting the re-estimates of the three announced carriers alone. It also
fails unless a blind first handoff with L clear and the judgement set carries
the reference's non-zero value and an announced one is zero. Every re-estimate
of a blind carrier must be zero, including one with L and the judgement clear
whose sum would hand off, which the test requires, and the frame test checks
the same on its blind carriers. Its applies follow the rule above, and at
least 28 of them must come from position 162.
