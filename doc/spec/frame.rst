Frame sync
==========

The frame sync (``jd_frame_sync``) finds each carrier's pilot blocks, counts
the channel's symbols through the frame, resolves the carrier rotation from
the pilots and reports slips and false-lock corrections. It also hosts the frequency estimator
(``jd_freq_est``, see the frequency acquisition chapter), the classifier and
the adaptation of the I/Q imbalance corrector (``jd_frame_sync_iq``), because
they use the shared context union and a bank has one owner.

Every frame is a block of 36 QPSK pilot symbols followed by 1,440 payload
symbols, 1,476 symbols in all. Frame positions 0 to 35 are pilots and position
36 is the first payload symbol. The frame counter counts strobes, so it follows
the timing NCO through skips and stuffs.

Pilot sequence
--------------

A QPSK label is b1*2 + b0, where b0 is 1 when I < 0 and b1 is 1 when Q < 0. The
point of label l lies at 45 + 90*m(l) degrees with the quadrant index
m = (0, 1, 3, 2) for l = (0, 1, 2, 3). The pilot labels, first pilot first, are
held in ``jd_pkg::PILOT_LABELS``:

.. code-block:: text

   0 3 0 2 3 0 3 1 3 0 0 0 3 1 3 3 1 2 3 0 3 3 0 1 3 1 1 0 1 0 1 1 3 2 0 2

Their quadrant indices m(k) and the 35 differential labels
D(k) = (m(k+1) - m(k)) mod 4 are:

.. code-block:: text

   m  0 2 0 3 2 0 2 1 2 0 0 0 2 1 2 2 1 2 2 0 2 2 0 1 2 1 1 0 1 0 1 1 2 3 0 3
   D   2 2 3 3 2 2 3 1 2 0 0 2 3 1 0 3 2 3 2 2 0 2 1 1 3 0 3 1 3 1 0 1 1 1 3

The sequence was found by ``scripts/jd_pilot_search.py`` (seed 1476). With
d(k) = j^D(k), its largest aperiodic autocorrelation sidelobe
max over s = 1..34 of abs(sum d(k+s) conj(d(k))) is 3.61 against a peak of 35.
A shifted copy matches D in at most 10 of 35 differential labels, and no
differential value occurs more than 10 times, so a constant payload never
reaches the detection threshold.

Interface
---------

The unit takes the timing recovery's pass at stage Y0, in the same cycle as
the derotator, the derotator's output at Y10 and the phase detector's sign
pair at Y12. Stage sN of this unit is cycle YN of the symbol section.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``timing_frame_pass_s0``
     - in
     - ``symbol_pass_t`` at Y0
   * - ``derotator_frame_pass_s10``
     - in
     - ``rotated_pass_t`` of the same pass at Y10
   * - ``detector_frame_iq_s12``
     - in
     - ``iq_signs_t`` of the same pass at Y12: the decision-error sign pair
       and the lock state that the pass read
   * - ``detector_frame_settled_s14``
     - in
     - the lock detector's settled judgement of the word that the same pass
       read (quiet, and judged with a full decision set or after at least
       four quiet ticks), at Y14
   * - ``ingress_ctx_clear``
     - in
     - channel clear after a restart
   * - ``frame_symbol_flags_s10``
     - out
     - ``frame_flags_t`` of the pass at Y10
   * - ``frame_ingress_commit_s10``
     - out
     - ``commit_request_t`` at Y10
   * - ``frame_timing_hold_s10``
     - out
     - ``timing_hold_write_t`` to the timing recovery's hold pair at Y10
   * - ``frame_derotator_update_s13``
     - out
     - ``update_write_t`` to the derotator's update slot at Y13: a phase
       step, the apply of the frequency handoff or a coefficient increment
   * - ``freq_derotator_handoff_s26``
     - out
     - ``freq_handoff_write_t`` to the derotator's update store at Y26
   * - ``frame_regs_status_s14``
     - out
     - ``frame_status_t`` at Y14
   * - ``frame_regs_class_event_s14``
     - out
     - ``class_event_t`` of a classifier verdict at Y14

Only passes with ``valid`` and ``strobe`` set and ``drain`` clear are frame
passes. Every other pass reads and writes no context, produces no update
write, handoff or commit, and carries an all-zero ``frame_flags_t``. Frame
passes of one channel must be at least four cycles apart, and the phase
detector must deliver a valid sign pair with the channel of every frame pass.

Context
-------

The unit owns two banks. The frame bank (``frame_ctx_t``) holds the track
fields and the pilot fields of the tables below in one word. It is read at Y8
and written at Y13 by every frame pass, and a pass that neither adds to the
pilot sum nor resolves the rotation writes the pilot fields back as it read
them. The union bank is read at Y9 and written at Y14. After reset or a clear both
banks return their clear word, all zeros, which is the search state.

.. list-table:: Track fields (``frame_track_ctx_t``)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``position``
     - 11
     - frame position of this pass when locked, search fill count when not
   * - ``locked``
     - 1
     - frame lock
   * - ``misses``
     - 3
     - missed pilot blocks in a row
   * - ``blocks``
     - 4
     - pilot blocks since lock, saturating at 15
   * - ``match_count``
     - 6
     - differential matches in the current pilot block
   * - ``angle``
     - 8
     - symbol angle of the previous frame pass
   * - ``handed_off``
     - 1
     - the frequency handoff of this lock has been made
   * - ``armed``
     - 1
     - the current frame started after the handoff, so a blind frame is
       classified
   * - ``class_constellation``
     - 2
     - constellation kept for the classifier flags
   * - ``class_known``
     - 1
     - ``class_constellation`` is a winner or an announced constellation

