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
with decision values and constants are sums of shifted copies.

A forced 16-QAM or 64-QAM channel with ``configuration.hierarchical`` set
acquires with the hierarchical decision of the thesis (section 3.7) or its
nested 64-QAM form, and tracks with full decisions. The variance-based lock
detector (``jd_lock_detector``, the VBLD of the thesis, section 3.7) watches
the detector output of every channel and makes the switch in both directions.
Its state is the phase lock flag that goes with every symbol to the output
section.

The detector takes ``rotated_pass_t`` and ``frame_flags_t`` at its stage s0
(Y10 of the symbol section) and writes the error at s4 (Y14). The lock
detector reads its context bank at s0 and writes it at s5 (Y15).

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

Every symbol pass (``valid`` and ``strobe`` set, ``drain`` clear) produces
one error write and one status report four cycles after it arrives. The error
write carries the pass's channel and symbol count. The status carries the
channel, ``loop_hold``, the error word and the frequency integrator
sign-extended to 32 bits, in units of 2\ :sup:`-31` cycle per symbol. The
phase lock output is asserted with the error write of a symbol whose channel
was locked (L = 1 below) when the symbol was decided. Other passes produce
none of these.

On a pilot symbol of a frame-locked channel (``frame_lock`` and ``pilot`` set)
the error word of the write and of the status is 0, whatever the decision
gives. The loop therefore coasts on its frequency integrator through the pilot
block, which the frame sync and the frequency estimator need, because both
measure the rotation and the frequency on the derotated pilots and assume that
the loop does not move there. An S-curve measured with LOOP_HOLD on a
frame-locked channel counts its pilot symbols with a zero error.

A blind channel (``constellation_mode`` is ``MODE_BLIND``) under frame lock
also coasts on its payload symbols until the classifier's verdict for the
frame applies (``class_applied`` clear). Their error word is 0 as well, so the
QPSK decision cannot pull the loop to a false phase while the classifier
scores the frame. From the symbol with ``class_applied`` set to the end of the
frame, the detector decides with ``class_constellation`` as if that
constellation had been configured, with hierarchical or nested decisions when
``hierarchical`` is set. A blind frame without a verdict, such as the frames
of a lock before its frequency handoff, coasts through its whole payload.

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
   * - ``constellation_mode`` is ``MODE_BLIND`` and ``class_applied`` clear
     - ``DECISION_BLIND``
     - QPSK (the error is 0 under frame lock)
   * - ``hierarchical`` set, 16-QAM or 64-QAM
     - ``DECISION_HIERARCHICAL``
     - hierarchical or nested while L = 0, full while L = 1
   * - otherwise
     - ``DECISION_FULL``
     - full, of the configured constellation

The constellation of a blind pass with ``class_applied`` set is
``class_constellation``, and the last two rows then apply to it. A blind
channel without frame lock carries no verdict, and its loop is pulled by the
QPSK decision. The unused ``constellation_mode`` codes 5 to 7 select the QPSK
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

The 2 × 2 blocks are decided first, and a block decision is refined to its
64-QAM point inside the fine windows. The first matching row applies.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Region
     - Magnitudes (I, Q)
   * - a < 2528 and b < 2528
     - block with centre c = 1264
   * - a ≥ 2528 and b ≥ 2528
     - block with centre c = 3792
   * - a ≥ 4424 or b ≥ 4424
     - (2528, 2528)
   * - a ≥ 2528
     - (3997, 0)
   * - otherwise
     - (0, 3997)

In a block, let r = \|a - c\| and s = \|b - c\|. When 316 < r < 948 and
316 < s < 948, each magnitude moves 632 from c toward its own side, to
c - 632 when it is below c and to c + 632 when it is above. Otherwise both
magnitudes are c. In the inner block this gives 632 or 1896, in the outer
block 3160 or 4424.

