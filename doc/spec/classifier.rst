Constellation classifier
========================

The classifier (``jd_classifier``) identifies the payload constellation of a
blind channel once per frame. It turns every derotated payload symbol of its
window by +6 degrees, runs four e3 detectors on the turned symbol with full
QPSK, 8PSK, 16-QAM and 64-QAM decisions, sums each detector's output and its
square over W = 128 symbols, and picks the candidate with the best handicapped
score. The winner is confirmed only when its error power over the window is
at or below a ceiling of its own and the 8PSK candidate's error power shows
that the window is not far weaker than the gain's target, so that a window
without an identifiable constellation ends ambiguous in most frames. The rule and its numbers come from the detector
and classifier parameters chapter. This chapter gives the arithmetic, the word widths and the
timing that make it exact.

The classifier sits inside the frame sync, beside the frequency estimator,
because its sums live in the shared context union and the frame sync owns that
bank. The winner of a frame is kept in the frame sync's frame bank, and the
frame sync places it in ``frame_flags_t`` of every pass. The classifier uses no
multiplier.

Window
------

A frame is classified when the channel is blind
(``configuration.constellation_mode`` is ``MODE_BLIND``) and its track word,
as read by the pass, has ``locked`` and ``armed`` set. The frame sync sets
``armed`` with the frame-start pass (position 0) of the first frame that
starts after the frequency handoff of the lock: a locked pass at position 0
writes ``armed`` equal to ``handed_off`` as it read it, every other locked pass
keeps it, and the detection pass and every pass without frame lock write 0.
The frame whose pilots carried the handoff is therefore not classified,
because its frequency correction applies only from position 47 on. With a
constant B = 2^``freq_blocks_log2`` and every block found with a strong sum,
the first classified frame is the one that starts with pilot block B+1, but the window does not compare the block count
with B, so a change of B within a lock never closes it.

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
     - reads the verdict from the union and stores it in the frame bank

The flags carry the new verdict from position 166 on (``CLASS_APPLY_POSITION``),
three symbols after the last window symbol and well before position 179, which
the output section needs. Every step is tied to a frame position and not to a
cycle, so the result does not depend on the spacing of the channel's passes.
The conditions above cannot change inside a classified payload, because a
commit on a locked channel lands within the pilot block, one on an unlocked
channel lands at the latest in the payload of the frame that brings frame
lock, which is never classified, frame lock is lost only at pilot 35 and
``armed`` changes only at position 0. ``loop_hold`` does not stop the
classifier. A handoff that ``loop_hold`` suppresses is made at the next
position 36 with ``loop_hold`` clear, as the frequency acquisition chapter
gives, and the frame after that one is the first classified frame.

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

The winner w is the eligible candidate with the largest R\ :sub:`k`. When
two are equal the lower k wins. When no candidate is eligible there is no
winner.

Ceiling
~~~~~~~

The winner is confirmed only when two tests on the square sums hold. Its own
square sum must not exceed the ceiling C\ :sub:`w` of its candidate, and the
square sum of the 8PSK candidate (Q\ :sub:`1`) must not exceed the level
ceiling D, whichever candidate won:

.. code-block:: text

   confirmed = L(Q_w) <= C_w  and  L(Q_1) <= D

L is the log2 function of the score with L(0) = 0, so a square sum of zero
passes. Both
comparisons are unsigned and 13 bits wide. L(Q) reaches 4,328 and lies at or
above 4,096 for every Q from 65,536 up, so it must never be compared as a
signed 13-bit value. Equality confirms. These integer tests are the rule.
Because L is monotonic, each is exactly a test on Q itself:

.. list-table::
   :header-rows: 1
   :widths: 30 14 26 30

   * - Test
     - Ceiling
     - Same test on Q
     - Mean e² over the window (signal units², approximate)
   * - winner 0, QPSK
     - C\ :sub:`0` = 3840
     - Q\ :sub:`0` < 33,280
     - 0.254
   * - winner 1, 8PSK
     - C\ :sub:`1` = 3584
     - Q\ :sub:`1` < 16,640
     - 0.127
   * - winner 2, 16-QAM
     - C\ :sub:`2` = 3584
     - Q\ :sub:`2` < 16,640
     - 0.127
   * - winner 3, 64-QAM
     - C\ :sub:`3` = 3136
     - Q\ :sub:`3` < 4,928
     - 0.038
   * - level, any winner
     - D = 3712
     - Q\ :sub:`1` < 23,296
     - 0.178

The mean squares are the Q bounds divided by 128 · 1024 and are given only as
a guide. Only the winner is tested against its own ceiling. A winner that
fails either test is not replaced by the runner-up, and the frame has no
winner. For an 8PSK winner the level test follows from its own ceiling. In
a tie of R\ :sub:`k` the lower candidate wins and alone is tested,
so a tie whose lower candidate fails its ceiling is ambiguous even when the
higher one would pass. The ceilings are fixed and not programmable. The
parameter chapter gives the reason for each value and the gain error and
residual phase under which they were measured.

The two tests bound the window's level from both sides. The gain control
holds the symbol energy at one signal unit², so the winner's square sum is a
decision-directed noise measure, and a window louder than the gain's target
fails the winner's ceiling. The 8PSK decisions on the axes lie at unit
radius and are not symmetric in I and Q. For a symbol near an axis the 8PSK
error therefore tends to ±1 (clamped to ±31/32) as the symbol's magnitude
falls, while the other candidates' errors shrink with it. A window weaker than
the gain's target, such as a payload of noise under a gain still set by the
carrier, fails the level ceiling.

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
``class_known`` k from the frame bank (see below). With a confirmed winner w
the verdict is w. Without a winner, or with one that fails a test of the
Ceiling section, the verdict is ambiguous and keeps c. The rest of this chapter calls a confirmed winner
simply the winner.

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
     - no confirmed winner
   * - ``change``
     - a confirmed winner, k = 1 and w ≠ c

The first winner after a reset or a channel clear is therefore not counted as
a change.

Stored state and flags
----------------------

The track fields of the frame bank (``frame_track_ctx_t``) hold two fields for the classifier
and the ``armed`` bit that opens its window. A channel whose word is not valid
starts with all of them at zero.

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
   * - ``armed``
     - 1
     - this lock's frequency handoff was made before the current frame
       started (see Window)

Only two kinds of pass change the class fields, both at Y13 with the rest of
the track word:

* a pass of an announced mode (1 to 4) writes the announced constellation and
  sets ``class_known``,
* the store pass of a classified frame replaces the constellation by the
  winner and sets ``class_known`` when the verdict has a winner, and changes
  nothing when it is ambiguous.

Every other pass keeps both fields, including the search, the pass that
detects the pilot block and the pass that loses frame lock, so a channel that
reacquires still remembers its last winner. Only a channel clear (restart) or
a reset forgets it.

The frame sync sets the class fields of ``frame_flags_t`` at Y10 from the
track word that the pass read, before the pass's own update. For a blind pass
under frame lock at position p:

.. code-block:: text

   class_window        = armed and 36 <= p <= 165
   coast               = armed and p >= 166 and verdict.held of the union word
   class_applied       = class_known and not class_window
   class_constellation = class_constellation of the track word

The other passes carry these values, with ``coast`` = 0:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Pass
     - ``class_window``
     - ``class_applied``
     - ``class_constellation``
   * - locked, mode 1 to 4
     - 0
     - 1
     - the announced constellation
   * - locked, mode 5 to 7
     - 0
     - 0
     - QPSK
   * - not locked, any mode
     - 0
     - 0
     - QPSK

An unlocked pass therefore keeps the all-zero flags of the frame sync chapter
in every mode, and you take the constellation of an announced mode from the
configuration where a pass is not locked.