.. list-table:: Pilot fields (``frame_pilot_ctx_t``)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``coherent.sum.sum_i``, ``coherent.sum.sum_q``
     - 14 each
     - coherent pilot sum, signed, at positions 0 to 32
   * - ``coherent.spoil.iq_spoiled``
     - 1 of 28
     - the corrector's spoil flag, in the low bit of the sum from position 33
       to 164
   * - ``coherent.spoil.pilots_quadrant``
     - 1 of 28
     - the block was trusted and its pilot sum lay within 11.25 degrees of
       a rotation by 90, 180 or 270 degrees, in bit 2 of the sum from
       position 32 to the next frame start, for the frequency estimator
   * - ``coherent.spoil.pilots_aligned``
     - 1 of 28
     - the block was trusted and its pilot sum lay within 11.25 degrees of
       the right rotation, in bit 1 of the sum from position 32 to the next
       frame start, for the frequency estimator
   * - ``rotation``
     - 3
     - rotation resolved at the last pilot block, in report units
   * - ``slipped``
     - 1
     - the last pilot block found a slip, whose size is ``rotation``
   * - ``octant_symmetry``
     - 1
     - the frame's constellation has 45-degree symmetry (8PSK), stored at
       position 0
   * - ``octant_unit``
     - 1
     - the frame's report unit is 45 degrees (8PSK and blind modes), stored
       at position 0

The frame sync uses all 72 of its bits per channel (38 track and 34 pilot
bits). The slip is kept as one bit, because a slip always equals the
``rotation`` of its own block. The pilot sum is loaded at position 0 and
read for the last time at position 32, so its 28 bits are free until the
next frame start. The packed union ``pilot_coherent_t`` gives them a second
view, in which the pass at position 32 leaves ``pilots_aligned`` and
``pilots_quadrant`` for the frequency estimator's pass at position 36, the
corrector keeps ``iq_spoiled`` from position 33 to 163, and every other
field keeps its bits. None of the three flags adds a context bit. ``armed`` and the two class fields belong to the
classifier and follow the rules of the constellation classifier chapter. The 120-bit union holds the
differential window (``union_window_t``, 70 bits used) while the channel is
not frame locked. From frame lock until the frequency handoff it holds the
lag-one fields of the frequency estimator (``union_freq_t``). From the first
frame that starts after the handoff (``armed``) it holds the classifier's sums
and verdict (``union_classifier_t``), and the window no longer writes it. The
estimator still writes its fields on the pilots of every locked frame for its
re-estimates, and puts back the verdict bits and the corrector's field, as the
frequency acquisition chapter gives. Bits 70 to 96 of the estimator's word and
of the verdict word hold the corrector's field (``union_iq_t``), as
`Corrector adaptation`_ gives.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - Y0
     - pass enters, angle pre-rotation
   * - Y1 to Y4
     - symbol angle, two CORDIC iterations per stage
   * - Y8
     - frame bank read
   * - Y9
     - differential label and match, next position, flags, union read,
       magnitudes of the pilot sum
   * - Y10
     - flags and commit request out, match count, miss count and loss of
       lock, window shift and compare, pilot term added, tangent products
   * - Y11
     - partial window counts, sector compares
   * - Y12
     - window count and threshold, sector and rotation step, sign pair in,
       corrector failure and decision
   * - Y13
     - lock decision, update write, frame bank write with the spoil flag
   * - Y14
     - union write with the corrector's field, status

The flags and the commit request of a pass leave at Y10, its update write at
Y13, its status at Y14 and a frequency handoff at Y26, whatever the spacing of
the channel's passes.

Symbol angle
------------

The angle of the timing recovery's symbol of the pass (I, Q in Q4.12, before
the derotator) is found by the vectoring CORDIC of the frequency acquisition
chapter with six iterations, and its 20-bit result is truncated to the upper
8 bits (units of 1/256 cycle). The differential label of the pass is

.. code-block:: text

   delta = (angle - previous angle) mod 256
   q     = ((delta + 32) mod 256) >> 6

where the previous angle is the ``angle`` track field. Every frame
pass stores its own angle, in every state.

Acquisition
-----------

While the channel is not locked, every frame pass shifts q into the 35-entry
window, the oldest entry leaving. With the window held as
``logic [34:0][1:0]``, the pass writes ``window' = {q, window[34:1]}``, so
``window'[34]`` is the newest label. The match count is the number of k in
0..34 with ``window'[k] == D(k)``. The search fill count f (the ``position``
field) is the number of frame passes since the search began, saturating at 35.
A union word that is not valid reads as zero. After a loss of lock the union
still holds the frequency estimator's fields, and the fill count keeps them
from being taken as labels.

A pass detects the pilot block when f is 35 before the pass and the match
count is at least ``FRAME_DETECT_THRESHOLD`` (24). The pass is then taken as
pilot 35. It keeps its own all-zero flags, and the track fields are written with
position 36, ``locked`` 1, its own ``angle``, the ``class_constellation`` and
``class_known`` that it read, and every other field 0. A pass that does not
detect writes f + 1 (saturating at 35). The transition from
lock to search writes f = 0.

At 10 dB Es/N0 and an offset of 0.05 cycles per symbol the pilot block gives
on average 32 matches, and random data exceeds the threshold at one position
with a probability of 7e-8.

Tracking and flywheel
---------------------

A locked pass at position p writes position (p + 1) mod 1476. At position 0 it
clears ``match_count``, increments ``blocks`` (saturating at 15) and writes
``armed`` equal to the ``handed_off`` that it read. At
positions 1 to 35 it adds 1 to ``match_count`` when q equals D(p - 1).

At position 35 the total including that pass is compared with
``FRAME_CONFIRM_THRESHOLD`` (18). A block at or above it is found and clears
``misses``. A block below it is missed and increments ``misses``, and when
the new count reaches ``configuration.frame_miss_limit`` (a limit of 0 acts
as 1) the channel drops frame lock and returns to search with f = 0. The pass
that drops lock still carries the locked flags of position 35. A missed block
leaves ``blocks`` as it counted, and restarts the frequency sum before the
handoff as the frequency acquisition chapter gives.