Note that the outer level 4424 equals the block threshold 4424. A symbol on
the outer column or row with the other component below 2528 is therefore
decided (2528, 2528) even without noise and at zero phase error, and the S-curve
steps at zero. The lock detector takes a locked channel to full decisions,
so this costs acquisition noise only.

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
     - clamp(⌊(X + 2\ :sup:`4`) / 2\ :sup:`5`\ ⌋)
   * - e3
     - sgn(wI) × dQ - sgn(wQ) × dI
     - clamp(⌊(X + 2\ :sup:`4`) / 2\ :sup:`5`\ ⌋)
   * - e4
     - aI × sgn(dQ) - aQ × sgn(dI)
     - clamp(⌊(X + 2\ :sup:`4`) / 2\ :sup:`5`\ ⌋)
   * - e5
     - sgn(wI) × sgn(dQ) - sgn(wQ) × sgn(dI)
     - X × 128

The clamp is to the 10-bit range [-512, 511]. E / 128 is therefore the
detector output in signal units (1.0 = unit symbol amplitude), rounded half
up, and the range covers ±4. The e1 product is of two Q4.12 words, hence the
larger shift. The signs are chosen so that a positive E means that the symbol
lies counterclockwise of its decision, and the loop then increases the
derotation phase. Detector codes 5 to 7 select e3.

Lock detector
-------------

The lock detector keeps an exponential average of the detector output and of
its square per channel, and takes their difference as the variance of the
detector. The variance is smallest at lock and much larger near 45 degrees
(thesis, section 3.7, VBLD), and it stays so at every Es/N0 of interest,
which is why one threshold per decision set serves every SNR. A channel is
declared locked after about 256 symbols of low variance and unlocked after
16 symbols of high variance. The thresholds differ before and after lock,
because the full decisions that a locked QAM channel uses have far less
self-noise than the hierarchical ones.

Context
~~~~~~~

The context is ``lock_ctx_t`` in its own ``jd_ctx_bank`` of 27 bits, which is
``LOCK_CONTEXT_BUDGET``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``mean``
     - 10
     - signed mean M of the clipped error, units of 2\ :sup:`-9`
   * - ``moment``
     - 12
     - unsigned second moment S, units of 2\ :sup:`-12`
   * - ``locked``
     - 1
     - lock state L
   * - ``count``
     - 4
     - C, lock ticks while unlocked, loud symbols while locked

A read that returns not valid (after reset or a channel clear) gives the
default context M = 0, S = 4095, L = 0 and C = 0. The full second moment
makes the first symbols of a channel look unlocked.

Update
~~~~~~

Every symbol pass reads the channel's word (M, S, L, C) at s0. L selects the
decision of this symbol. The pass then computes the new word from E of this
symbol and writes it at s5. Symbols on which the loop coasts (pilots under
frame lock and blind payload before the verdict) and symbols with
``loop_hold`` set change nothing and write nothing, so an S-curve measured
through the loop hold keeps the decision set it started with, and a blind
channel keeps its lock state from one frame to the next. A classified blind
symbol updates the word with the thresholds of ``class_constellation``. A
blind channel without frame lock writes the default context and reports no
event. In the rules below, ⌊x⌋ is the floor and all values are integers.

1. Clip the error: e = min(31, max(-31, ⌊E / 4⌋)), so e / 32 is the
   detector output in signal units, limited to ±31/32.
2. Judge the old word: V = S - ⌊M\ :sup:`2` / 64⌋ in units of
   2\ :sup:`-12`. The pass is quiet when V < T\ :sub:`enter` and loud when
   V ≥ T\ :sub:`leave`, with the thresholds of the table below.
3. Move the lock state. A tick is a symbol whose ``symbol_count`` is a
   multiple of 32.

   * L = 0: a pass that is not quiet sets C = 0. A quiet tick with C = 7
     sets L = 1 and C = 0 (lock acquired). Any other quiet tick increments
     C, and a quiet pass that is not a tick leaves C alone.
   * L = 1: a pass that is not loud sets C = 0. A loud pass with C = 15 sets
     L = 0 and C = 0 (lock lost). Any other loud pass increments C.

4. Smooth, with the rounding constant 32 and a shift of 6 (a time constant of
   64 symbols):
   M' = M + ⌊(16 × e - M + 32) / 64⌋ and
   S' = S + ⌊(4 × e\ :sup:`2` - S + 32) / 64⌋.
5. Restart the averages when the decision set changes. On lock acquired,
   M' = 0 and S' = 0. On lock lost, M' = 0 and S' = 4095.

