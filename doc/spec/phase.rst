Phase detector
==============

The phase detector (``jd_phase_detector``) measures the residual carrier phase
of every derotated symbol. It takes a decision on the symbol
(``jd_phase_decision``), forms one of the decision-directed detectors of the
general odd-function form of Leclert and Vandamme, as tabulated in Table 3.1
of the thesis *Contribution à l'étude du problème de synchronisation de
porteuse dans le contexte de la Radio Intelligente* (section 3.2), and writes
the result into the derotator's error queue. The detector with sgn of the
derotated sample (e3) is the default. All five detectors are built. Products
with decision values and constants are sums of shifted copies. The outputs of
the three detectors built on sgn of the decision difference (e2, e4 and e5)
are scaled by 1/8, so that the default loop gains suit every detector. A
blind channel with e2, e4 or e5 selected forms e3 instead (see Detectors on
blind channels).

A forced 16-QAM or 64-QAM channel with ``configuration.hierarchical`` set
acquires with the hierarchical decision of the thesis (section 3.7) or its
nested 64-QAM form, and tracks with full decisions. The variance-based lock
detector (``jd_lock_detector``, the VBLD of the thesis, section 3.7) watches
the detector output of every channel and makes the switch in both directions.
Its state is the phase lock flag that goes with every symbol to the output
section.

The detector takes ``rotated_pass_t`` and ``frame_flags_t`` at its stage s0
(Y10 of the symbol section), hands the sign pair of the I/Q corrector to the
frame sync at s2 (Y12) and writes the error at s4 (Y14). The lock detector
reads its context bank at s0 and writes it at s5 (Y15).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``derotator_detector_pass_s0``
     - in
     - ``rotated_pass_t`` from the derotator
   * - ``derotator_detector_freq_s0``
     - in
     - frequency integrator of the same symbol (``freq_integrator_t``)
   * - ``frame_detector_flags_s0``
     - in
     - ``frame_flags_t`` of the same symbol from the frame sync
   * - ``ingress_ctx_clear``
     - in
     - channel clear (``channel_clear_t``) for the lock detector's bank
   * - ``detector_derotator_error_s4``
     - out
     - ``phase_error_write_t`` into the derotator's error queue
   * - ``detector_registers_status_s4``
     - out
     - ``phase_status_t`` toward the registers
   * - ``detector_output_phase_lock_s4``
     - out
     - phase lock of the symbol, the lock state that chose its decision
   * - ``detector_registers_lock_s5``
     - out
     - ``lock_event_t``, one pulse per lock acquired or lost
   * - ``detector_frame_iq_s2``
     - out
     - ``iq_signs_t``, sign pair and lock state of the symbol toward the frame
       sync
   * - ``detector_frame_settled_s4``
     - out
     - the lock detector's settled judgement of the word that the symbol's
       pass read (quiet, and judged with a full decision set or after at
       least four quiet ticks), toward the frame sync

Every symbol pass (``valid`` and ``strobe`` set, ``drain`` clear) produces
one error write and one status report four cycles after it arrives. The error
write carries the pass's channel and symbol count and the queue word of the
symbol (see Detectors). The status carries the
channel, ``loop_hold``, the error word and the frequency integrator
sign-extended to 32 bits, in units of 2\ :sup:`-31` cycle per symbol. The
phase lock output is asserted with the error write of a symbol whose channel
was locked (L = 1 below) when the symbol was decided. Every symbol pass also
produces one sign pair two cycles after it arrives (see Sign pairs). Other
passes produce none of these.

On a pilot symbol of a frame-locked channel (``frame_lock`` and ``pilot`` set)
the error word of the write and of the status is 0, whatever the decision
gives. The loop therefore coasts on its frequency integrator through the pilot
block, which the frame sync and the frequency estimator need, because both
measure the rotation and the frequency on the derotated pilots and assume that
the loop does not move there. An S-curve measured with LOOP_HOLD on a
frame-locked channel counts its pilot symbols with a zero error.

A blind channel (``constellation_mode`` is ``MODE_BLIND``) under frame lock
also coasts on the payload symbols of its classification window, from the
first window symbol until the frame's verdict applies (``class_window`` set,
positions 36 to 165 of a classified frame). Their error word is 0 as well, so
no decision can pull the loop to a false phase while the classifier scores
the frame. The frame sync sets ``coast`` on the rest of a held payload (an
ambiguous verdict of a channel with a known constellation, see the
constellation classifier chapter), and the loop coasts there on its frequency
integrator in the same way. ``class_window`` marks only the classifier's
window. Every other blind payload symbol moves the loop. With
``class_applied`` set the detector decides with ``class_constellation`` as if
that constellation had been configured, with hierarchical or nested decisions
when ``hierarchical`` is set. With both flags clear no constellation is known,
and the detector takes the QPSK decision. The loop therefore tracks through
the frames before the first verdict and through a frame whose verdict is
ambiguous, and the frequency handoff's residual cannot build up across
frames.

A lock event is presented five cycles after the symbol pass whose update
changed the lock state, with the channel and exactly one of ``acquired`` and
``lost`` set.

Decision mode
-------------

The decision set follows from the configuration, the frame flags and the
channel's lock state L, in this order of priority.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Condition
     - ``decision_mode_e``
     - Decision used
   * - ``frame_lock`` and ``pilot`` set
     - ``DECISION_PILOT``
     - known pilot
   * - ``constellation_mode`` is ``MODE_BLIND``, ``frame_lock`` set and
       ``class_window`` or ``coast`` set, whatever ``class_applied`` is
     - as the rows below
     - none, the error is 0 and the lock word is not written
   * - ``constellation_mode`` is ``MODE_BLIND`` and ``class_applied`` clear
     - ``DECISION_BLIND``
     - QPSK
   * - ``hierarchical`` set, 16-QAM or 64-QAM
     - ``DECISION_HIERARCHICAL``
     - hierarchical or nested while L = 0, full while L = 1
   * - otherwise
     - ``DECISION_FULL``
     - full, of the configured constellation

The constellation of a blind pass with ``class_applied`` set is
``class_constellation``, and the last two rows then apply to it. A blind
channel without frame lock carries all-zero flags, and its loop is pulled by
the QPSK decision. The unused ``constellation_mode`` codes 5 to 7 select the QPSK
decision. With ``hierarchical`` set, a QPSK or 8PSK channel uses the full
decision. The decision of symbol n uses the lock state L that the channel's
latest earlier written update left (see below).

Decisions
---------

