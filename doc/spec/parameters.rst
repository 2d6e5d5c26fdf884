Detector and classifier parameters
==================================

The hierarchical decisions and the constellation classifier use a handful of
fixed numbers. They were chosen with the floating-point model in
``dv/model/float_model.py`` and the study script ``dv/model/analysis.py``,
and this page gives the numbers, the rules they belong to and the results
they rest on. Every figure here comes from those scripts, and you can
reproduce it with::

   python3 dv/model/analysis.py            # all sections, several minutes
   python3 dv/model/analysis.py --section hier64
   python3 dv/model/analysis.py --section classifier
   python3 dv/model/analysis.py --section gains
   python3 dv/model/analysis.py --section scurve --curves build/model/scurves.csv
   python3 dv/model/targets.py             # loop accuracy figures

The decision studies use the detector e3, noise from the seedable source of
the model, and symbols of unit average energy. Values are given in
constellation units (odd integers for the QAM levels) and, where the hardware
needs them, in the Q4.12 signal format.

S-curves under full decisions
-----------------------------

Without noise, the first discontinuity of the S-curve depends on the
constellation only, and is the same for e1 to e5. The detector gain Ke is the
slope at zero, measured at the operating point of each constellation over
±1 degree.

.. list-table::
   :header-rows: 1

   * - Constellation
     - First discontinuity (deg)
     - Es/N0 (dB)
     - Ke of e1
     - Ke of e3
     - σ/Ke of e3 (rad)
   * - QPSK
     - 45 (none)
     - 10
     - 0.981
     - 1.388
     - 0.227
   * - 8PSK
     - 22.50
     - 14
     - 0.904
     - 1.072
     - 0.184
   * - 16-QAM
     - 16.88
     - 17
     - 0.974
     - 1.232
     - 0.114
   * - 64-QAM
     - 7.70
     - 23
     - 0.957
     - 1.183
     - 0.060

The detectors e2, e4 and e5 have a step at zero under noiseless full
decisions, so their gain depends strongly on the noise. ``analysis.py``
prints all five.

Hierarchical 16-QAM decision
----------------------------

The 16-QAM decision follows equations (3.53) and (3.54) of the thesis
*Contribution à l'étude du problème de synchronisation de porteuse dans le
contexte de la Radio Intelligente* (section 3.7.1.1) with the thesis
parameters α = 0.7, ζ = 2 and α2 = α3 = 0.23. With these values the rule
reduces to the regions below, given for the magnitudes a = \|I\| and
b = \|Q\| in 16-QAM units. The decision takes the signs of I and Q.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Region
     - Decision (I, Q)
   * - a < 2 and b < 2
     - (1, 1)
   * - a ≥ 3.3 and b < 2, or a < 2 and b ≥ 3.3
     - (2, 2)
   * - 2 ≤ a < 3.3 and b < 2.23
     - (√10, 0)
   * - a < 2 and 2 ≤ b < 3.3, or 2 ≤ a < 2.23 and 2.23 ≤ b < 3.3
     - (0, √10)
   * - a ≥ 2.23 and b ≥ 2.23, or a ≥ 2 and b ≥ 3.3, or a ≥ 3.3 and b ≥ 2
     - (3, 3)

The small square 2 ≤ a, b < 2.23 goes to (√10, 0), as in the thesis
equations, so the rule is not symmetric under an exchange of I and Q. In
Q4.12 the thresholds 2, 2.23 and 3.3 are 2591, 2888 and 4274, and the
decision magnitudes 1, 2, 3 and √10 are 1295, 2591, 3886 and 4096.

Without noise, the S-curve of e3 under full 16-QAM decisions has its first
discontinuities at 16.88 and 18.44 degrees. Under the hierarchical decision
the first one is at 26.41 degrees, which matches the thesis.

Nested 64-QAM decision
----------------------

The 64-QAM decision nests the same rule one level up. The 16-QAM rule is
applied to the centres of the 2 × 2 blocks of the constellation (levels 2
and 6), and a sample that falls in a regular block is then refined to its
64-QAM point only inside a fine window. The block rule uses α = 0.5, ζ = 2
and α2 = α3 = 0, and the fine window is h = 0.5. In 64-QAM units, with
a = \|I\| and b = \|Q\|, this gives:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Region
     - Decision (I, Q)
   * - a < 4 and b < 4
     - block (2, 2), refined
   * - a ≥ 4 and b ≥ 4
     - block (6, 6), refined
   * - a ≥ 7 and b < 4, or a < 4 and b ≥ 7
     - (4, 4)
   * - 4 ≤ a < 7 and b < 4
     - (2√10, 0)
   * - a < 4 and 4 ≤ b < 7
     - (0, 2√10)