Meaning of the flags
~~~~~~~~~~~~~~~~~~~~

``class_window`` = 1 marks the payload symbols of a classified frame from the
first window symbol until the frame's verdict applies (positions 36 to 165).
The phase loop coasts on them with error words of 0, so that no decision can
pull the loop while the classifier scores the frame. ``coast`` = 1 marks the
rest of the payload (positions 166 to 1475) of a held frame, as described
under `Held payload`_, and every unit coasts on it as on ``class_window``.
The two flags are never set together. ``class_applied`` = 1
means that ``class_constellation`` is a known constellation that applies to
this pass's payload symbol, and the phase detector and the SNR unit then
decide with it. A blind payload symbol with both flags clear has no known
constellation, and the phase loop tracks it with the QPSK decision.

The flags of a blind, locked channel read as follows over a classified frame:

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Positions
     - ``class_window`` and ``coast``
     - ``class_applied`` and ``class_constellation``
   * - 0 to 35
     - 0 and 0
     - ``class_known`` and the previous frame's winner
   * - 36 to 165
     - 1 and 0
     - 0 and the previous frame's winner
   * - 166 to 1475
     - 0, and 1 in a held frame
     - ``class_known`` and this frame's verdict

In a frame that is not classified, ``class_window`` is 0 throughout and the
channel tracks its whole payload with the stored constellation if it is known,
or with QPSK if it is not. This is the case in the frame in which lock was
found, in every frame up to and including the one that carries the handoff,
and in a lock whose handoff ``loop_hold`` holds back. A frame with an
ambiguous verdict and no known constellation tracks with QPSK from position
166, so the loop keeps following the carrier until a later frame finds a
winner. A channel clear and a reset forget the stored constellation, and the
channel tracks with QPSK until its next winner.

The output section takes ``class_constellation`` as the frame constellation,
which is this frame's verdict from position 166 and the previous frame's
winner before it, and ``class_applied`` as known.

Held payload
------------