All values are in the signal format Q4.12, so 4096 is 1.0. A decision is made
from the sign and the magnitude of each component, and a component of 0 counts
as positive. The magnitude of -32768 is 32768. The decision takes the signs of
I and Q unless a rule below says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - Set
     - Rule on the magnitude v of one component
     - Decision magnitude
   * - QPSK
     - any
     - 2896
   * - 16-QAM
     - v < 2591, else
     - 1295, 3886
   * - 64-QAM
     - v < 1264, v < 2528, v < 3792, else
     - 632, 1896, 3160, 4424

The levels are round(k × 4096 / √10) and round(k × 4096 / √42) for odd k, and
the thresholds the same for even k, so every constellation has unit average
energy. The 8PSK decision uses both magnitudes a = \|I\| and b = \|Q\|. When
128 × b < 53 × a the decision is (±4096, 0) with the sign of I, when
128 × a < 53 × b it is (0, ±4096) with the sign of Q, and otherwise it is
(±2896, ±2896) with the signs of I and Q. The ratio 53/128 stands for
tan(22.5 degrees).

A magnitude exactly on a QAM threshold takes the outer level, so v = 1264
gives 1896 in 64-QAM and v = 2591 gives 3886 in 16-QAM. The SNR unit of the
output chapter puts the 64-QAM thresholds on the inner level instead.

A pilot decision is the QPSK point at 45 + 90 × m degrees, where the quadrant
index m = 2 × b1 + (b1 xor b0) follows from the bits b1 b0 of
``pilot_label``. The decision is (±2896, ±2896), with I negative when b0 is
1 and Q negative when b1 is 1.

Hierarchical 16-QAM decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The regions of the detector and classifier parameters chapter, in Q4.12, with
a = \|I\| and b = \|Q\|. The first matching row applies.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Region
     - Magnitudes (I, Q)
   * - a < 2591 and b < 2591
     - (1295, 1295)
   * - (a ≥ 4274 and b < 2591) or (a < 2591 and b ≥ 4274)
     - (2591, 2591)
   * - 2591 ≤ a < 4274 and b < 2888
     - (4096, 0)
   * - (a < 2591 and 2591 ≤ b < 4274) or (2591 ≤ a < 2888 and 2888 ≤ b < 4274)
     - (0, 4096)
   * - otherwise
     - (3886, 3886)

Nested 64-QAM decision
~~~~~~~~~~~~~~~~~~~~~~

The rule of the detector and classifier parameters chapter, in Q4.12. With
a = \|I\| and b = \|Q\|, let L = max(a, b) and S = min(a, b), and form the
radius estimate in units of 2\ :sup:`-9` of the signal format:

.. math::

   \rho = \max(512 L,\ 473 L + 196 S,\ 362 L + 362 S)

The ring index k (0 to 8) is the number of ring limits T\ :sub:`j` in the
table below with ρ ≥ 512 × T\ :sub:`j`. Within ring k the axis sector test
compares S with L, strictly, and gives the decision magnitudes on the L side
and the S side.

.. list-table::
   :header-rows: 1
   :widths: 10 18 22 24 26

   * - k
     - Limit T\ :sub:`k+1`
     - Axis sector
     - In the sector (L, S)
     - Otherwise (L, S)
   * - 0
     - 1432
     - none
     -
     - (632, 632)
   * - 1
     - 2318
     - 4 × S < 3 × L
     - (1999, 0)
     - (1264, 1264)
   * - 2
     - 2924
     - none
     -
     - (1896, 1896)
   * - 3
     - 3421
     - 4 × S < 3 × L
     - (3223, 0)
     - (1896, 1896)
   * - 4
     - 4038
     - 32 × S < L
     - (3685, 0)
     - (2528, 2528)
   * - 5
     - 4597
     - 2 × S < L
     - (4469, 0)
     - (3160, 3160)
   * - 6
     - 5076
     - 32 × S < L
     - (4813, 0)
     - (3160, 3160)
   * - 7
     - 5791
     - 32 × S < L
     - (5437, 0)
     - (3792, 3792)
   * - 8
     -
     - none
     -
     - (4424, 4424)

When a ≥ b the L-side magnitude goes to I and the S-side magnitude to Q,
otherwise the other way round. The decision takes the signs of I and Q. The
axis magnitudes are round(4096 × r / √42) for the ring radii r = √10, √26,
√34, √50, √58 and √74, and the limits are
round(632.03 × (r\ :sub:`k` + r\ :sub:`k+1`) / 2 × 0.99039). Note that 1999,
3223, 3685, 4469, 4813 and 5437 are new decision magnitudes, which the e1
product must support.

Detectors
---------

With the derotated symbol w = (wI, wQ), the decision a = (aI, aQ), the
differences dI = wI - aI and dQ = wQ - aQ, and sgn(0) = 0, the detector
selected by ``configuration.detector`` computes X.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Detector
     - X
     - Error word E
   * - e1
     - aI × wQ - aQ × wI
     - clamp(⌊(X + 2\ :sup:`16`) / 2\ :sup:`17`\ ⌋)
   * - e2
     - wI × sgn(dQ) - wQ × sgn(dI)
     - clamp(⌊(X + 2\ :sup:`7`) / 2\ :sup:`8`\ ⌋)
   * - e3
     - sgn(wI) × dQ - sgn(wQ) × dI
     - clamp(⌊(X + 2\ :sup:`4`) / 2\ :sup:`5`\ ⌋)
   * - e4
     - aI × sgn(dQ) - aQ × sgn(dI)
     - clamp(⌊(X + 2\ :sup:`7`) / 2\ :sup:`8`\ ⌋)
   * - e5
     - sgn(wI) × sgn(dQ) - sgn(wQ) × sgn(dI)
     - X × 16

The clamp is to the 10-bit range [-512, 511]. E / 128 is therefore the
output of e1 and e3 in signal units (1.0 = unit symbol amplitude), rounded
half up, and the range covers ±4. For e2, e4 and e5, E / 128 is 1/8 of the
detector output, rounded half up, so e5 gives one of -32, -16, 0, 16 and 32
and \|E\| of e2 and e4 stays below 257. The e1 product is of two Q4.12 words,
hence the larger shift. The signs are chosen so that a positive E means that
the symbol lies counterclockwise of its decision, and the loop then increases
the derotation phase. Detector codes 5 to 7 select e3.

8PSK axis decisions in e3. The e3 row, that is E when e3 is selected or
substituted and E\ :sub:`3` whatever detector is selected, takes the
difference of an 8PSK decision on an axis, (±4096, 0) or (0, ±4096), against
the level D of the pass's power target in place of 4096:

.. code-block:: text

   k = (gain_target + 8) >>> 4              -8 .. 8, formed in 9 bits
   D = floor(4096 * 2^(k/4) + 1/2)          1024 1218 1448 1722 2048 2435 2896 3444 4096
                                            4871 5793 6889 8192 9742 11585 13777 16384
                                            for k = -8, -7, ..., 8

