Constellation classifier
========================

The classifier (``jd_classifier``) identifies the payload constellation of a
blind channel once per frame. It turns every derotated payload symbol of its
window by +6 degrees, runs four e3 detectors on the turned symbol with full
QPSK, 8PSK, 16-QAM and 64-QAM decisions, sums each detector's output and its
square over W = 128 symbols, and picks the candidate with the best handicapped
score. The rule and its numbers come from the detector and classifier
parameters chapter. This chapter gives the arithmetic, the word widths and the
timing that make it exact.

The classifier sits inside the frame sync, beside the frequency estimator,
because its sums live in the shared context union and the frame sync owns that
bank. The winner of a frame is kept in the frame sync's track bank, and the
frame sync places it in ``frame_flags_t`` of every pass. The classifier uses no
multiplier.

Window
------

A frame is classified when its payload passes are *classification passes*. A
frame pass is one when all of these hold for it at Y9:

* the channel is frame locked (``locked`` of the track bank before the pass),
* the frequency handoff of this lock has been made (``handed_off``),
* the pilot block count exceeds B: ``blocks`` > 2^``freq_blocks_log2``,
* ``configuration.constellation_mode`` is ``MODE_BLIND``.

The handoff is made at pilot 35 of block B, so the first classified frame is
the one that starts with pilot block B+1, as the frequency acquisition chapter
requires. The frame whose pilots carried the handoff is not classified,
because its frequency correction applies only from position 47 on.

Within a classified frame, three kinds of pass take part:

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Pass
     - Frame position
     - Work
   * - window pass
     - 36 to 163
     - turns the symbol, forms the four errors and adds them to the sums in
       the union (position 36 loads them)
   * - verdict pass
     - 164
     - reads the final sums, scores the candidates, writes the verdict into
       the union and reports the class event
   * - store pass
     - 165
     - reads the verdict from the union and stores it in the track bank

The flags carry the new verdict from position 166 on (``CLASS_APPLY_POSITION``),
three symbols after the last window symbol and well before position 179, which
the output section needs. Every step is tied to a frame position and not to a
cycle, so the result does not depend on the spacing of the channel's passes.
The conditions above cannot change inside a payload, because a configuration
commit lands within the pilot block and frame lock is lost only at pilot 35.
``loop_hold`` does not stop the classifier, but a lock whose handoff it
suppressed makes no handoff and is therefore never classified.

Arithmetic
----------

Turn
~~~~

The derotated symbol (I, Q) in Q4.12 is turned by +6 degrees
(counterclockwise) with the constants C = 4074 = round(4096 cos 6°) and
S = 428 = round(4096 sin 6°):

.. code-block:: text

   I6 = sat((C*I - S*Q + 2048) >> 12)
   Q6 = sat((S*I + C*Q + 2048) >> 12)

The shift is arithmetic (floor), so the result is rounded half up, and sat
limits it to [-32768, 32767]. The products are sums of shifted copies:

.. code-block:: text

   C*x = (x << 12) - (x << 4) - (x << 2) - (x << 1)
   S*x = (x << 9) - (x << 6) - (x << 4) - (x << 2)

The turn is 5.997 degrees with a gain of 1.0001.

Errors
~~~~~~

For each candidate k (0 QPSK, 1 8PSK, 2 16-QAM, 3 64-QAM) the decision
a\ :sub:`k` = (aI, aQ) of (I6, Q6) is the full decision of the phase detector
chapter for that constellation. The classifier instantiates the phase
detector's decision logic (``jd_phase_decision`` in ``DECISION_FULL``) four
times, so the decisions are the same bit for bit. With dI = I6 - aI and
dQ = Q6 - aQ, the e3 numerator is that of the phase detector:

.. code-block:: text

   X = sgn(I6)*dQ - sgn(Q6)*dI          # sgn(0) = 0
   e = clamp((X + 64) >> 7, -31, 31)

e is the detector output in units of 1/32, rounded half up. The clamp at
±31/32 limits mainly the errors of wrong candidates.

Sums
~~~~

Each window pass updates, for every k, the sum of errors E\ :sub:`k` and the
sum of squares Q\ :sub:`k`. Position 36 loads E = e and Q = e², and positions
37 to 163 add e and e². After 128 symbols \|E\| ≤ 3,968 and Q ≤ 123,008, so
E fits 13 bits signed and Q 17 bits unsigned without saturation. The sums are
exact. The square e² is a table of the 32 magnitudes and not a multiplier.

Score
~~~~~