M stays within ±496 and S within 0 to 4095. The variance V of the old word is
judged, so the lock state written by symbol n depends on the errors up to
symbol n-1, and the decision of symbol n uses the state written by symbol
n-1 (or by the latest earlier symbol that wrote, after pilots and held
symbols). Step 5 exists because the variance of the hierarchical decision is
above T\ :sub:`leave` of the full one. Without the restart the channel would
lose the lock 16 symbols after it gained it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Constellation and acquisition set
     - T\ :sub:`enter`
     - T\ :sub:`leave`
     - In signal units²
   * - QPSK, and codes 5 to 7
     - 819
     - 1434
     - 0.20, 0.35
   * - 8PSK
     - 287
     - 389
     - 0.07, 0.095
   * - 16-QAM, full
     - 164
     - 328
     - 0.04, 0.08
   * - 16-QAM, hierarchical
     - 901
     - 328
     - 0.22, 0.08
   * - 64-QAM, full
     - 61
     - 102
     - 0.015, 0.025
   * - 64-QAM, nested
     - 942
     - 102
     - 0.23, 0.025

The table is selected by the pass's constellation (``class_constellation``
for a classified blind pass) and by whether it uses hierarchical decisions
before lock (``hierarchical`` set on a 16-QAM or 64-QAM constellation).

Threshold study
~~~~~~~~~~~~~~~

The thresholds were fixed with ``dv/unit/lock/lock_study.py``, which runs the
update rules above bit for bit on error words from a floating-point channel
and loop. Run it with ``python3 dv/unit/lock/lock_study.py`` (about fifteen
minutes, seed 27, or one of ``--section variance``, ``loop`` and ``losses``).
Its first section measures the estimate V at a fixed phase error with the e3
detector. For QPSK (10 dB), 8PSK (14 dB) and hierarchical 16-QAM (17 dB),
T\ :sub:`enter` sits above the 99.9th percentile at zero phase error and below
the median at 30 degrees. For nested 64-QAM it sits between the medians at 0
and 20 degrees and below the 99.9th percentile at zero phase error (0.265 at
20 dB), so the lock count restarts now and then and the lock takes longer.
T\ :sub:`leave` sits above the 99.9th percentile of the full decision at zero
phase error and below the median at 45 degrees (22.5 degrees for 8PSK).

.. list-table:: Estimate V at a fixed phase error, median (signal units²)
   :header-rows: 1

   * - Decision and Es/N0
     - 0 deg
     - 10 deg
     - 20 deg
     - 30 deg
     - 45 deg
   * - 16-QAM hierarchical, 17 dB
     - 0.135
     - 0.151
     - 0.240
     - 0.391
     - 0.436
   * - 16-QAM hierarchical, 30 dB
     - 0.068
     - 0.078
     - 0.112
     - 0.437
     - 0.430
   * - 16-QAM full, 17 dB
     - 0.021
     - 0.032
     - 0.072
     - 0.082
     - 0.161
   * - 64-QAM nested, 20 dB
     - 0.184
     - 0.209
     - 0.269
     - 0.302
     - 0.346
   * - 64-QAM full, 20 dB
     - 0.009
     - 0.018
     - 0.024
     - 0.030
     - 0.038

The second section closes a second-order loop (BL·Ts = 10\ :sup:`-3`, damping
0.707, three symbols of loop delay, a frequency offset of 10\ :sup:`-4` cycle
per symbol) over 200 trials per point with a uniformly random initial phase.
After acquisition it tracks for 10,000 symbols, turns the carrier by 45
degrees (22.5 for 8PSK), waits for the lock to return and buries the signal
for 300 symbols at 0 dB. Every declared lock was within 5 degrees at the end
of the tracking, every 45 degree jump of a locked channel was reported as a
loss (199 of 199 for 64-QAM at 30 dB, where one trial was unlocked), and so
was every noise burst but two at QPSK 20 dB.