For a symbol of amplitude A near the I axis, e3 = sgn(wI) × wQ - sgn(wQ) ×
(wI - aI) holds the term (aI - A) × sgn(wQ), whose sign follows the noise on
Q. With aI = 4096 below unit energy that term grows as the target falls and
its noise with it, so the variance of the e3 output no longer shrinks with the
level as the lock detector assumes, and the loop takes that noise on every
axis symbol. Above unit energy the term changes sign and pushes the loop away
from zero, and an 8PSK carrier at 20 dB and a target of 32 or 64 then never
reaches phase lock (a run of the bit-accurate model with D held at 4096 and
everything else of this chapter, outside ``make test``). With aI = D the term stays within the ±9 % by which
the level can differ from D after the target is rounded to half octaves, as
at unit energy. D replaces 4096 in this difference alone. The decision
itself, which the classifier shares, the other rows, the e1 product and the
sign pair keep 4096, and so does the (4096, 0) point of the hierarchical
16-QAM decision. QPSK, the diagonal 8PSK decisions and the pilot decision
have equal magnitudes on both components, which cancel from e3, so they need
no level. The QAM decisions keep their fixed levels, which hold at a target
of 0 only. From a target of -8 to 7, D = 4096 and nothing changes.

The derotator's error queue takes E clamped to [-255, 255], a 9-bit queue
word (``loop_error_t``, ``LOOP_ERROR_WIDTH``), and the loop update uses that
word. The status report, the S-curve sums and the lock detector keep the
10-bit E. The clamp changes only words beyond ±255, about ±2 signal units for
e1 and e3. On the runs of the accuracy targets (b) and
(c) no error word reaches the clamp (``make test-targets``, see the context
chapter), so it changes no loop output there.

A pass of a blind channel (``constellation_mode`` is ``MODE_BLIND``) with
detector e2, e4 or e5 selected computes the e3 row instead, with the decision
of its decision mode and without the 1/8 scale. Every other pass computes
the selected row.

Every pass also forms the e3 error word E\ :sub:`3` of the same symbol and the
same decision (the row e3 above). It feeds the lock detector, whatever
detector is selected, and equals E when e3 is selected or substituted.

Sign pairs
----------

The I/Q corrector adapts its coefficient from the sign pair (a\ :sub:`re`,
a\ :sub:`im`) of every symbol, which the I/Q imbalance corrector chapter
defines on the decision ŝ and the difference ε = y - ŝ. The phase detector
forms the pair from the derotated symbol y of the pass and the full decision
of the symbol's constellation. On a blind channel that constellation is
``class_constellation`` of the flags, whether ``class_applied`` is set or
not, and on every other channel it is the configured one (QPSK for the unused
codes). The full decision is used whatever decision the error word takes, so
a pilot, a symbol decided with the hierarchical or nested rule and a symbol on
which the loop coasts all give the pair of their full decision. The 8PSK axis
decisions have a zero component, so each part of the pair can take every
value from -2 to 2.

The pair leaves at s2 in ``iq_signs_t`` with the channel of the pass and the
lock state L that the pass read from the lock detector's bank, for every
symbol pass, including pilots, coasting symbols and passes with
``loop_hold``. The frame sync decides which pairs it sums.

Detectors on blind channels
---------------------------

A blind channel runs every detector at the gains you program, and its
payload constellation changes without notice, so the loop gains cannot be
matched to the detector gain Ke of each frame. Two rules keep every detector
selection in phase lock at the default gains (0x26 and 0x2E): the 1/8 scale
of e2, e4 and e5, and e3 in place of e2, e4 and e5 on a blind channel. The
lock detector takes the e3 output on every channel. The figures below come
from the floating-point model with ``python3 dv/model/detector_study.py`` and
the section named in each table, at the operating points of the blind tests
(QPSK 10 dB, 8PSK 14 dB, 16-QAM 17 dB, 64-QAM 23 dB) and 6 dB higher. Ke is
the slope of the S-curve at zero in signal units per radian. BL·Ts is that
of the linearized loop in which the error of symbol n turns symbol n+4, and
it follows Ke × α.

.. list-table:: Detector gain Ke at the operating points (``gains``)
   :header-rows: 1

   * - Payload
     - Detector
     - QPSK decision
     - Full decision
     - Hierarchical or nested
     - BL·Ts, unscaled
     - BL·Ts, scaled
   * - QPSK
     - e1, e3
     - 0.98, 1.38
     - 0.98, 1.38
     -
     - 4.2, 5.6 × 10\ :sup:`-3`
     -
   * - QPSK
     - e2, e4, e5
     - 3.53, 3.54, 5.01
     - 3.53, 3.54, 5.01
     -
     - 1.4, 1.4, 2.0 × 10\ :sup:`-2`
     - 2.4, 2.4, 3.0 × 10\ :sup:`-3`
   * - 8PSK
     - e1, e3
     - -1.17, -1.65
     - 0.91, 1.08
     -
     - 3.9, 4.5 × 10\ :sup:`-3`
     -
   * - 8PSK
     - e2, e4, e5
     - -0.52, -1.15, -1.63
     - 5.39, 5.39, 6.38
     -
     - 2.2, 2.2, 2.7 × 10\ :sup:`-2`
     - 3.2, 3.2, 3.6 × 10\ :sup:`-3`
   * - 16-QAM
     - e1, e3
     - 0.88, 1.24
     - 0.98, 1.23
     - 1.19, 1.57
     - 4.2, 5.0 × 10\ :sup:`-3`
     -
   * - 16-QAM
     - e2, e4, e5
     - -0.41, 0.17, 0.25
     - 7.92, 7.91, 10.04
     - 5.08, 4.74, 6.73
     - 3.6, 3.6, 5.0 × 10\ :sup:`-2`
     - 4.2, 4.2, 5.1 × 10\ :sup:`-3`
   * - 64-QAM
     - e1, e3
     - 0.85, 1.20
     - 0.96, 1.19
     - 0.92, 1.19
     - 4.1, 4.9 × 10\ :sup:`-3`
     -
   * - 64-QAM
     - e2, e4, e5
     - 1.14, 1.48, 2.09
     - 15.6, 15.6, 19.3
     - 3.97, 3.98, 5.63
     - 0.10, 0.10, 0.16
     - 7.6, 7.6, 9.3 × 10\ :sup:`-3`