The verdict pass takes the final E\ :sub:`k` and Q\ :sub:`k`. A candidate
is eligible when E\ :sub:`k` > 0, which is the same as a positive score
E·\|E\|/Q of the parameter chapter. The score is compared in a log2 domain
with 8 fractional bits. For an integer x ≥ 1, let p be the index of its
leading one and m the six bits below it, filled with zeros when p < 6:

.. code-block:: text

   m    = ((x << 6) >> p) & 63
   L(x) = 256*p + T[m]
   T[m] = floor(256 * log2(1 + m/64) + 0.5)
   R_k  = 2*L(E_k) - L(Q_k) - 64*k

An eligible candidate always has Q\ :sub:`k` ≥ 1. The handicap 64·k is the
margin of 0.25 per order step. T, first entry T[0]:

.. code-block:: text

     0   6  11  17  22  28  33  38  44  49  54  59  63  68  73  78
    82  87  92  96 100 105 109 113 118 122 126 130 134 138 142 146
   150 154 157 161 165 169 172 176 179 183 186 190 193 197 200 203
   207 210 213 216 220 223 226 229 232 235 238 241 244 247 250 253

The winner is the eligible candidate with the largest R\ :sub:`k`. When two
are equal the lower k wins. When no candidate is eligible there is no winner.

Word widths
~~~~~~~~~~~

The script ``dv/unit/classifier_smoke/quantization_study.py`` repeats the
study of the parameter chapter at its hardest points with the errors rounded
and clamped as above, scored once in floating point and once with the log
table (``python3 dv/unit/classifier_smoke/quantization_study.py``, 1,000
frames a point, about a minute). It works on the ideal symbol rounded to
Q4.12 and leaves out the turn's own rounding. The correct share changed by
0.1 point at most, within the spread of 1,000 frames:

.. list-table::
   :header-rows: 1

   * - Transmitted, Es/N0, residual
     - Floating point
     - Rounded errors
     - Rounded errors, log table
   * - QPSK, 10 dB, 2 degrees rms
     - 96.9 %
     - 97.0 %
     - 97.0 %
   * - 8PSK, 14 dB, 2 degrees rms
     - 99.5 %
     - 99.5 %
     - 99.5 %
   * - 16-QAM, 17 dB, 2 degrees rms
     - 99.7 %
     - 99.7 %
     - 99.7 %
   * - 64-QAM, 23 dB, 2 degrees rms
     - 97.7 %
     - 97.7 %
     - 97.7 %
   * - 64-QAM, 30 dB, 2 degrees rms
     - 99.4 %
     - 99.5 %
     - 99.4 %

Verdict
~~~~~~~

The verdict pass reads the channel's stored constellation c and the flag
``class_known`` k from the track bank (see below). With a winner w the
verdict is w. Without one the verdict is ambiguous and keeps c.