A frame is held when its verdict is ambiguous because the window fails the
level ceiling (the 8PSK candidate's square sum lies above it) while
``class_known`` is set. That is a channel that already has a constellation
meeting a window far from the gain's target, most often a payload of noise or
a carrier that has faded or jumped in level. The loops would otherwise track
it with the kept constellation's decisions for 1,310 symbols and leave the
next frame with its timing, phase and frequency pulled away. A window that
passes the level ceiling and fails only the winner's own ceiling is a real
carrier that the classifier could not confirm (for example 64-QAM with the
gain one step off), so its frame is not held and tracks with the kept
constellation as before. In a held frame, the rest of the
payload after the verdict (positions 166 to 1475) is handled as follows:

* ``coast`` is set, so the phase detector writes error words of 0, the lock
  detector and the noise estimate are not updated and the phase loop coasts on
  its frequency integrator.
* The timing loop coasts too, through the timing hold of the frame sync
  chapter (`Timing hold`), so its integrator keeps the rate of the last good
  payload.
* The pilot block of the next frame resolves its rotation at 11.25 degrees
  and applies the whole residual (see the frame sync chapter), because the
  phase drifts by a few degrees over a coast of a whole frame.

The frame is still demapped with the kept constellation, and
``class_applied`` and ``class_constellation`` are unchanged. The verdict pass
writes ``verdict.held`` into the union. The word stays there, read by every
pass up to position 35 of the next frame, because from the store pass until
the next window starts only the corrector's write-backs write the union, and
they put the verdict bits back as they read them. A verdict with a winner,
an ambiguous verdict whose window passes the level ceiling, and an ambiguous
verdict of a channel without a known constellation write ``verdict.held`` = 0,
so acquisition frames never hold.

A held word must not outlive the blind frames it belongs to. The frame sync
therefore writes the all-zero union word with the pass at position 164 of a
locked and armed frame whose mode is not blind, so that a channel that moves
to an announced mode and back to blind never finds an old ``verdict.held``.

Union use
---------

The classifier's group of the union (``union_classifier_t``) is a packed
union of two layouts. Window passes write the sums and the verdict pass writes
the verdict word.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Layout and field
     - Bit positions
     - Content
   * - ``sums[k].error_sum``
     - 30k+29 to 30k+17
     - E\ :sub:`k`, signed
   * - ``sums[k].square_sum``
     - 30k+16 to 30k
     - Q\ :sub:`k`, unsigned
   * - ``verdict.held``
     - 119
     - no winner, the window failed the level ceiling, and the pass read
       ``class_known`` set
   * - ``verdict.unused``
     - 118 to 97, 69 to 3
     - zero when written (the estimator's pilot writes use bits 118 to 97 and
       48 to 3 of the word until position 36)
   * - ``iq.field.live``
     - 96
     - the corrector's sums are live (I/Q imbalance corrector chapter)
   * - ``iq.field.sum_re``, ``iq.field.sum_im``
     - 95 to 83, 82 to 70
     - the corrector's sums, signed
   * - ``verdict.winner``
     - 2
     - the verdict has a winner
   * - ``verdict.constellation``
     - 1 to 0
     - the constellation of the event

At most one owner writes the union on a pass: the differential window while
the channel is not locked, the frequency estimator on the pilots it sums, the
classifier on its window and verdict passes, the frame sync's clear at
position 164 of an armed frame that is not blind, and the corrector's
write-backs at positions 165 to 1475 and 0 to 32 of a word whose field is
live. The one exception is a pilot of an armed frame at positions 0 to 32, on
which the estimator and the corrector can both write; the frame sync merges
the two into one write that replaces each owner's field and keeps the rest of
the word. The other sets never meet, because the estimator writes only the
pilots 0 to 34, the classifier starts at position 36 of a frame that began
after the first handoff (``armed``), and the write-backs need a live field,
which exists only in armed frames and at the positions that the classifier and
the clear leave free. The estimator's pilot writes put back the verdict bits,
so the verdict survives them. Note that the store pass does not write the union itself. The verdict
word keeps its verdict bits from the verdict pass until the next window
starts, and only the corrector's field changes in it.

The verdict pass writes the field into the verdict word as the frame sync's
adaptation gives it, and the clear at position 164 writes it into the
otherwise zero word. The window passes overwrite the field with their sums,
which does no harm because the decision at position 32 consumes the field
before the window starts.

``verdict.held`` lies at bit 119 because the differential window (70 bits)
and the frequency estimator (68 bits) write their unused upper bits as zeros
with every whole word, but for the corrector's field in the estimator's word,
so a frame start after either of them never reads a held word. The other
writers of bit 119 are the pass at position 164 of a non-blind armed frame,
which writes zero, and the corrector's write-backs, which put it back as they
read it.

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
its own pass at Y10 and writes the frame bank at Y13.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - Y8
     - frame bank read (frame sync)
   * - Y9
     - class flags, pass kind, union read (frame sync)
   * - Y10
     - turn, leading ones and mantissas of the final sums, new class fields
       of a store pass (frame sync)
   * - Y11
     - four full decisions and differences, log table and R\ :sub:`k`, the
       four comparisons of L(Q\ :sub:`k`) with C\ :sub:`k` and the
       comparison of L(Q\ :sub:`1`) with D
   * - Y12
     - e3 numerators, rounding and clamp, the six pairwise comparisons of
       R\ :sub:`k`
   * - Y13
     - squares and accumulation, winner, the ceiling flag of the winner, the
       level flag and verdict, frame bank write (frame sync)
   * - Y14
     - union write, class event

A window pass writes the union four cycles after it arrives, and so does a
verdict pass. The next pass of the channel reads the union at its Y9, at least
four cycles after this pass's Y9, so the bank returns the written word at the
four-cycle spacing.

Context and area
----------------

The classifier adds four bits to the track fields of the frame bank (``class_constellation``,
``class_known`` and ``armed``). With the two pilot bits that keep the
symmetry and report unit of each frame (see the frame sync chapter), the
frame sync uses all 72 of its bits. Its sums and its verdict live in the 120-bit union, and it has no
bank, queue or slot of its own. The ceiling test uses the square sums that
the verdict pass already reads, so it adds no context bit. It uses no
multiplier. The turn and the squares are shifts, adds and a small table, and
the ceilings are five comparisons with constants.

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
  channel of its pass, and the verdict word written with it matches the event,
* an event that is not ambiguous comes from a verdict pass whose square sums,
  as the pass read them from the union, pass both tests of the Ceiling
  section for the event's constellation. The checker compares Q itself with
  its own constants of the last column, and never uses the design's flags.

``jd_frame_sync_checker`` asserts that at most one member of the union is
written per pass, the corrector's write-backs included, that the class fields
of the flags follow the table of this chapter for announced, unused and
unlocked passes, that ``class_window`` is set only on blind payload passes at
positions 36 to 165 and never together with ``class_applied``, and that
``coast`` is set only on blind payload passes from position 166 on and never
together with ``class_window``.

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

For the ceilings, the smoke test also scores sums that make each candidate
the winner with Q\ :sub:`k` at the last value under its ceiling and at the
first value above it (33,279 and 33,280 for QPSK, 16,639 and 16,640 for 8PSK
and 16-QAM, 4,927 and 4,928 for 64-QAM), each with Q\ :sub:`1` both at
23,295 and at 23,296 (except for the 8PSK winner, whose own ceiling is the
lower one), a winner with Q\ :sub:`k` of 65,536 or more, and a tie of
R\ :sub:`k` in which the lower candidate wins above its ceiling while the
higher one lies below its own. Every event is compared with its reference,
which applies both tests as integer comparisons on Q. The classifier unit
test (``dv/unit/classifier``) adds windows of symbols that put every
candidate's square sum and the 8PSK square sum just under and just over
their bounds, and windows of complex Gaussian noise from -20 to +6 dB
relative to unit power.

The frame sync test ``dv/unit/frame`` checks the class fields and ``coast`` of
every locked pass and every class event against the rules above, with the
verdicts taken from the events. Its three blind carriers with a QPSK payload
at 10 dB and no residual phase must be called QPSK in at least 90 % of their classified
frames (18 of 18, 17 of 18 and 18 of 18 for seeds 1 to 3, in
``make build/test/unit/frame/<seed>/result``).

The test ``dv/unit/frame_class`` drives the frame sync with eleven carriers at
about 30 dB and no rotation, and predicts every class flag, every event and
every frequency handoff from the transmitted payload and the rules of this
chapter and the frequency acquisition chapter:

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
   * - lowered
     - blind 16-QAM with B = 8, lowered to 1 in block 3, so the handoff comes
       at position 36 of block 3 and the first verdict in block 4
   * - raised
     - blind 8PSK with B = 1, raised to 8 in block 3 after the handoff, and a
       verdict in every frame from block 2 on
   * - held
     - blind 64-QAM with B = 1 and ``loop_hold`` set through block 1, so the
       handoff comes at position 36 of block 2 and the first verdict in block 3
   * - faded
     - blind 16-QAM with B = 2 whose block 2 has no pilots, so the frequency
       sum restarts while the block count runs on, and the handoff comes at
       position 36 of block 3, the first found block after it

No carrier may write a phase step or report a slip or a correction, because
none is rotated, and the blocks without pilots of the outage and faded
carriers, whose labels are random, stay below the match count that a
resolution needs.

The unit is reset once in the window of the steady carrier, after which every
channel searches again and its locked passes carry QPSK, not applied, until
its next verdict.