Frame flags
-----------

For a locked frame pass at position p, ``frame_flags_t`` holds:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``frame_lock``
     - 1
   * - ``frame_start``
     - p = 0
   * - ``pilot``
     - p < 36
   * - ``first_payload``
     - p = 36
   * - ``pilot_label``
     - ``PILOT_LABELS[p]`` when p < 36, else 0
   * - ``frame_position``
     - p
   * - ``slip``
     - ``rotation`` when p = 36, ``slipped`` is set and ``blocks`` is not 0,
       else 0

The fields ``class_window``, ``coast``, ``class_applied`` and
``class_constellation`` of a locked pass are set by the rules of the
constellation classifier chapter. An
unlocked frame pass carries all zeros. The ``blocks`` condition keeps a slip
stored before a loss of lock from appearing on the first payload symbol after
the next lock.

The slip of a frame f can only be seen at the pilot block of frame f+1, so it
is reported on the first payload symbol of frame f+1. That symbol reaches the
hold buffer's input 36 symbols after the frame-start symbol of frame f+1 and
long before that symbol leaves the buffer, so the output section can place the
slip on the frame-start beat of frame f+1.

Quadrant resolution
-------------------

Locked frame passes at positions 0 to 31 (``PILOT_RESOLVE_LENGTH``, which is
36 - ``STEP_LEAD_SYMBOLS``) add the pilot-stripped derotated symbol to the
coherent pilot sum. The derotated symbol (I, Q) is shifted right by 6 with
floor (10-bit result) and rotated by -90*m(p) degrees:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - m(p)
     - I term
     - Q term
   * - 0
     - I
     - Q
   * - 1
     - Q
     - -I
   * - 2
     - -I
     - -Q
   * - 3
     - -Q
     - I

A negation saturates (-512 becomes 511). Position 0 loads the sum with the
term, positions 1 to 31 add it, and each 14-bit sum saturates at +-8191. The
result points at the residual rotation plus 45 degrees.

The pass at position 0 also stores ``octant_symmetry``, set when its own
``class_constellation`` flag is 8PSK, and ``octant_unit``, set when its
``configuration.constellation_mode`` is 8PSK or blind. A commit applies no
earlier than 32 samples after the frame-start symbol (about pilot 16 at two
samples per symbol), so these bits keep the configuration that the previous
frame was demapped with, while the pass at position 32 may already carry a
new one.

The locked pass at position 32 resolves the rotation only from a trusted
block, one whose matches of positions 1 to 32 (``match_count`` as the pass
read it plus its own label) reach ``FRAME_CONFIRM_THRESHOLD`` (18). Every
other pass at position 32 acts as with a zero step: it writes no phase step,
reports no slip and no correction, writes ``rotation`` = 0 and clears
``slipped``. A block that the flywheel misses has fewer than 18 matches in
35, so it can never step the phase. A turn that an untrusted block leaves
alone is resolved and reported at the next trusted block, one frame late.
The rules below describe a trusted block.

The pass reads the finished sum and finds its sector s32
in units of 11.25 degrees with ax = abs(sum_i) and ay = abs(sum_q):

.. code-block:: text

   c = (51, 106, 171)       # tan(11.25), tan(22.5), tan(33.75) times 256
   if ay <= ax: s8 = count of c with 256*ay >= c*ax
   else:        s8 = 7 - count of c with 256*ax >= c*ay
   s32 = s8          if sum_i >= 0 and sum_q >= 0
         15 - s8     if sum_i <  0 and sum_q >= 0
         16 + s8     if sum_i <  0 and sum_q <  0
         31 - s8     if sum_i >= 0 and sum_q <  0
   r32 = (s32 - 4) mod 32

The pass writes ``pilots_aligned`` (bit 1 of the coherent field) set when r32
is 0 or 31, so the sum lies within 11.25 degrees of the right rotation, and
clear otherwise. It writes ``pilots_quadrant`` (bit 2) set when r32 is 7, 8,
15, 16, 23 or 24, so the sum lies within 11.25 degrees of a rotation by 90,
180 or 270 degrees, and clear otherwise. Every other locked pass at position
32 (an untrusted block) writes both clear, and every pass from position 33
to the next frame start keeps them, so the pass at position 36 reads the
judgement of its own block's pilots. They do not depend on the mode, and only the frequency estimator
reads them (frequency acquisition chapter, Quadrant deferral and Settled on
its pilots). In the 16-QAM and 64-QAM modes, which are the only ones that
use them, a trusted block sets ``pilots_aligned`` exactly when the step k
below is zero and ``pilots_quadrant`` exactly when k is 4, 8 or 12.

The rotation step k, in units of 22.5 degrees (0 to 15), is r32 rounded to
the resolution of the ``configuration.constellation_mode`` of the pass at
position 32:

.. list-table::
   :header-rows: 1
   :widths: 34 14 34 18

   * - Mode
     - Resolution
     - Step k
     - Report unit (``octant_unit``)
   * - QPSK and unused codes
     - 90 degrees
     - 4 * (((r32 + 4) >> 3) mod 4)
     - 90 degrees
   * - 8PSK
     - 45 degrees
     - 2 * (((r32 + 2) >> 2) mod 8)
     - 45 degrees
   * - 16-QAM, 64-QAM
     - 22.5 degrees
     - ((r32 + 1) >> 1) mod 16
     - 90 degrees
   * - blind
     - 22.5 degrees
     - ((r32 + 1) >> 1) mod 16
     - 45 degrees