.. list-table:: Class event (``class_event_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``valid``
     - 1, once per classified frame, from the verdict pass
   * - ``channel``
     - channel of the pass
   * - ``constellation``
     - w with a winner, c without
   * - ``ambiguous``
     - no winner
   * - ``change``
     - a winner, k = 1 and w ≠ c

The first winner after a reset or a channel clear is therefore not counted as
a change.

Stored state and flags
----------------------

The track bank (``frame_track_ctx_t``) holds three fields for the classifier.
A channel whose word is not valid starts with all three at zero.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Field
     - Bits
     - Meaning
   * - ``class_constellation``
     - 2
     - the latest winner, or the announced constellation, QPSK at first
   * - ``class_known``
     - 1
     - ``class_constellation`` came from a winner or an announced mode
   * - ``class_applied``
     - 1
     - the verdict of the current frame has been stored

The store pass replaces c by w when the verdict has a winner, sets
``class_known`` when it has one, and then sets ``class_applied`` to
``class_known``. An ambiguous verdict on a channel that already has a
constellation therefore applies that constellation to the rest of the frame,
and one on a channel without one leaves ``class_applied`` clear.

Every frame pass writes the three fields at Y13 with the rest of the track
word, as follows. The rows are tried in order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Pass
     - New fields
   * - mode 1 to 4 (announced)
     - the announced constellation, known 1, applied 0
   * - mode 5 to 7, or blind and not locked
     - constellation and known unchanged, applied 0
   * - blind, locked, store pass
     - as described above
   * - blind, locked, position 0
     - constellation and known unchanged, applied 0
   * - blind, locked, other positions
     - unchanged

Loss of frame lock, the search and the pass that detects the pilot block keep
``class_constellation`` and ``class_known``, so a channel that reacquires
still remembers its last winner.

The frame sync sets the two class fields of ``frame_flags_t`` at Y10 from the
track word that the pass read, before the pass's own update:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Pass
     - ``class_applied``
     - ``class_constellation``
   * - locked, mode 1 to 4
     - 1
     - the announced constellation
   * - locked, blind
     - ``class_applied`` and position ≠ 0
     - ``class_constellation``
   * - any other pass
     - 0
     - QPSK

An unlocked pass therefore keeps the all-zero flags of the frame sync chapter
in every mode, and you take the constellation of an announced mode from the
configuration where a pass is not locked.

The flags of a blind, locked channel therefore read as follows. At positions
0 to 165 of a frame, ``class_applied`` is 0 and ``class_constellation`` holds
the previous frame's winner, which the output section needs up to the frame
start. From position 166 to the end of a classified frame,
``class_constellation`` holds this frame's verdict and ``class_applied`` is 1,
unless the channel has had no winner yet. Before the first winner, the fields
are QPSK and 0 throughout.

Meaning of the flags
~~~~~~~~~~~~~~~~~~~~

``class_applied`` = 1 means that ``class_constellation`` is the constellation
of this pass's payload symbol, found by the classifier for this frame or set by
the configuration. ``class_applied`` = 0 on a blind channel means that the
payload constellation of the frame is not known at this symbol. The phase loop
coasts with error words of 0 on such payload symbols, from the first payload
symbol until ``class_applied`` rises, and the output section takes
``class_constellation`` as the frame constellation and ``class_applied`` as
known. Those rules belong to the phase detector and output chapters.

Frames without a verdict
~~~~~~~~~~~~~~~~~~~~~~~~

A blind channel delivers ``class_applied`` = 0 for the whole frame, with
``class_constellation`` equal to the stored constellation, in every frame that
has no verdict:

* before frame lock, where every pass is unlocked and the class fields are
  QPSK and 0,
* in the frame in which lock was found (block 0) and in blocks 1 to B, while
  the union holds the frequency sums, B being 2, 4 or 8 when the frequency
  estimate spans several pilot blocks,
* after a loss of frame lock, until block B+1 of the next lock,
* in every frame of a lock whose handoff was suppressed by ``loop_hold``,
  because such a lock makes no handoff,
* after a channel clear (restart) or a reset, until block B+1 of the next
  lock, and these also forget the stored constellation.

A frame that loses lock at its pilot 35 was already flagged 0 there, because
``class_applied`` is cleared at every frame start.

Union use
---------

The classifier's group of the union (``union_classifier_t``) is a packed
union of two layouts. Window passes write the sums and the verdict pass writes
the verdict word.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Layout and field
     - Bits
     - Content
   * - ``sums[k].error_sum``
     - 13
     - E\ :sub:`k`, signed, ``sums[k]`` at bits 30k+29 to 30k
   * - ``sums[k].square_sum``
     - 17
     - Q\ :sub:`k`, unsigned, below ``error_sum``
   * - ``verdict.winner``
     - 1
     - the verdict has a winner
   * - ``verdict.constellation``
     - 2
     - the constellation of the event, in bits 1 to 0
   * - ``verdict.unused``
     - 117
     - zero

Exactly one owner writes the union on a pass: the differential window while
the channel is not locked, the frequency estimator on the pilots it sums, and
the classifier on its window and verdict passes. These sets never meet,
because the estimator stops at the handoff and the classifier starts in the
following frame. Note that the store pass does not write the union. The word
stays as the verdict pass left it until the next window starts.

Ports
-----

Stage sN of this unit is cycle YN of the symbol section, as in the frame sync.

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``derotator_class_pass_s10``
     - in
     - ``rotated_pass_t`` of the pass
   * - ``frame_class_window_s10``
     - in
     - the pass is a window pass
   * - ``frame_class_first_s10``
     - in
     - the pass is at position 36 (load the sums)
   * - ``frame_class_verdict_s10``
     - in
     - the pass is a verdict pass
   * - ``frame_class_kept_s10``
     - in
     - ``class_constellation`` read by the pass
   * - ``frame_class_known_s10``
     - in
     - ``class_known`` read by the pass
   * - ``bank_class_data_s10``
     - in
     - ``union_classifier_t`` read by the pass
   * - ``class_bank_write_s14``
     - out
     - union write of a window or verdict pass
   * - ``class_bank_data_s14``
     - out
     - ``union_classifier_t`` to write
   * - ``class_regs_event_s14``
     - out
     - ``class_event_t`` of a verdict pass

The frame sync presents the event on its own port ``frame_regs_class_event_s14``
in the same cycle. Its other outputs, and the timing of ``frame_symbol_flags_s10``,
are unchanged. The store pass takes the verdict word from the union read of
its own pass at Y10 and writes the track bank at Y13.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - Y8
     - track bank read (frame sync)
   * - Y9
     - class flags, pass kind, union read (frame sync)
   * - Y10
     - turn, leading ones and mantissas of the final sums, new class fields
       of a store pass (frame sync)
   * - Y11
     - four full decisions and differences, log table and R\ :sub:`k`
   * - Y12
     - e3 numerators, rounding and clamp, the six pairwise comparisons of
       R\ :sub:`k`
   * - Y13
     - squares and accumulation, winner and verdict, track bank write
       (frame sync)
   * - Y14
     - union write, class event

A window pass writes the union four cycles after it arrives, and so does a
verdict pass. The next pass of the channel reads the union at its Y9, at least
four cycles after this pass's Y9, so the bank returns the written word at the
four-cycle spacing.

Context and area
----------------

The classifier adds four bits to the track bank (``class_constellation``,
``class_known``, ``class_applied``), which brings the frame sync to 72 of its
74 bits. Its sums and its verdict live in the 120-bit union, and it has no
bank, queue or slot of its own. It uses no multiplier. The turn and the
squares are shifts, adds and a small table.

Checks
------

``jd_classifier_checker`` is bound to the unit. It asserts that:

* a union write comes exactly four cycles after a window or verdict pass, and
  never otherwise,
* window and verdict passes never coincide, and a verdict pass never carries
  the first-pass flag,
* every error lies within ±31 and every written sum within its bound
  (\|E\| ≤ 31·128, Q ≤ 961·128, Q ≥ \|E\|),
* a class event comes exactly four cycles after a verdict pass, with
  ``ambiguous`` and ``change`` never both set and ``change`` only with a
  constellation different from the kept one,
* an ambiguous event reports the kept constellation, every event carries the
  channel of its pass, and the verdict word written with it matches the event.

``jd_frame_sync_checker`` asserts that at most one member of the union is
written per pass, and that the class fields of the flags follow the table of
this chapter for announced, unused and unlocked passes, with
``class_applied`` clear below position 166.

Tests
-----

The smoke test ``dv/unit/classifier_smoke`` drives the unit directly with
eight channels in turn, four frames each, and keeps its own reference of this
chapter's arithmetic (turn, decisions, errors, sums, log table computed from
the logarithm, winner). It compares every union write and every class event
bit for bit, and checks that channels with QPSK, 8PSK, 16-QAM and 64-QAM at
about 30 dB and no residual phase are called correctly, that a QPSK channel
9 degrees clockwise is ambiguous in every frame, and that a channel that
alternates between 16-QAM and 64-QAM reports a change in every frame after
the first. It then scores 4,000 verdict passes in consecutive cycles on random
sums whose scores lie within about 0.07 (log2) of one another's margin, one in
eight with an exact tie of R\ :sub:`k` between neighbours, and compares every
event and verdict word.