The BL·Ts columns use the full decision. The detectors e2, e4 and e5 take
sgn of the decision difference, whose mean changes by about 2 × p(0) × a × θ
for a noise density p(0) at zero, so their Ke grows with Es/N0. On 64-QAM at
29 dB it reaches 31 (e2, e4) and 39 (e5). The loop then has a BL·Ts of 0.95
with e2 and e4 and does not settle with e5. The scale of 1/8 brings Ke
within 0.44 to 4.84 at every point of the table and 6 dB above it, so BL·Ts
stays between 2.4 × 10\ :sup:`-3` and 2.0 × 10\ :sup:`-2` and the damping
between 0.59 and 1.95.

The loop coasts over the 36 pilots and the classification window, 166
symbols in all, on its frequency integrator. The classifier's study assumed a
residual of at most 2 degrees rms over its window, and the loop has to be
back inside the first step of the full S-curve (45 degrees for QPSK, 22.5
for 8PSK, 16.88 for 16-QAM, 7.7 for 64-QAM) when the verdict applies. The
phase that builds up comes from the integrator's own jitter, which grows with
Ke × β, and from the plant's phase noise of 10\ :sup:`-6` rad² a symbol
(0.74 degree rms over the coast).

.. list-table:: Phase error over the coast, 400 trials a row (``coast``), degrees
   :header-rows: 1

   * - Payload
     - Detector
     - Tracking rms
     - Window rms
     - At position 165, rms and largest
   * - QPSK
     - e3
     - 1.40
     - 1.93
     - 2.29, 7.30
   * - QPSK
     - e5 unscaled, scaled
     - 3.25, 1.30
     - 4.46, 1.82
     - 5.24 and 14.79, 2.12 and 5.71
   * - 8PSK
     - e3
     - 1.06
     - 1.54
     - 1.84, 6.43
   * - 8PSK
     - e5 unscaled, scaled
     - 3.01, 1.16
     - 4.08, 1.70
     - 4.81 and 14.41, 2.01 and 6.13
   * - 16-QAM
     - e3
     - 0.74
     - 1.13
     - 1.38, 3.97
   * - 16-QAM
     - e5 unscaled, scaled
     - 2.56, 0.88
     - 3.80, 1.31
     - 4.49 and 16.82, 1.59 and 4.74
   * - 64-QAM
     - e3
     - 0.48
     - 0.85
     - 1.08, 2.89
   * - 64-QAM
     - e2 unscaled, scaled
     - 1.64, 0.53
     - 2.25, 0.88
     - 2.68 and 8.71, 1.11 and 3.31
   * - 64-QAM
     - e5 unscaled, scaled
     - 2.26, 0.62
     - 3.13, 1.00
     - 3.70 and 12.72, 1.24 and 3.99

Unscaled, e2, e4 and e5 leave 2.1 to 4.5 degrees rms over the window, and
their worst trials end the coast beyond the first step of the 64-QAM S-curve
and within 0.1 degree of the 16-QAM one. Scaled, every detector stays within
0.25 degree rms of e3 over the window, at the operating points and 6 dB above
them. The scale is therefore enough for a channel whose decisions fit its
payload, which is every announced channel.

A blind channel's decisions do not always fit. Before the first winner, and
in a frame whose verdict is ambiguous while none is known, it decides with
the QPSK rule on a payload of any constellation. The first table shows that
e2, e4 and e5 then have a negative or nearly zero gain on 8PSK and 16-QAM,
because sgn of the decision difference follows the amplitude of the QAM point
and not its phase. No other decision that the block has serves every
payload (``rules``):

.. list-table:: Ke of e2, e4 and e5 by decision rule, lowest over the four payloads (``rules``)
   :header-rows: 1

   * - Decision rule
     - e2
     - e4
     - e5
   * - QPSK
     - -0.52
     - -1.15
     - -1.62
   * - 8PSK
     - -3.80
     - -3.70
     - -4.67
   * - 16-QAM full
     - -3.99
     - -3.98
     - -5.63
   * - 64-QAM full
     - -2.81
     - -2.81
     - -3.59
   * - 16-QAM hierarchical
     - -2.09
     - -1.36
     - -3.10
   * - 64-QAM nested
     - 2.76
     - 2.47
     - 2.91

The nested rule has a positive gain on every payload, but its pull-in on
16-QAM is poor. From a random phase, the loop at the default gains with the
scale of 1/8 ends 3,000 symbols later within 3 degrees in 83.0 % (e2),
87.2 % (e4) and 40.8 % (e5) of 400 trials at 17 dB, and beyond 10 degrees in
2.0 %, 1.2 % and 25.0 % (``pullin``). The e3 detector with the QPSK decision
ends within 3 degrees in 97.8 % and never beyond 10 degrees. On 8PSK the QPSK
decision holds every detector near 22.5 degrees, which the frame sync
removes with its phase step at the next pilot block.

After an ambiguous verdict with a known constellation, and after a wrong
verdict, a blind channel decides the rest of the frame (positions 166 to
1,475) with a constellation that is not its payload's. The block cannot tell
these frames from the others, because only the winner is stored. Where e3
still holds the loop under such a decision, the scaled e2, e4 and e5 do not
(``stale``, 400 trials from 0 degrees, phase at position 1,475):

.. list-table:: Payload decided with another constellation (``stale``), degrees
   :header-rows: 1

   * - Payload, decision
     - e1 rms
     - e3 rms
     - e2, e4, e5 rms
     - Beyond 7.7, e3 and e2, e4, e5
   * - 64-QAM at 23 dB, 16-QAM
     - 0.93
     - 1.12
     - 6.76, 6.56, 7.02
     - 0 %, and 29.0, 29.5, 32.8 %
   * - 16-QAM at 17 dB, QPSK
     - 1.92
     - 2.20
     - 10.63, 7.03, 7.78
     - 0.2 %, and 71.8, 29.2, 31.5 %
   * - 64-QAM at 23 dB, QPSK
     - 2.48
     - 2.99
     - 2.47, 2.43, 2.86
     - 2.0 %, and 0.2, 0.8, 1.5 %
   * - 16-QAM at 17 dB, 64-QAM
     - 10.70
     - 11.90
     - 11.45, 11.26, 16.43
     - 98.2 %, and 95.0, 95.2, 98.5 %
   * - QPSK at 10 dB, 64-QAM
     - 5.68
     - 5.55
     - 9.37, 9.09, 9.34
     - 16.8 %, and 41.5, 39.0, 44.0 %

A blind channel therefore cannot track with e2, e4 or e5 under the decisions
that the block can give it, and it forms e3 on every symbol when one of them
is selected. e1 behaves like e3 in every case above and is kept. The last
two rows fail for every detector and are listed in the README's known
issues.