The 16-QAM and 64-QAM modes resolve at 22.5 degrees so that a loop left at a
false lock point of the full decision can be pulled back. A correction leaves
a residual of at most 11.25 degrees plus the error of the pilot sum, which
lies inside the 16.88-degree first discontinuity of the 16-QAM S-curve. The
first discontinuity of the full 64-QAM decision lies closer to zero, so there
the return depends on where the false lock point lies. QPSK and 8PSK
decisions have no stable point off their
symmetry grid, and they keep the coarse resolution to avoid steps caused by
noise on the pilot sum at low Es/N0. The blind mode resolves at 22.5 degrees
because the QPSK decision of a blind channel can hold an 8PSK carrier 22.5
degrees off.

The pass stores the step in report units in ``rotation``. The report unit is
the one stored at position 0, so it follows the table above only when the
mode did not change within the pilot block. With R = 1 when ``octant_unit``
is set (45 degrees) and R = 2 otherwise (90 degrees), and n = 1 when k is 9
or more (a negative step, -7 to -1) and 0 otherwise,

.. code-block:: text

   rotation = ((k + 2^(R-1) - n) >> R) mod 2^(4-R)

This rounds the step, taken as a signed value in -7..8, to the nearest report
unit with a tie away from zero. It is exact for every step that is a multiple
of the report unit.

After a held payload the written step is finer than k, as given under
`Fine step after a held payload`_. Otherwise the written step is j = 2k, in
units of 11.25 degrees. When j is not zero and ``loop_hold`` is clear, the
pass writes ``update_write_t`` with its channel, the kind
``UPDATE_PHASE_STEP``, j in payload bits 4 to 0 (the other bits and
``increment_q`` zero), and ``apply_count = symbol_count +
UPDATE_LEAD_SYMBOLS``, which is the first payload symbol. The derotator adds
j * 2^19 to its 24-bit phase accumulator, and its output is its input times
exp(-j*phase), so the payload enters the loop at the pilot-resolved phase. A step of zero is not written. The write leaves at Y13.
The first payload symbol reaches the derotator's slot read (its stage s0) at
least 16 cycles after pilot 32 entered, so the write is three cycles early at
the minimum spacing.

Fine step after a held payload
------------------------------

A frame that follows a held payload (see the constellation classifier
chapter) starts with a phase error of a few degrees, because the loop coasted
on its frequency integrator through the previous payload. The rounding to
22.5 degrees would leave up to 11.25 degrees of it in the next window. The pass
at position 32 therefore writes the whole residual at 11.25 degrees when its
``configuration.constellation_mode`` is blind and the union word it read
(at Y9) has ``verdict.held`` set. It finds the sector c32 of the pilot sum
rounded to the nearest 11.25 degrees, with the boundaries midway between those
of s32:

.. code-block:: text

   d = (25, 78, 137, 210)   # tan(5.625), tan(16.875), tan(28.125), tan(39.375) times 256
   if ay <= ax: c8 = count of d with 256*ay >= d*ax
   else:        c8 = 8 - count of d with 256*ax >= d*ay
   c32 = c8          if sum_i >= 0 and sum_q >= 0
         16 - c8     if sum_i <  0 and sum_q >= 0
         16 + c8     if sum_i <  0 and sum_q <  0
         32 - c8     if sum_i >= 0 and sum_q <  0
   j = (c32 - 4) mod 32

The residual after the step is then at most 5.6 degrees plus the error of the
pilot sum (about 2.3 degrees rms at 10 dB Es/N0).

The coast leaves a drift of a few degrees on top of any slip, so the block is
judged from j rather than from k. With u = 2S the symmetry step in 11.25-degree
units (8 for ``octant_symmetry`` clear, 4 when set), q the multiple of u
nearest to j (q = u * ((j + u/2) div u) mod 32) and e = j - q taken in -u/2 to
u/2 - 1, the pass replaces k by

.. code-block:: text

   kh = q / 2                       if -1 <= e <= 1   (a slip of q, or none when q = 0)
   kh = ((j + 1) >> 1) mod 16       otherwise         (a correction)

and finds ``rotation``, ``slipped`` and the slip and correction events from kh
by the rules of `Slips and corrections`_. A drift of up to 11.25 degrees
therefore never turns a slip into a correction, or a block without a slip into
one. A channel in a held frame always has ``class_known`` set, so the
unidentified rule never applies there. A blind channel at 10 dB would take a
spurious 11.25-degree step at about one pilot block in 80 with this
resolution, so it applies only after a held payload.

The word read at position 32 carries the verdict of the previous frame when
that frame was classified, because from the store pass until position 36 only
the corrector's write-backs and the estimator's pilot writes write the union,
and both put the verdict bits back as they read them. The first classified
frame after a lock reads the bits that the differential window left, and a
frame after one in an announced or unused mode reads the word cleared at the
previous frame's position 164, and bit 119 is 0 in both. Every whole-word
union write sets the bits that its layout leaves unused to zero, except the
verdict word and the cleared word, which carry the corrector's field, and the
estimator's word, which puts back every bit outside its own fields.

Timing hold
-----------

The timing recovery coasts over the classification window of every classified
blind frame and over the rest of a held payload, in the same way as the phase
loop. The Gardner error of a symbol is computed before the frame sync has seen
that symbol, so each frame pass decides for the symbol two later. Every frame
pass writes ``timing_hold_write_t`` at Y10 with its channel, bit 0 of its
``symbol_count`` and the hold h of frame position x = p + 2:

.. code-block:: text

   classified = locked and armed and mode is blind     (as the pass read them)
   h = classified and (36 <= x <= 166 or (167 <= x <= 1475 and verdict.held))

The union word of the pass supplies ``verdict.held``, which is the frame's own
verdict for every pass from position 165 on. The pass at position 164 decides
position 166 before its own verdict is known, so the timing coasts one symbol
longer than the phase loop in every classified frame. A pass that is not a
frame pass writes nothing, and an unlocked frame pass writes h = 0. A frame
pass that loses frame lock at pilot 35 still read ``locked``, so after pass 34
it also holds symbol 37, and both symbols 36 and 37 of the search that
follows get E = 0. The timing
recovery chapter gives how the hold pair applies h.

