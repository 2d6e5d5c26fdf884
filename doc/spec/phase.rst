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

The detector takes ``rotated_pass_t`` and ``frame_flags_t`` at its stage s0
(Y10 of the symbol section) and writes the error at s4 (Y14).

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
   * - ``detector_derotator_error_s4``
     - out
     - ``phase_error_write_t`` into the derotator's error queue
   * - ``detector_registers_status_s4``
     - out
     - ``phase_status_t`` toward the registers
   * - ``detector_output_phase_lock_s4``
     - out
     - phase lock of the symbol, 0 until the lock detector is built

Every symbol pass (``valid`` and ``strobe`` set, ``drain`` clear) produces
one error write and one status report four cycles after it arrives. The error
write carries the pass's channel and symbol count. The status carries the
channel, ``loop_hold``, the error word and the frequency integrator
sign-extended to 32 bits, in units of 2\ :sup:`-31` cycle per symbol. Other
passes produce neither.

Decision mode
-------------

The decision set follows from the configuration and the frame flags in this
order of priority.

.. list-table::
   :header-rows: 1
   :widths: 48 24 28

   * - Condition
     - ``decision_mode_e``
     - Decision used now
   * - ``frame_lock`` and ``pilot`` set
     - ``DECISION_PILOT``
     - known pilot
   * - ``constellation_mode`` is ``MODE_BLIND``
     - ``DECISION_BLIND``
     - QPSK
   * - ``hierarchical`` set
     - ``DECISION_HIERARCHICAL``
     - full, of the configured constellation
   * - otherwise
     - ``DECISION_FULL``
     - full, of the configured constellation

Blind mode uses the QPSK decision until the classifier is built, and the
hierarchical mode uses the full decision until the hierarchical decision is
built. The unused ``constellation_mode`` codes 5 to 7 select the QPSK
decision. ``jd_phase_decision`` takes the mode and the constellation as inputs,
so the later decision sets plug in there.

Decisions
---------

All values are in the signal format Q4.12, so 4096 is 1.0. A decision is made
per axis from the sign and the magnitude of the component, and a component of
0 counts as positive. The magnitude of -32768 is 32768.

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
derotation phase. Detector codes 5
to 7 select e3.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - decision mode, magnitudes and decision
   * - s1
     - differences, signs and the two terms of the selected detector
   * - s2
     - X and the rounding constant
   * - s3
     - shift and clamp to E
   * - s4
     - error write and status report

The error of symbol n is written at Y14, which is 14 cycles after the
derotator's queue read of symbol n, within the 16 cycles that the queue
allows.

Assertions
----------

The checker ``jd_phase_detector_checker`` is bound into every
``jd_phase_detector``.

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
   * - ``phase_lock_low``
     - the phase lock output is 0

Verification
------------

The unit testbench ``dv/unit/phase`` drives every constellation point, turned
by phase offsets across the whole circle, with no noise, through every
detector. Each error word must equal an integer model of this chapter, and
must lie within one LSB of the same detector computed in real arithmetic from
the exact constellation, except for points within 3 signal LSBs of a decision
boundary or a sign change. The mean of the error words over the points (the
S-curve) must lie within 1/128 of the real S-curve at every angle with no such
point. Pilot and blind decisions, symbols on and beside every threshold, both
clamp limits and passes without a symbol are checked as well. The loop is then
closed through the real derotator, and every constellation must lock within
1 degree (modulo its symmetry) from several initial phases and small frequency
offsets within 1,500 symbols.