The lock thresholds of the parameter chapter were set on the e3 output. The
clipped output of e2, e4 and e5 has a variance of 0.47 to 0.70 at zero phase
error and at every operating point, 2 to 40 times T\ :sub:`enter`, so a
channel with one of them never locked. The lock detector therefore takes
E\ :sub:`3`. The clipped e1 output has half the variance of e3, so e1 met the
thresholds at larger phase errors than θ\ :sub:`T`, and it also takes
E\ :sub:`3` now.

Failing runs
~~~~~~~~~~~~

With the unscaled detectors and without the e3 rules of this section,
``top_blind_detectors`` and ``top_blind_detectors_high`` (seed 88, four blind
channels with e1, e2, e4 and e5, each cycling QPSK, 8PSK, 16-QAM and 64-QAM)
went wrong first in the frame that carries the
frequency handoff. Its payload is 16-QAM and no constellation is known, so
it is decided with the QPSK rule. The phase error below was measured on the
derotated symbols of the bit-accurate model (``python3
dv/model/run_model.py <run> --trace <run>/symbols.txt`` after
``make JOBS=2 build/top/top_blind_detectors/result``, then the ``run``
section), with the fourth power of the last 300 payload symbols and of the
last 64 window symbols.

.. list-table:: First failure, seed 88
   :header-rows: 1

   * - Run, detector
     - End of the 16-QAM payload under the QPSK decision (deg)
     - End of the next window, 64-QAM (deg)
     - First verdict
   * - operating points, e1
     - 1.9
     - -5.8
     - 64-QAM, right
   * - operating points, e2
     - 13.7
     - 5.5
     - ambiguous
   * - operating points, e4
     - -16.3
     - -17.2
     - ambiguous
   * - operating points, e5
     - -11.1
     - -15.7
     - ambiguous
   * - 6 dB higher, e2
     - 13.1
     - 14.9
     - 16-QAM, wrong
   * - 6 dB higher, e4
     - 28.5
     - -0.7
     - 64-QAM, right
   * - 6 dB higher, e5
     - -13.4
     - -16.4
     - ambiguous

The later errors come from tracking with the full decision of a known
constellation at the unscaled gain. At the operating points the e5 channel
enters the window of a 16-QAM frame at -7.6 degrees and calls it 64-QAM, and
6 dB higher it enters a 16-QAM window at -6.4 degrees and calls it QPSK.
The e2, e4 and e5 channels never reported phase lock in either run.

Lock detector
-------------

The lock detector keeps an exponential average M of the clipped e3 output
E\ :sub:`3` and an average S of its square per channel, and takes
V = S - M\ :sup:`2` as the variance of the detector (thesis, section 3.7,
VBLD). A channel becomes locked only after eight ticks of 64 symbols in which
both the mean and the variance stay low. It loses the lock when the variance
is high at three ticks in a row with no lower variance in between, so a short
noise burst does not hand a hierarchical channel back to its acquisition
decisions. The mean follows the S-curve and so measures the phase error
itself, which the variance alone cannot do under full decisions, where every
symbol of a QPSK channel gives the same error at any phase error and a QAM
channel beyond the first discontinuity of its S-curve gives small errors.
The thresholds and the angles that they guarantee are given in the detector
and classifier parameters chapter. The mean of the hierarchical and nested
errors is averaged four times longer than the others, because their
self-noise is large.

Context
~~~~~~~

The context is ``lock_ctx_t`` in its own ``jd_ctx_bank`` of 26 bits, which is
``LOCK_CONTEXT_BUDGET``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``mean``
     - 10
     - signed mean M of the clipped error, units of 2\ :sup:`-10`
   * - ``moment``
     - 12
     - unsigned second moment S, units of 2\ :sup:`-12`
   * - ``locked``
     - 1
     - lock state L
   * - ``count``
     - 3
     - C, quiet ticks while unlocked, loud ticks while locked

The bank's clear word is the default context M = 0, S = 4095, L = 0 and
C = 0, so a read after reset or a channel clear returns it. The full second
moment makes the first symbols of a channel look unlocked.

Update
~~~~~~

Every symbol pass reads the channel's word (M, S, L, C) at s0. L selects the
decision of this symbol. The pass then computes the new word from E\ :sub:`3`
of this symbol and writes it at s5. Symbols on which the loop coasts (pilots under
frame lock and blind payload with ``class_window`` or ``coast`` set) and symbols with
``loop_hold`` set change nothing and write nothing, so an S-curve measured
through the loop hold keeps the decision set it started with, and a blind
channel keeps its lock state through the classification window and a held
payload. Any other blind
symbol under frame lock updates the word with the thresholds of
``class_constellation`` when ``class_applied`` is set, and with those of QPSK
when it is clear. The coast takes priority, so a held symbol, which has
``coast`` and ``class_applied`` set, writes nothing. A blind symbol without frame lock writes the default
context and reports no event. In the rules below, ⌊x⌋ is the floor and all values are integers.

1. Clip the e3 error: e = min(31, max(-31, ⌊E\ :sub:`3` × 2\ :sup:`n` / 4⌋)),
   with n of the power target (0 from a target of -56 up, see below), so
   e / 32 is the e3 output in signal units at unit energy, limited to
   ±31/32. The thresholds were set on the e3 output, so they hold for every
   selected detector.
2. Judge the old word: V = S - ⌊M\ :sup:`2` / 256⌋ in units of
   2\ :sup:`-12`. The pass is quiet when V < T\ :sub:`enter` and
   \|M\| < T\ :sub:`mean`, and loud when V ≥ T\ :sub:`leave`.
3. Move the lock state. A tick is a symbol whose ``symbol_count`` is a
   multiple of 64.

   * L = 0: a pass that is not quiet sets C = 0. A quiet tick with C = 7
     sets L = 1 and C = 0 (lock acquired). Any other quiet tick increments
     C, and a quiet pass that is not a tick leaves C alone.
   * L = 1: a pass that is not loud sets C = 0. A loud tick with C = 2 sets
     L = 0 and C = 0 (lock lost). Any other loud tick increments C, and a
     loud pass that is not a tick leaves C alone.

   C never exceeds 7, so it is kept in 3 bits.

4. Smooth, rounding half up. The mean uses the shift k = 8 (a time constant
   of 256 symbols) when the pass uses the hierarchical or nested decision
   (``hierarchical`` set on a 16-QAM or 64-QAM channel and L = 0), and k = 6
   otherwise. The second moment always uses the shift 6:
   M' = min(511, max(-511, M + ⌊(32 × e - M + 2\ :sup:`k-1`) / 2\ :sup:`k`\ ⌋))
   and S' = S + ⌊(4 × e\ :sup:`2` - S + 32) / 64⌋.