Slips and corrections
---------------------

Let B = 2^``configuration.freq_blocks_log2``. With a constant B and no missed
block the frequency handoff happens in block B after lock, so the rotations
resolved in blocks 1 to B+1 are acquisition. A channel announced as 16-QAM
or 64-QAM with ``hierarchical`` set can defer its first handoff to block B+1
(frequency acquisition chapter, Quadrant deferral), so for it blocks 1 to
B+2 are acquisition. Let A be B+1, or B+2 for such a channel, taken from the
``configuration`` of the pass at position 32. The rotations resolved in
blocks 1 to A are corrected and reported as neither a slip nor a
correction. The comparison takes the B of the pass, so a change of B within
a lock moves the first block whose step is reported. A slip of such a
channel in block B+2 is therefore corrected but not reported, whether or not
its handoff was deferred, because no context bit records the deferral.

From block A+1 on (``blocks`` > A), a step k that is not zero is
classified against the symmetry step S stored in ``octant_symmetry`` by the
pass at position 0 of the same pilot block, unless the channel has never
identified its constellation (see below). That pass took it from its own
``class_constellation`` flag, which is the announced constellation for modes
1 to 4, the ``class_constellation`` track field for a blind channel, and QPSK
for unused codes:

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Constellation at position 0
     - ``octant_symmetry``
     - S (22.5 degrees)
   * - QPSK, 16-QAM, 64-QAM
     - 0
     - 4 (90 degrees)
   * - 8PSK
     - 1
     - 2 (45 degrees)

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Step
     - ``slipped``
     - Status ``slip``
     - Status ``correction``
   * - k = 0
     - 0
     - 0
     - 0
   * - k ≠ 0, blind with ``class_known`` 0
     - 0
     - 0
     - 1
   * - other k mod S = 0
     - 1
     - 1
     - 0
   * - other k mod S ≠ 0
     - 0
     - 0
     - 1

A step that is a multiple of the symmetry angle is a slip, because the
payload of the frame was demapped with a symmetric copy of the constellation.
Any other step is a false-lock correction. At most one of the two is reported
per pilot block, and both are corrected at the first payload symbol like any
other step. A pass with ``loop_hold`` set classifies and reports its step as
usual but writes no step, so the same step is found again at the next pilot
block.

For a blind channel the track field holds the latest winner, which is the
constellation that the frame before the pilot block was demapped with from
position 166 on. An ambiguous verdict keeps the field, so the symmetry of the
kept constellation applies. A commit from an announced mode to blind leaves
the announced constellation in the field, and ``class_known`` set, until the
first winner.

A restart clears the frame bank, so a blind channel has no known
constellation until its first winner after it and tracks with the QPSK
decision. Its payload was then demapped without an identified constellation,
and no symmetry applies. The pass at position 32 therefore takes the
``class_known`` bit of its own track fields, and when its
``configuration.constellation_mode`` is blind and that bit is 0, a step k
that is not zero from block A+1 on is a correction and never a slip, whatever
``octant_symmetry`` holds. The ``rotation`` field is written as usual, in
45-degree units, and ``slipped`` is 0. The bit reads the same at
positions 0 and 32 of a blind pass, because it is set only by a winning
verdict at position 164 or by a pass with an announced mode, and it is
cleared only by a restart, which also drops frame lock. No stored bit is
needed for it.

A commit from such a channel to an announced mode that applies within the
pilot block makes the pass at position 32 announced, so the rule above does
not apply. That pass resolves with the new mode and classifies against the
``octant_symmetry`` of position 0, which holds QPSK.

Because the resolution comes from the pass at position 32 and the symmetry
and report unit from the pass at position 0, a commit that applies within
the pilot block is resolved with the new mode and classified with the old
one. A commit from 8PSK to 16-QAM resolves a 45-degree slip as k = 2, which
is a multiple of the stored S = 2 and is reported as a slip of 1 in
45-degree units. A commit from 16-QAM to 8PSK resolves a loop held at the
30-degree false point of 16-QAM as k = 2, which is not a multiple of the
stored S = 4 and is a correction. Every slip is therefore a whole number of
report units.
Without such a commit, the announced QPSK and 8PSK modes resolve only
multiples of their symmetry step, so they report no corrections.

Frequency handoff apply
-----------------------

The estimator writes the handoff value H into the derotator's update store at
Y26 of the pass at position 36 that makes the first handoff or a re-estimate,
and the frame sync tells the derotator when to add it. H is zero where the
frequency acquisition chapter says so (a settled loop, a missed block, a weak
sum, ``loop_hold``), and the apply is written all the same. Each write below
is ``update_write_t`` with the kind ``UPDATE_HANDOFF``, payload and
``increment_q`` zero, and ``apply_count = symbol_count +
UPDATE_LEAD_SYMBOLS``, made by a locked pass whatever its ``loop_hold`` is,
because the derotator consumes a due update whatever ``loop_hold`` is.

* The pass at position ``HANDOFF_APPLY_WRITER`` (43) whose track word has
  ``handed_off`` set and ``armed`` clear writes the first handoff's apply
  for position 47, the symbol of release 1.0. Only the frame whose pass at
  position 36 made the first handoff meets that condition, because that pass
  sets ``handed_off`` and the next frame start sets ``armed``.
* The pass at position ``REESTIMATE_APPLY_WRITER`` (162) whose track word has
  ``armed`` set writes a re-estimate's apply for position 166, the first
  symbol after the classification window. Every armed frame's pass at
  position 36 made a re-estimate, because ``armed`` is set only after the
  first handoff.