.. list-table:: Lock flag in the closed loop, 200 trials per row
   :header-rows: 1

   * - Constellation
     - Es/N0 (dB)
     - Locked
     - Median lock time (symbols)
     - 95th percentile (symbols)
     - Above 10 deg when declared
     - Losses in 10,000 symbols of tracking
     - Median loss time after the jump
   * - QPSK
     - 6
     - 10
     - 3,553
     - 5,623
     - 0
     - 0
     - 55
   * - QPSK
     - 10
     - 200
     - 417
     - 769
     - 70
     - 0
     - 57
   * - QPSK
     - 20
     - 200
     - 353
     - 417
     - 93
     - 0
     - 50
   * - 8PSK
     - 14
     - 200
     - 513
     - 1,475
     - 24
     - 0
     - 65
   * - 8PSK
     - 20
     - 200
     - 417
     - 577
     - 45
     - 0
     - 59
   * - 16-QAM hierarchical
     - 14
     - 200
     - 1,185
     - 2,947
     - 16
     - 0
     - 50
   * - 16-QAM hierarchical
     - 17
     - 200
     - 481
     - 1,603
     - 12
     - 0
     - 53
   * - 16-QAM hierarchical
     - 20
     - 200
     - 449
     - 1,505
     - 26
     - 0
     - 55
   * - 16-QAM hierarchical
     - 30
     - 200
     - 385
     - 1,411
     - 53
     - 0
     - 50
   * - 64-QAM nested
     - 20
     - 200
     - 1,537
     - 3,849
     - 17
     - 31
     - 74
   * - 64-QAM nested
     - 25
     - 200
     - 833
     - 2,659
     - 5
     - 15
     - 76
   * - 64-QAM nested
     - 30
     - 200
     - 721
     - 2,627
     - 2
     - 6
     - 72

The losses of 64-QAM while tracking are mostly departures of the loop itself
under full decisions, which the detector reports. With ``--section losses``
(200 trials at 20 dB over 16,000 symbols) the script counted 222 losses. The
phase error at the loss had a median of 20.5 degrees, and the lock had been
declared a median of 512 symbols earlier at a median phase error of 4.6
degrees (above the first step of the full decision, 7.7 degrees, in 22 % of
the cases). QPSK at 6 dB is below its operating point and rarely locks.

Limits
~~~~~~

Under full decisions the variance alone does not see every phase error. A QPSK
or 8PSK channel, and a QAM channel with ``hierarchical`` clear, shows a low
variance at phase errors up to about 30 degrees (20 for 8PSK) at high Es/N0,
so its lock flag can be asserted while the loop is still pulling in, and a
phase jump smaller than about 30 degrees is not reported as a loss. A 45 degree
jump is. For the hierarchical sets the count of 8 ticks is what keeps the
switch to full decisions until the loop has settled. At 30 dB a 16-QAM channel
can still be declared locked at a phase error above 10 degrees, because the
hierarchical variance there is below T\ :sub:`enter`. A blind channel has a
lock state only while it is classified, because the variance detector needs
the constellation. When the winner changes from one frame to the next, the
lock state carries over, and the new constellation's thresholds take the
channel out of lock within 16 loud symbols if its decisions do not fit.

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
     - lock state L from the bank, differences, signs and the two terms for
       both decisions, then the pair that L selects
   * - s2
     - X and the rounding constant, M\ :sup:`2`
   * - s3
     - shift and clamp to E, clipped e and e\ :sup:`2`, variance V against
       both thresholds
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
     - the status report carries the same channel and error as the write
   * - ``e5_values``
     - with e5 selected, E is one of -256, -128, 0, 128, 256
   * - ``coast_zero``
     - a pilot under frame lock, or a blind payload symbol under frame lock
       with ``class_applied`` clear, writes E = 0
   * - ``lock_with_write``
     - the phase lock output is asserted only with an error write
   * - ``write_follows_read``
     - every symbol pass that neither coasts nor is held writes the lock bank
       of its channel 5 cycles later, and nothing else writes it
   * - ``written_state_range``
     - a written word has \|M\| ≤ 496, C < 16, and C < 8 while unlocked
   * - ``blind_default``
     - a blind pass that writes the lock bank without a verdict (one without
       frame lock) writes the default context
   * - ``event_matches_state``
     - an event comes with a write of its channel, exactly one of acquired
       and lost, and the restarted averages of step 5