5. Restart the averages when the decision set changes. On lock acquired,
   M' = 0 and S' = 0. On lock lost, M' = 0 and S' = 4095.

L and k in steps 2 to 4 are those of the old word. S stays within 0 to 4095.
The saturation of M at ±511 (about ±0.5 signal units) only makes V larger
when the mean is already far above every T\ :sub:`mean`. The variance V of
the old word is judged, so the lock state written by symbol n depends on the
errors up to symbol n-1, and the decision of symbol n uses the state written
by symbol n-1 (or by the latest earlier symbol that wrote, after pilots and
held symbols). Step 5 exists because the variance of the hierarchical
decision is above T\ :sub:`leave` of the full one. Without the restart the
channel would lose the lock within 192 symbols after it gained it.

The thresholds are selected by the pass's constellation
(``class_constellation`` for a classified blind pass, codes 5 to 7 as QPSK)
and by whether the channel uses hierarchical decisions before lock
(``hierarchical`` set on a 16-QAM or 64-QAM channel), from the table of the
detector and classifier parameters chapter.

The table's thresholds hold at unit symbol energy. The e3 output, its mean and
its deviation grow with the symbol amplitude, so below the unit level a
carrier that turns through every phase would look quiet, and above it a
locked one would look loud. Every pass therefore brings its error and its
thresholds to the level of its ``gain_target`` t (a signed log\ :sub:`2` of
the mean power in Q3.5, as the gain control chapter gives), rounded to half
octaves of power, and only downward. It takes the error n whole octaves of
amplitude larger (step 1) and scales the thresholds by the remaining k half
octaves of power:

.. code-block:: text

   kL     = min(0, (gain_target + 8) >>> 4)         -8 .. 0, formed in 9 bits
   n      = (-kL) >> 2                              0 for kL = 0 .. -3, 1 for -4 .. -7, 2 for -8
   k      = kL + 4n                                 -3 .. 0
   R2(T)  = floor(T * sqrt(2) + 1/2)
   R4(T,q)= floor(T * 2^(q/4) + 1/2)
   shift(x, n) = x << n for n >= 0, x >> -n (floor) for n < 0

   T_enter', T_leave' = min(4095, shift(T, k/2))              k even
                      = min(4095, shift(R2(T), (k - 1)/2))    k odd
   T_mean'            = min(511, shift(R4(T_mean, k & 3), k >>> 2))

The second moment cannot settle much below 32 however small the error,
because its update S' = S + ⌊(4e\ :sup:`2` - S + 32) / 64⌋ stops where the
step rounds to zero. Thresholds scaled by a whole kL of -8 would be 1/16 of the
table's, and the 8PSK entry threshold of 287 would fall to 17, under that
floor, so an 8PSK carrier at a target of -105 or below could never lock. With
the error taken 2\ :sup:`n` larger the thresholds are scaled by k alone, to at
least 0.35 of the table's (101 for 8PSK). A target from -8 up gives kL = 0,
n = 0 and the table's values, and a target from -56 up the thresholds of the
rule without n. Above unit energy
the table applies unscaled, because the error is clipped at 31/32 of a signal
unit, so a scaled T\ :sub:`leave` could lie beyond every variance that the
clipped error can reach and a locked channel would never lose its lock. The scaled constants are
R2(T) = 1158, 2028, 406, 550, 144, 464, 1274, 68 and 1273 for the variance
thresholds T = 819, 1434, 287, 389, 102, 328, 901, 48 and 900, and for the
mean thresholds:

.. list-table::
   :header-rows: 1

   * - T\ :sub:`mean`
     - R4(T, 1)
     - R4(T, 2)
     - R4(T, 3)
   * - 200
     - 238
     - 283
     - 336
   * - 130
     - 155
     - 184
     - 219
   * - 100
     - 119
     - 141
     - 168
   * - 48
     - 57
     - 68
     - 81

Above unit energy a carrier's error is larger against the table, so a
channel there can reach phase lock later or not at all, as in release 1.1.
QAM decisions use fixed thresholds in any case, so only the QPSK and 8PSK
modes are meant for a target other than 0.

The judgement of step 2, quiet or not, is also formed for every symbol pass
whose word is read, whether or not the pass writes it. A pilot pass under
frame lock decides with the pilot decision, not the hierarchical or nested
one, so it is judged with the thresholds of the constellation's full
decision. The word is settled when the pass judges it quiet and either
judges it with the thresholds of a full decision set (every set but the
hierarchical and nested ones, which apply while L = 0) or finds its count C
at least 4 (bit 2 of C set), that is after at least four quiet ticks in a
row. The settled judgement goes to the frame sync with the pass
at Y14 (``detector_frame_settled_s4`` of the phase detector, s4 being Y14),
where the frequency estimator uses it at position 36 (frequency acquisition
chapter, Settled loop).

Loss and bursts
~~~~~~~~~~~~~~~

A locked channel whose variance V reaches T\ :sub:`leave` and stays there
loses the lock at the third tick from that pass on, 128 to 191 symbol
passes later. Passes that write nothing (pilots under frame lock, loop
hold) are not counted, and a tick that falls on one of them is skipped. V
reaches T\ :sub:`leave` within a few symbols of a loss of carrier or of a
jump to a phase error of 45 degrees, so you can expect the loss event within
200 written symbols of such a change. A slip of a whole quadrant leaves the
variance of the full decision low once the loop has settled, and is reported
by the slip detection of the frame sync instead.

A burst that keeps V at or above T\ :sub:`leave` for at most 128 passes in
a row never costs the lock, because a pass below T\ :sub:`leave` clears C.
A clipped error (\|e\| = 31) moves S by ⌊(3844 - S + 32) / 64⌋, and S then
falls back by a factor of 63/64 a symbol. For the tightest set (64-QAM,
T\ :sub:`leave` = 102) with S below 70 before the burst, which holds at
20 dB and above, a burst of up to five symbols at any noise level therefore
keeps the lock, and bursts from six clipped symbols on can cost it,
depending on where the ticks fall.

Limits
~~~~~~