Frame lock is lost only at a pilot 35, so the passes from 36 to 166 are
consecutive frame passes, and every frame pass carries the symbol count that
follows the previous one (see the timing recovery chapter). The apply count
of pass 43 is therefore that of position 47 and the apply count of pass 162
that of position 166, and the 3-bit count of the slot matches only there.
The write of pass 43 leaves at Y13, at least 41 cycles after pass 36 entered,
so it follows the store write of Y26 and precedes the slot read of pass 47 by
at least three cycles, and the write of pass 162 comes much later still.

No other update of the channel is pending then. The slot takes one update per
channel, and its only other writes come from position 32. The step or
increment of position 32 is due at position 36, and the derotator consumes it
at s0 of that pass, seven passes before pass 43 writes. The next write of the
slot comes from position 32 of the next frame, long after position 166. The
store holds H from Y26 of pass 36 until pass 47 or 166 reads it. Its only
other writer is the increment of position 32, which the derotator reads at s0
of pass 36, before that pass's Y26, so neither value overwrites the other at
any spacing of the channel's passes.

Corrector adaptation
--------------------

``jd_frame_sync_iq`` adapts the I/Q imbalance corrector's coefficient by the
rules of the I/Q imbalance corrector chapter (Adaptation). It takes the pass's
configuration and track word at Y9, the union word and the pilot match count
at Y10, and the sign pair, the lock state and the resolved step at Y12, when
the failure of the pass is complete. Only locked frame passes act, so an
unlocked pass writes neither the field nor the spoil flag.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Position
     - Writes of a locked pass
   * - 32
     - a write-back with ``live`` = 0 when the pass read ``live`` set, and the
       increment when the decision holds
   * - 33 to 163
     - the spoil flag, with the frame bank at Y13
   * - 164, armed
     - the field, with ``live`` = not ``iq_spoiled`` and not failing and both
       sums zero, into the verdict word of a blind frame or the cleared word
       of any other mode
   * - 165 to 1475, 0 to 31
     - a write-back when the pass read ``live`` set

A write-back is a union write of its own at Y14, a fifth owner beside the
window, the estimator, the classifier and the clear. It rebuilds the word
from the verdict bits that the pass read (``held``, ``winner`` and
``constellation``) and the updated field, and writes zero elsewhere. This
puts back the whole word as the pass read it, because every word that holds
``live`` set has the verdict layout outside the pilots. The verdict pass and
the clear at 164 write that layout, and the write-backs keep it. The checker
asserts it on every write-back that the estimator does not join.

On the pilots of a locked frame the estimator writes the union too, and at
positions 0 to 32 of an armed frame its write and the corrector's can fall on
one pass. The frame sync then makes one union write of the word as the pass
read it, with the estimator's fields from the estimator and the corrector's
field from the corrector. A pilot write of the estimator alone takes the
field as the pass read it.

When the decision of position 32 holds, the pass writes ``update_write_t``
with the kind ``UPDATE_INCREMENT``, inc\ :sub:`I` as the payload,
inc\ :sub:`Q` in ``increment_q`` and ``apply_count = symbol_count +
UPDATE_LEAD_SYMBOLS``. The decision takes the step that the pilot sum
resolves and requires it to be zero. It also requires the block found through
position 32, which is the same test as the trusted block of the resolution, so
one pass never writes both a step and an increment.

Commit request
--------------

A frame pass whose ``commit_pending`` is set emits ``commit_request_t`` at
Y10 if it has no frame lock or is a locked pass at position 0. The request
holds its channel and ``apply_count = sample_count + COMMIT_LEAD_SAMPLES``
(mod 64). The frame lock is the one of the pass's own flags, read from the
frame bank, and the ingress takes only the first request of each commit.

Status
------

Every frame pass emits ``frame_status_t`` at Y14:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``frame_lock``
     - frame lock after the pass
   * - ``rotation``
     - ``rotation`` after the pass
   * - ``lock_acquired``
     - the pass detected the pilot block
   * - ``lock_lost``
     - the pass dropped frame lock
   * - ``slip``
     - the pass found a slip
   * - ``correction``
     - the pass found a false-lock correction

Checks
------

The top level connects the unit as follows. The Y0 port takes the same
``symbol_pass_t`` as the derotator, and the Y10 port takes the derotator's
``derotator_symbol_pass_s10``, and the Y12 port takes the phase detector's
sign pair. The flags go to the phase detector, the SNR unit
and the output section, the update write and the handoff go to the
derotator's ``frame_derotator_update`` and ``freq_derotator_handoff`` ports,
the commit request goes to the ingress, the timing hold goes to the timing
recovery's ``frame_timing_hold`` port and the status goes to the registers.

``jd_frame_sync_checker`` is bound to the unit. It asserts that:

* the Y10 pass matches the Y0 pass that entered ten cycles earlier, frame
  passes of one channel are at least four cycles apart, and every frame pass
  has a sign pair of its channel at Y12,
* the flags follow the table above, and a commit request comes only with a
  frame start,
* handoffs come only from the pass at position 36 of a locked channel, a
  handoff that is not zero only where its block is found and its sum read is
  strong, and every update write from a locked pass of its channel with the
  apply count given above,
* ``handed_off`` is set only by a pass whose handoff leaves 13 cycles after
  its write at Y13,
* ``blocks`` never falls within a lock, and a pass at position 36 before the
  first handoff whose block is missed or whose sum is weak writes the union's
  sum as zero. The checker forms the weak test itself from the union word that
  the pass read and the pass's ``gain_target``,
* a pass at position 32 whose matches of positions 1 to 32 are below
  ``FRAME_CONFIRM_THRESHOLD`` writes no step, writes ``rotation`` 0 and
  ``slipped`` 0, and its status carries neither ``slip`` nor ``correction``.
  The checker counts the matches from the track word that the pass read and
  its own label,