A block (c, c) is refined when both residuals r = \|a - c\| and
s = \|b - c\| lie strictly between 0.5 and 1.5. The decision is then the
64-QAM point (c ± 1, c ± 1), with the sign of a - c and of b - c. Otherwise
the decision is the block centre (c, c). In Q4.12 the thresholds 4 and 7 are
2528 and 4424, the window limits 0.5 and 1.5 are 316 and 948, and the
decision magnitudes 2, 4, 6 and 2√10 are 1264, 2528, 3792 and 3997.

The candidates were compared on the S-curve at 25 dB and in acquisition
trials at 25 dB: 400 trials with a uniformly random initial phase, the loop
at BL·Ts = 10\ :sup:`-3` with damping 0.707, and lock taken as the phase
error staying within 5 degrees of a multiple of 90 degrees. The minimum
restoring force is the smallest S-curve value between 2 and 42 degrees,
divided by the detector gain.

.. list-table::
   :header-rows: 1

   * - Decision
     - First discontinuity (deg)
     - Minimum restoring force (rad)
     - σ/Ke at 0 degrees (rad)
     - Locked within 2,000 symbols
     - 95th percentile (symbols)
   * - full 64-QAM
     - 7.70
     - 0.018
     - 0.044
     - 69.2 %
     - 3,952
   * - 4-QAM for every sample
     - 8.14
     - 0.035
     - 0.376
     - 62.3 %
     - 4,000 or more
   * - nested, chosen
     - 4.00
     - 0.033
     - 0.189
     - 87.8 %
     - 2,208

The nested decision does not move the first discontinuity outward. The fine
window causes small steps from 4 degrees on, and the large steps of the full
decision near 7.7 degrees remain. Because the block threshold 7 equals the
outer level, a symbol on the outer column or row whose other component is
below 4 sits on the threshold at zero phase error, so the noiseless S-curve
also steps at zero (the table counts steps from 0.05 degrees on). The step
has the sign of the phase error, so it pushes toward lock and adds self-noise
only. What it gains is a restoring force about
twice that of the full decision over the whole range, so no region of the
S-curve comes close to zero, and it keeps the self-noise at lock about half
that of the plain 4-QAM decision. Note that the block threshold 7 coincides
with the outer 64-QAM level. Moving α to 0.45 or 0.55, or scaling the input
by ±3 %, changed the locked share by up to 8 points (between 77 % and 88 %),
which is within the spread of the other candidates. The lock detector must
switch a locked channel to full decisions, because the self-noise of the
nested decision is about four times that of the full one.

Constellation classifier
------------------------

This section gives the rule of the classifier and the study behind it. The
constellation classifier chapter gives its exact arithmetic. The classifier turns the derotated symbol by +6 degrees
(counterclockwise) and feeds it to four e3 detectors with full QPSK, 8PSK,
16-QAM and 64-QAM decisions. Over the first W = 128 payload symbols of the
frame it accumulates, for each candidate k (0 QPSK, 1 8PSK, 2 16-QAM, 3
64-QAM), the sum Σe and the sum of squares Σe². The score is

.. math::

   S_k = \frac{\Sigma e \cdot |\Sigma e|}{\Sigma e^2}

and the winner is the candidate with the largest log2(S\ :sub:`k`) − 0.25 k
among those with S\ :sub:`k` > 0, the lower order winning a tie. A
higher-order candidate therefore needs a score 2\ :sup:`0.25` times (about
1.19 times) larger per step of order. When no score is positive, there is no
winner, the previous constellation is kept and the ambiguity is counted.

The study drew 2,000 frames per point, with a residual loop phase error held
over the window and drawn with 1 or 2 degrees rms. The sweep covered offsets
of 3 to 6 degrees, W of 32, 64, 96 and 128, and margins of 0 to 1.5 (log2).
The best worst-case share at W = 128 for each offset was:

.. list-table::
   :header-rows: 1

   * - Offset (deg)
     - Best margin
     - Worst correct share over all points
   * - 3
     - 0.75
     - 78.95 %
   * - 4
     - 0.50
     - 88.55 %
   * - 5
     - 0.50
     - 93.80 %
   * - 6
     - 0.25
     - 96.40 %

Offsets beyond 6 degrees were not studied, because the residual phase error
then reaches the first 64-QAM discontinuity at 7.7 degrees. Shorter windows
were worse at every offset. With the chosen numbers the correct share was:

.. list-table::
   :header-rows: 1

   * - Transmitted
     - Es/N0 (dB)
     - Correct, 1 degree rms
     - Correct, 2 degrees rms
   * - QPSK
     - 10, 14, 20, 25, 30
     - 99.35 % or more
     - 96.40 % or more
   * - 8PSK
     - 14, 17, 20, 25, 30
     - 100 %
     - 99.05 % or more
   * - 16-QAM
     - 17, 18.5, 20, 25, 30
     - 99.95 % or more
     - 98.90 % or more
   * - 64-QAM
     - 23, 24, 25, 27.5, 30
     - 99.80 % or more
     - 98.45 % or more

The worst point is QPSK at 10 dB with 2 degrees rms, where 2.0 % of the
frames are called 8PSK. W = 128 and the hold depth K = 143 leave 15 symbols
for the classifier latency, of which the classifier uses 2 (its verdict
applies from position 166).

Loop gains
----------

The loop gains follow equation (2.58) of the thesis (section 2.5) from BL·Ts,
the damping and the detector gain Ke. A gain byte g moves the phase by
g × e / 8 cycle for a detector output e, so a loop gain of x radians is the
byte nearest to 4x/π. For BL·Ts = 10\ :sup:`-3` and damping 0.707:

.. list-table::
   :header-rows: 1

   * - Constellation and detector
     - Es/N0 (dB)
     - Ke
     - alpha byte
     - beta byte
     - BL·Ts of the quantized loop
   * - QPSK, e1
     - 10
     - 0.981
     - 0xEB
     - 0xB4
     - 1.02 × 10\ :sup:`-3`
   * - 16-QAM, e1
     - 17
     - 0.974
     - 0xEB
     - 0xB4
     - 1.02 × 10\ :sup:`-3`
   * - QPSK, e3
     - 10
     - 1.388
     - 0xAB
     - 0xF5
     - 1.02 × 10\ :sup:`-3`
   * - 16-QAM, e3
     - 20
     - 1.266
     - 0x6A
     - 0x32
     - 1.07 × 10\ :sup:`-3`

The loop bandwidth includes the loop delay of three symbols and is computed
from the impulse response of the linearized loop.

Accuracy of the floating-point loop
-----------------------------------

``targets.py`` measures the floating-point half of the accuracy targets with
the loop delay of three symbols. The variance target uses the detector e1,
the decision-directed detector of the thesis figure in section 2.5 where the
loop meets the bound, at BL·Ts = 10\ :sup:`-3`, over 32 runs of 100,000
symbols after 10,000 symbols of settling. The lock target runs 1,000 trials
of 16-QAM at 20 dB with hierarchical decisions and e3, with the gains set
from the detector gain of full decisions, and takes lock as the phase error
staying within 5 degrees of a multiple of 90 degrees.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - Result
     - Limit
   * - (b)
     - QPSK, 10 dB, e1
     - +0.25 dB from BL·Ts/(Es/N0)
     - ±1 dB
   * - (b)
     - 16-QAM, 17 dB, e1
     - +0.17 dB
     - ±1 dB
   * - (b), not counted
     - 16-QAM, 17 dB, e3
     - +1.12 dB
     - ±1 dB
   * - (c)
     - 16-QAM, 20 dB, exact gains
     - 95.4 % locked within 2,000 symbols
     - 95 %
   * - (c), not counted
     - 16-QAM, 20 dB, gain bytes 0x6A and 0x32
     - 98.8 %
     - 95 %
   * - (c), not counted
     - 16-QAM, 20 dB, gains from the hierarchical detector gain (1.62)
     - 73.3 %
     - 95 %

The default detector e3 misses the variance target at 17 dB for 16-QAM by
0.12 dB, and the lock share depends on the detector gain used to set the
loop gains. The lock figure with exact gains passes by a margin smaller than
the spread of 1,000 trials (about ±0.7 points).