The frame sync test ``dv/unit/frame`` checks the class fields of every locked
pass and every class event against the rules above, with the verdicts taken
from the events. Its three blind carriers with a QPSK payload at 10 dB and no
residual phase must be called QPSK in at least 90 % of their classified
frames (18 of 18, 17 of 18 and 18 of 18 for seeds 1 to 3, in
``make build/test/unit/frame/<seed>/result``).

The test ``dv/unit/frame_class`` drives the frame sync with seven carriers at
about 30 dB and no rotation, and predicts every class flag and every event
from the transmitted payload and the rules of this chapter:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Carrier
     - Case
   * - steady
     - blind 16-QAM, verdicts from block 2 on, no change
   * - changing
     - a new constellation every frame, a change in every verdict after the
       first
   * - long sum
     - blind 8PSK with B = 4, no verdict before block 5
   * - outage
     - two blocks without pilots drop lock, the winner is kept through the
       search, and the payload changes from 64-QAM to 16-QAM, so the first
       verdict of the new lock reports a change
   * - turned
     - one QPSK frame turned 9 degrees clockwise on a 16-QAM channel gives an
       ambiguous verdict that keeps 16-QAM and applies it
   * - announced
     - forced 16-QAM, class flags set on every locked pass, no event
   * - cleared
     - a channel clear in mid-frame forgets the winner, and the first verdict
       after the restart reports no change

The unit is reset once in the window of the steady carrier, after which every
channel searches again and its locked passes carry QPSK, not applied, until
its next verdict.