* at most one update is written per pass, a step only from position 32, an
  increment only from position 32 with a zero resolved step and within
  ±127, and a handoff apply only from position 43 of a channel whose
  ``handed_off`` is set and ``armed`` clear or from position 162 of a
  channel whose ``armed`` is set,
* at most one member of the union is written per pass, except the estimator's
  pilot write and the corrector's write-back or decision, which make one
  merged write,
* a field write never sets ``live`` on a failing pass, and a failing decision
  writes no increment (``a_iq_drop_on_fail``, the ``iq_drop_on_fail`` of the
  I/Q imbalance corrector chapter). The checker recomputes the failure from
  the pass's configuration, its lock state and the words it read,
* the field starts with zero sums, its sums never read -4096, a write-back
  follows a read of ``live`` set in a word of the verdict layout, and the
  spoil flag is written only at positions 33 to 163,
* no status carries both ``slip`` and ``correction``,
* every locked pass at position 32 writes ``pilots_aligned`` and
  ``pilots_quadrant`` by the rules of `Quadrant resolution`_ and every later
  pass keeps them (``a_pilots_aligned_rule``, ``a_pilots_aligned_kept``,
  ``a_pilots_quadrant_rule``, ``a_pilots_quadrant_kept``),
* a handoff of a hierarchical or nested channel that read its pilots aligned
  is zero when its angle lies inside the bound, and a deferred pass makes no
  first handoff (``a_handoff_pilots_bound``, ``a_handoff_quadrant_deferred``).

Unit test
---------

The testbench in ``dv/unit/frame`` drives its carriers through the unit at
10 dB Es/N0, with these exceptions. The 16-QAM and 64-QAM carriers run at
17 dB and 23 dB, or at 10 dB only when they sit within 1 degree of a multiple
of 22.5 degrees, because their rounding boundaries lie every 22.5 degrees.
Every carrier that sits within a few degrees of a rounding boundary of its
mode (an odd multiple of 11.25 degrees for 16-QAM, 64-QAM and blind carriers)
runs at 40 dB. Each carrier starts from a random frame position, with random idle cycles,
passes without a strobe and drain passes, and with passes of one channel four
or more cycles apart. Its derotator model applies the written phase steps at
their apply count and ignores the frequency handoffs, so the residual rotation
of a carrier without offset stays where the steps leave it. Every carrier
leaves the corrector disabled, and the sign pairs come from each pass's counts.
Expected values come from the transmitted frame positions and carrier phases,
and from the match counts of the noise-free directed carriers. The
alignment and quadrant flags are expected from the testbench's own coherent
sum of the derotated pilots 0 to 31, formed with the arithmetic of quadrant
resolution, and from its own r32 of that sum. A block of a directed carrier is trusted by
its label count through pilot 32, and a block of any other carrier when each
of its pilots came, because its labels match far above the threshold.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Check
   * - acquisition
     - lock at the first pilot block whose pilot 35 follows 35 search passes,
       at offsets 0, 0.02, 0.035, -0.03 and +-0.05 and at many phases
   * - tracking
     - position, pilot, label, frame start and first payload on every pass
   * - loss and reacquisition
     - two blocks without pilots drop lock at pilot 35 of the second (limit
       2), and the carrier, moved by 300 symbols, is found again
   * - rotation
     - step and apply count for QPSK, 16-QAM, 64-QAM, 8PSK and blind carriers
       at phases across the circle, and no write for a zero step
   * - slips
     - a turn of 90 or -90 degrees between pilot blocks on QPSK, 16-QAM,
       64-QAM and blind carriers, and of 45 degrees on 8PSK carriers and on
       blind carriers whose latest winner is 8PSK, is corrected and reported
       once as a slip in the status and on the next first payload symbol
   * - corrections
     - a turn of 22.5, -22.5 or 45 degrees between pilot blocks on 16-QAM,
       64-QAM and blind QPSK carriers, and of 22.5 degrees on blind 8PSK
       carriers, is corrected and reported once as a correction, with a slip
       field of 0 on the next first payload symbol
   * - blind carrier without a winner
     - a turn of -90 degrees on a blind carrier with a silent payload, whose
       every verdict is ambiguous, is reported once as a correction with a
       rotation of 6 in 45-degree units, while a turn of 90 degrees on
       a blind carrier classified QPSK is a slip
   * - commit in the pilot block
     - an 8PSK carrier committed to 16-QAM at pilot 16 of the block after a
       45-degree turn reports a slip of 1 in 45-degree units, and a 16-QAM
       carrier committed to 8PSK at pilot 16 of the block after a 45-degree
       turn reports a correction with a rotation of 1 in 90-degree units
   * - steps in acquisition
     - a turn within acquisition is corrected and reported as neither
   * - block B+2
     - three carriers at 40 dB without offset turn by 90 degrees after block
       B+1. On a 16-QAM carrier with ``hierarchical`` set (B = 1) and a 64-QAM
       carrier with it set (B = 2), block B+2 corrects the turn and reports
       nothing, and a second turn after block B+2 is reported once as a slip by
       block B+3. On a 16-QAM carrier without the bit, block B+2 reports the
       turn as a slip. The reference takes A as B+1, or B+2 for a pass at
       position 32 announced as 16-QAM or 64-QAM with ``hierarchical`` set, and
       the run must resolve each turn in its planned block
   * - untrusted block
     - a noise-free QPSK carrier turned by 90 degrees before a pilot block
       with 18 matches, 16 of them through pilot 32, keeps lock and gets no
       step, report or rotation from that block, and the next block corrects
       the turn and reports it once as a slip
   * - trust through pilot 32
     - the same carrier turned by 90 degrees again before a pilot block with
       17 matches through pilot 31, a match at pilot 32 and 18 in all, which
       corrects the turn itself and reports it as a slip
   * - pilots' alignment
     - the frame bank write of every pass that leaves the coherent sum idle
       (unlocked, or locked at position 32 or later) holds the expected
       ``pilots_aligned``. The pass at position 32 writes it set only for a
       trusted block with r32 of 0 or 31, and every later pass keeps it. The
       run must judge trusted blocks at r32 of 0, 31, 1, 30 and further,
       untrusted blocks far from alignment (the turned untrusted block above
       and the blocks without pilots) and an untrusted block with r32 of 0 or
       31 (the other directed carrier's block, with 16 matches through pilot
       32 and no turn)
   * - pilots' quadrant
     - the same writes hold the expected ``pilots_quadrant``. The pass at
       position 32 writes it set only for a trusted block with r32 of 7, 8,
       15, 16, 23 or 24, and every later pass keeps it. Nine QPSK, 16-QAM and
       64-QAM carriers at 40 dB sit in the middle of the sectors r32 of 6, 7,
       8, 9, 15, 16, 23, 24 and 25, so their first resolved block lies a
       quadrant step away or beside one. The run must judge a trusted block at
       each of these residuals and an untrusted block a quadrant step away
       (the turned untrusted block above, at r32 of 7)
   * - commit
     - a request for every locked frame start with ``commit_pending``, and no
       other
   * - handoff apply
     - one update of the handoff kind for every handoff, from position 43 of
       its frame with the apply count of position 47, and no increment
   * - held payload
     - ``coast`` on the payload after the verdict of a held frame, and
       ``class_window`` only from position 36 to 165