A loss is still judged on the variance alone, so a phase jump that leaves the
variance of the full decision low is not reported as a loss. This is the
case for QPSK at any jump below 45 degrees and for 16-QAM and 64-QAM jumps
into the false zeros of their full S-curves at high Es/N0. The lock angles
hold from 20 dB up. Below 20 dB the slope of the S-curve falls, so a channel
can be declared locked at a larger phase error, and a 16-QAM channel without
hierarchical decisions may not reach lock at 17 dB. A blind channel has a
lock state only while it is classified, because the variance detector needs
the constellation. When the winner changes from one frame to the next, the
lock state carries over, and the new constellation's thresholds take the
channel out of lock at the third loud tick if its decisions do not fit.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - decision mode, magnitudes, the acquisition and the full decision, lock
       bank read
   * - s1
     - lock state L from the bank, differences, signs and the two terms of
       the detector in use and of e3 for both decisions, then the pairs that
       L selects, and the sign pair of the full decision
   * - s2
     - X, X\ :sub:`3` and their rounding constants, M\ :sup:`2`, sign pair
       output with L
   * - s3
     - shift and clamp to E and E\ :sub:`3`, clipped e and e\ :sup:`2`,
       variance V and \|M\| against the thresholds
   * - s4
     - error write, status report and phase lock flag, new lock state and
       averages
   * - s5
     - lock bank write and lock event

The error of symbol n is written at Y14, which is 14 cycles after the
derotator's queue read of symbol n, within the 16 cycles that the queue
allows. The lock bank is written at R+5, the latest stage that the bank
allows at the four-cycle spacing. The two multipliers of the unit are
\|M\| × \|M\| (9 by 9 bits) and \|e\| × \|e\| (5 by 5 bits).

Assertions
----------

The checker ``jd_phase_detector_checker`` is bound into every
``jd_phase_detector`` and ``jd_lock_detector_checker`` into every
``jd_lock_detector``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Rule
   * - ``write_per_symbol``
     - a symbol pass at s0 gives exactly one error write 4 cycles later, with
       its channel and symbol count, and no other write happens
   * - ``status_matches_write``
     - the status report carries the same channel as the write, and the
       write carries the report's E clamped to [-255, 255]
   * - ``e5_values``
     - with e5 selected on a channel that is not blind, E is one of -32,
       -16, 0, 16, 32
   * - ``scaled_range``
     - with e2 or e4 selected on a channel that is not blind, \|E\| ≤ 256 in
       the status report
   * - ``lock_takes_e3``
     - with e3 selected, or e2, e4 or e5 on a blind channel, the error that
       the lock detector takes equals E before the coast zeroes it
   * - ``coast_zero``
     - a pilot under frame lock, or a blind payload symbol under frame lock
       with ``class_window`` or ``coast`` set, writes E = 0
   * - ``lock_with_write``
     - the phase lock output is asserted only with an error write
   * - ``iq_pair_per_symbol``
     - a symbol pass at s0 gives exactly one sign pair 2 cycles later, with its
       channel, and no other pair is presented
   * - ``iq_pair_range``
     - both parts of a presented sign pair lie within -2 to 2
   * - ``write_follows_read``
     - every symbol pass that neither coasts nor is held writes the lock bank
       of its channel 5 cycles later, and nothing else writes it
   * - ``written_state_range``
     - a written word has \|M\| ≤ 511, C < 8, and C < 3 while locked
   * - ``blind_default``
     - a blind pass without frame lock that writes the lock bank writes the
       default context
   * - ``event_matches_state``
     - an event comes with a write of its channel, exactly one of acquired
       and lost, and the restarted averages of step 5

Verification
------------

The unit testbench ``dv/unit/phase`` drives every constellation point, turned
by phase offsets across the whole circle, with no noise, through every
detector and every decision set, the hierarchical and nested ones included.
Each error word and phase lock flag must equal an integer model of this
chapter (``dv/unit/lock/tb_lock_model_pkg.sv``), each queue word must equal
the model's error word clamped to [-255, 255], with clamps at both limits in
the sweeps, and each error word must lie
within one LSB of the same detector computed in real arithmetic (scaled by 1/8
for e2, e4 and e5) from the exact
constellation and the real thresholds (2, 2.23 and 3.3 in 16-QAM units, the
true radius estimate, ring limits and sector slopes in 64-QAM units), except
for points within 3 signal LSBs of a decision boundary or a sign change. The
mean of the error words over the points (the S-curve) must lie within 1/128
of the real S-curve at every angle with no such point. Every channel is
cleared before these sweeps, and during them one channel is cleared halfway
between its passes whenever ``CLEAR_SPAN`` allows, in a cycle without a pass.
Each channel is therefore cleared at least once in 50 of its passes, far
fewer than the eight ticks of 64 symbols that a lock needs, so none reaches
lock. The lock detector takes E\ :sub:`3` rather than E, which only the lock
sweeps below can tell apart, so they must include channels with e1 and announced channels with
e2, e4 and e5 whose lock events differ between the two inputs.

The first step of the e3 S-curve beyond 0.1 degrees, in steps of 0.02
degrees, must lie within 0.03 degrees of the value in the detector and
classifier parameters chapter in real arithmetic, and the design's step within
0.03 degrees of the real one, on both sides of zero. The nested S-curve must
also be odd and continuous through zero: between -1 and +1 degree no step
may exceed 1/128 in the design, and the values at ±θ must agree within 1/128.

.. list-table::
   :header-rows: 1

   * - Decision
     - Required (deg)
     - Real arithmetic (deg)
     - Design (deg)
   * - 16-QAM full
     - 16.88
     - 16.88
     - 16.88
   * - 16-QAM hierarchical
     - 26.41
     - 26.42
     - 26.40
   * - 64-QAM full
     - 7.70
     - 7.70
     - 7.72
   * - 64-QAM nested
     - 18.43
     - 18.44
     - 18.44