Verification
------------

The unit testbench ``dv/unit/phase`` drives every constellation point, turned
by phase offsets across the whole circle, with no noise, through every
detector and every decision set, the hierarchical and nested ones included.
Each error word and phase lock flag must equal an integer model of this
chapter (``dv/unit/lock/tb_lock_model_pkg.sv``), and each error word must lie
within one LSB of the same detector computed in real arithmetic from the exact
constellation and the real thresholds (2, 2.23 and 3.3 in 16-QAM units, 4, 7
and the windows in 64-QAM units), except for points within 3 signal LSBs of a
decision boundary or a sign change. The mean of the error words over the
points (the S-curve) must lie within 1/128 of the real S-curve at every angle
with no such point. In these sweeps every channel is cleared between its
passes, so none reaches lock.

The first step of the e3 S-curve beyond 0.1 degrees, in steps of 0.02
degrees, must lie within 0.03 degrees of the value in the detector and
classifier parameters chapter in real arithmetic, and the design's step within
0.03 degrees of the real one, on both sides of zero.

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
     - 4.00
     - 4.00
     - 4.00

The step of the nested decision at zero must be seen within 0.03 degrees in
real arithmetic and within 0.1 degrees in the design, whose outer level is
rounded. Pilot and blind decisions, symbols on and beside every threshold of
the full, hierarchical and nested decisions, both clamp limits and passes
without a symbol are checked as well. The loop is
then closed through the real derotator, and every constellation must lock
within 1 degree (modulo its symmetry) from several initial phases and small
frequency offsets, and report phase lock. The hierarchical 16-QAM runs start
at 25 and -24 degrees and the nested 64-QAM runs at 15 and -20 degrees, beyond
the first step of the full decision.

Blind channels are swept on all 64 channels for ten frames of 300 symbols,
each frame with a random winner, a verdict that applies at a random position
from 36 to 179 and a phase offset of up to 2 degrees. In one frame of five the
phase of every symbol is random within ±60 degrees instead, and one frame in
ten has no frame lock. The odd channels set ``hierarchical``, and one pass in
ten has ``loop_hold`` set. Every error word, phase lock flag and lock event
must equal the integer model, the coasting symbols must give 0, and the sweep
must contain coasting and classified symbols, classified QAM symbols decided
with full decisions after lock, and at least one lock acquired and one lost.
Passes that are not blind carry random class fields, which must not change
their decisions.

The unit testbench ``dv/unit/lock`` interleaves a 16-QAM channel at 20 dB and
a 64-QAM channel at 25 dB, both with hierarchical decisions, each at the
four-cycle spacing, with pilot blocks under frame lock. The phase error is
synthetic (a decay from 30 and -15 degrees, a 45 degree jump, a return). Every
error word, phase lock flag and lock event must equal the integer model, and
the events must fall in these windows of symbols.

.. list-table::
   :header-rows: 1

   * - Case
     - Required
   * - acquisition from 30 and -15 degrees
     - lock acquired between symbols 224 and 1,500
   * - 3,000 symbols of tracking
     - no loss, and decisions that differ from the hierarchical ones
   * - noise burst at 0 dB for 4 symbols
     - no loss
   * - noise burst at 0 dB for 300 symbols with ``loop_hold`` set
     - no loss, lock state unchanged
   * - 45 degree jump on both channels
     - loss within 16 to 400 symbols
   * - the phase decays back
     - lock again within 224 to 2,000 symbols
   * - noise burst at 0 dB for 300 symbols on the 16-QAM channel
     - loss within 16 to 300 symbols, lock again 224 to 1,500 symbols after
       the burst, the other channel unchanged
   * - channel clear
     - the channel restarts unlocked and locks again within 224 to 1,000
       symbols
   * - blind mode
     - the state returns to the default context
   * - V exactly on T\ :sub:`enter` with ticks counted
     - not quiet, the count restarts
   * - V exactly on T\ :sub:`leave` with loud symbols counted
     - loud, the count goes on

For the last two cases a third channel is driven with symbols of the inner
16-QAM square whose error words the testbench chooses, so that the model's
variance lands exactly on each threshold.