The testbench in ``dv/unit/frame_step`` sends noise-free QPSK pilots and
payloads, with 16-QAM, 64-QAM and blind modes where a case needs them, to 18
channels in turn through five frames. Each channel locks at pilot 35 of frame
0 and hands off at position 36 of frame 1, so frames 2 to 4 are armed. The
fields that frames 2 and 3 start at position 164 are decided at position 32
of frames 3 and 4, and the table names each decision by its frame. The
testbench drives the sign pair, the lock state and the settled judgement of
every pass. It keeps its own reference of the corrector's field, written from
the I/Q imbalance corrector chapter, and of the track fields and the
estimator's sum, written from this chapter and the frequency acquisition
chapter, which decide the handoff, ``armed`` and the applies. It compares
every update write and every handoff with its queue, and, through the unit's
union write port, the field of every verdict and clear at 164 and every
write-back, whose other bits must be those of the channel's previous union
write. It does not predict the estimator's fields or a handoff value that is
not zero. The blind channels take their verdicts from the class events.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Check
   * - steps
     - three carriers without the corrector turned by 90, 270 and 0 degrees
       write their steps, except at the resolve that ``loop_hold`` holds
   * - clean
     - random pairs and a random lock state on a QPSK carrier give an
       increment in frames 3 and 4
   * - rate
     - rate code 3 with pairs (2, -1) gives (81, -41)
   * - increment limit
     - pairs (2, -2) at rate code 0 give (127, -127)
   * - sum limit
     - pairs (-4, 3) take the real sum to -4095, and the increments to
       (-127, 127). A pair of -4 lies outside the detector's range, and it is
       the only way to reach a limit of the sums, because 1,310 pairs of at
       most 3 sum to 3,930
   * - enable off
     - ``iq_enable`` cleared from pilot 16 of frame 3 to pilot 16 of frame 4
       drops both decisions
   * - hold
     - ``iq_hold`` on the verdict pass of frame 2 alone starts a dead field,
       so the decision of frame 3 drops it, and frame 4 applies
   * - loop hold in the window
     - ``loop_hold`` at position 100 of frame 2 spoils the field, so the
       decision of frame 3 drops it
   * - loop hold in the sum
     - ``loop_hold`` at position 900 of frame 2 drops the decision of frame 3
   * - phase lock
     - L = 0 on one pass of frame 2 of a forced hierarchical 16-QAM carrier
       drops the decision of frame 3, while L = 0 throughout a 64-QAM carrier
       without hierarchical decisions drops nothing
   * - blind
     - a blind carrier drops the decision of frame 3, because the verdict pass
       of frame 2 read no known constellation, and applies the one of frame 4
   * - held
     - a blind carrier whose frame 3 payload is four times too loud has a
       held verdict, so the field that frame 3 starts dies at position 165
       and the decision of frame 4 drops it
   * - missed block
     - eight pilots of frame 3 turned by 180 degrees leave 16 matches through
       pilot 32 and 19 in the block, so the block is confirmed and the
       decision of frame 3 still drops the field
   * - step
     - a carrier turned by 90 degrees writes its step and never an increment
   * - decision hold
     - ``loop_hold`` at the decision pass of frame 3 drops its field, and
       frame 4 applies
   * - handoff applies
     - every channel's first handoff applied from position 43 of frame 1 with
       the apply count of position 47, and its re-estimates from position 162
       of frames 2 and 3 with the apply count of position 166, and no other
       handoff apply
   * - handoffs
     - one handoff from position 36 of frames 1 to 3 and no other, zero where
       the pass read L set or, on a carrier that is not blind, was judged
       settled, zero for every blind re-estimate, and zero for the weak sum
       of the block of frame 3 with eight turned pilots. A 64-QAM carrier
       with L = 0 throughout is judged settled in frames 1 and 3 only, and a
       QPSK carrier takes a random judgement
   * - estimator's union writes
     - a union write on pilots 0 to 34 of frames 1 to 4 whose bits outside
       the estimator's fields are those of the previous union write, with the
       verdict bits that the verdict or clear of the previous frame left in
       frames 3 and 4 (``verdict.held`` of the held carrier in frame 4), and
       no union write at pilot 35 or at position 36 outside a blind window
   * - merged writes
     - at positions 0 to 32 of an armed frame with a live field, one union
       write that carries the reference's field, the same verdict bits, and
       the previous write's bits outside both writers' fields