The figures are from seed 1, the same on both sides of zero. From -1 to +1
degree the nested S-curve showed no step in either arithmetic. Every error
word of the sweeps matches the integer model except those of e1 with nested
decisions (see the README's known issues).

Pilot and blind decisions, symbols on and beside every threshold of the full,
hierarchical and nested decisions, both clamp limits and passes without a
symbol are checked as well.

Every sign pair of these sweeps must equal a reference written from the I/Q
imbalance corrector chapter on the integer full decision of the model, with
its channel and the lock state of the model, two cycles after its pass, and
the sweeps must give each part every value from -2 to 2. A further sweep
drives every point of each constellation, announced and as a classified
blind pass, with a conjugate image y = s + v·s\ :sup:`*` of magnitude 0.01
and 0.03 at 24 angles and no noise. Each pair whose differences and decision
lie at least 3 signal LSBs from a sign change or a boundary must equal the
pair in real arithmetic, and the mean pair over the constellation must point
within 45 degrees of v, in the design and in real arithmetic. The largest
angles on seed 1 are 37.5 degrees for QPSK, 19.1 for 8PSK and 16-QAM and 9.5
for 64-QAM, the same in both. The loop is then closed through the real
derotator, and every constellation must lock within 1 degree (modulo its
symmetry) from several initial phases and small frequency offsets, and
report phase lock. The hierarchical 16-QAM runs start at 25 and -24 degrees
and the nested 64-QAM runs at 15 and -20 degrees, beyond the first step of
the full decision.

The 8PSK axis level is swept at one target of each k from -8 to 8 and at
the targets -8, -9, -24, -25, 7, 8 and 127. 8PSK symbols on each axis and 0.3
to 21 degrees beside it, at 0.9 to 1.1 times the amplitude of the target, run
announced and as classified blind passes through every detector. Each error
word must equal the integer model and lie within one LSB of real arithmetic
in which the e3 row takes an axis decision at 2\ :sup:`k/4` and every other
row at 1, except for points within 3 signal LSBs of a sign change. The
model's D must equal the table at every k, and the level must change some e3
words at every k but 0 and none at k = 0. Symbols of the hierarchical 16-QAM
regions of (4096, 0) and (0, 4096) and QPSK symbols run at the same targets
and must keep their decisions.

Blind channels are swept on all 64 channels for ten frames of 300 symbols,
each frame with a random payload constellation and a phase offset of up to 2
degrees. Three frames in four are classified: their window starts at position
36 and ends where the verdict applies, at a random position from 36 to 179,
and one verdict in eight has no winner. Half of the frames whose verdict has
no winner while a constellation is known are held, with ``coast`` set from the
verdict to the frame end. The other frames have no window. A channel has no
known constellation until its first winner, and its flags follow the rules of
the constellation classifier chapter. In one frame of five the phase of every
symbol is random within ±60 degrees instead, and one frame in ten has no frame
lock. The odd channels set ``hierarchical``, and one pass in ten has
``loop_hold`` set. Every error word, phase lock flag and lock event must equal
the integer model, the window and held symbols must give 0, and the sweep must
contain window symbols, held symbols, symbols tracked with the QPSK decision
under frame lock, classified symbols, classified QAM symbols decided with full
decisions after lock, and at least one lock acquired and one lost. Passes that
are not blind carry random class fields and a random ``coast``, which must not
change their decisions.

The unit testbench ``dv/unit/lock`` has two parts. The first holds the phase
error of 48 channels at once, one decision set, Es/N0 and angle per channel,
and runs each for 4,000 symbols after a channel clear. It covers every
decision set of the threshold table at 20 and 30 dB and at the angles 0, 1,
θ\ :sub:`L`, θ\ :sub:`T` - 1, θ\ :sub:`T`, θ\ :sub:`T` + 5 degrees, the
hang-up angle (45 degrees, 22.5 for 8PSK) and 10 degrees short of it, over two
seeds. At 35 degrees the QPSK mean saturates. Every error word,
phase lock flag and lock event must equal the integer model, no channel at or
above θ\ :sub:`T` may acquire lock, and every channel at or below
θ\ :sub:`L` must acquire it within 2,000 symbols.

The second part interleaves a 16-QAM channel at 20 dB and a 64-QAM channel at
25 dB, both with hierarchical decisions, each at the four-cycle spacing, with
pilot blocks under frame lock. The phase error is synthetic (a decay from 30
and -15 degrees, a 45 degree jump, a return). Every error word, phase lock
flag and lock event must equal the integer model, and the events must fall
in these windows of symbols.

.. list-table::
   :header-rows: 1

   * - Case
     - Required
   * - acquisition from 30 and -15 degrees
     - lock acquired between symbols 448 and 3,000
   * - 3,000 symbols of tracking
     - no loss, and decisions that differ from the hierarchical ones
   * - noise burst at 0 dB for 4 symbols
     - no loss
   * - noise burst at 0 dB for 300 symbols with ``loop_hold`` set
     - no loss, lock state unchanged
   * - 45 degree jump on both channels
     - loss within 128 to 400 symbols
   * - the phase decays back
     - lock again within 448 to 3,000 symbols
   * - noise burst at 0 dB for 300 symbols on the 16-QAM channel
     - loss within 128 to 300 symbols, lock again 448 to 3,000 symbols after
       the burst, the other channel unchanged
   * - channel clear
     - the channel restarts unlocked and locks again within 448 to 2,000
       symbols
   * - blind mode
     - the state returns to the default context
   * - V exactly on T\ :sub:`enter` with ticks counted
     - not quiet, the count restarts
   * - V held above T\ :sub:`leave` over two ticks, then below it
     - two loud ticks counted, no loss, the count restarts
   * - V exactly on T\ :sub:`leave` with loud ticks counted
     - loud, the count is kept, and goes on at a tick

For the last three cases a third channel is driven with symbols of the inner
16-QAM square whose error words the testbench chooses, so that the model's
variance lands exactly on each threshold or stays at the level chosen.

A third part drives the power target. The testbench's integer model takes
the error 2\ :sup:`n` larger and scales the thresholds by k, from real
arithmetic, and every threshold is checked against the table for every
target from -128 to 127 and every decision set. At one target of each half
octave from -8 to 8, each decision set is steered onto each scaled threshold
and one below it while ticks are counted, and random phase errors run at both
ends of every half octave. A QPSK carrier turning by 0.022 cycle per symbol
at targets of -32, -48, -64, 24, 72 and 127 must never reach phase lock, and the same carrier held at 3 degrees must lock
within 2,000 symbols at the targets below unit energy. So must an 8PSK
carrier at 20 dB held at 3 degrees at the targets 0, -57, -105, -121 and
-128, where thresholds scaled by the whole kL would lie under the floor of
the second moment.

QPSK channels driven with one E\ :sub:`3` word of alternating sign show the
octaves n of the clip. Each word gives e = ±7, or 7 and -8, which is quiet
at every k, or e = ±15, which is not, so the channel must lock or not as
follows.

.. list-table::
   :header-rows: 1

   * - Target
     - n
     - Words that lock
     - Words that never lock
   * - -56
     - 0
     - ±30
     -
   * - -57
     - 1
     - ±14
     - ±30
   * - -120
     - 1
     - ±15
     - ±30
   * - -121, -128
     - 2
     - ±7
     - ±15

Held passes judge a 16-QAM word at each count on its way to lock, and the
settled output must then follow the rule, as below. A coasting pilot judges
the same word with the full decision's thresholds.

.. list-table::
   :header-rows: 1

   * - Decision set and word
     - Required
   * - full, first quiet word (C = 0)
     - settled
   * - hierarchical, quiet with C = 0 to 3
     - not settled
   * - hierarchical, quiet with C = 4 to 7
     - settled

The settled judgement
that the phase detector hands to the frame sync is compared with the model
on every symbol pass, including passes under ``loop_hold``, coasting pilots
(judged with the full decision's thresholds) and blind passes, and a
directed case puts the variance where the scaled, the table's and the pilot
thresholds give different answers.
