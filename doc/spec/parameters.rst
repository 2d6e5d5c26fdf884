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
   python3 dv/model/analysis.py --section acquisition64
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

The e3 detector depends on a decision (dI, dQ) only through the difference
of its magnitudes, because in the first quadrant it reads
e3 = (b - a) - (\|dQ\| - \|dI\|) for a = \|I\| and b = \|Q\|. Its noiseless
S-curve is therefore continuous wherever no rotated constellation point
crosses into a region with another difference, and it stays continuous when
a point crosses an axis only if the decision there lies on that axis at the
point's own radius. The hierarchical 16-QAM decision uses exactly this for
its middle ring, (√10, 0) and (0, √10).

The nested decision applies the same principle ring by ring. Rotation keeps
a point on its ring, so the ring is found from the radius and never changes
in the noiseless S-curve. Within a ring, a sector next to the nearer axis
decides onto that axis at the ring radius, and the rest of the ring decides
onto the diagonal. A point that leaves the axis sector, or enters it from
the diagonal side, is the only source of a step. In each of the six rings
with an off-diagonal point, that point lies at an angle ψ from the nearer
axis, and its step lies at \|β - ψ\| for an axis sector of angle β. The two points of
the √50 ring, (7, 1) at 8.13 degrees and (5, 5) at 45 degrees, share one β,
so no choice puts both steps beyond 18.43 degrees (β = 26.57 degrees, the
line 2·S = L). That ring sets the first discontinuity.

In 64-QAM units, with L = max(a, b) and S = min(a, b), the decision is:

.. list-table::
   :header-rows: 1
   :widths: 14 12 24 24 26

   * - Ring (radius²)
     - Point
     - Axis sector
     - Decision in the sector (L side, S side)
     - Decision elsewhere
   * - 2
     - (1, 1)
     - none
     -
     - (1, 1)
   * - 10
     - (3, 1)
     - 4·S < 3·L
     - (√10, 0)
     - (2, 2)
   * - 18
     - (3, 3)
     - none
     -
     - (3, 3)
   * - 26
     - (5, 1)
     - 4·S < 3·L
     - (√26, 0)
     - (3, 3)
   * - 34
     - (5, 3)
     - 32·S < L
     - (√34, 0)
     - (4, 4)
   * - 50
     - (7, 1), (5, 5)
     - 2·S < L
     - (√50, 0)
     - (5, 5)
   * - 58
     - (7, 3)
     - 32·S < L
     - (√58, 0)
     - (5, 5)
   * - 74
     - (7, 5)
     - 32·S < L
     - (√74, 0)
     - (6, 6)
   * - 98
     - (7, 7)
     - none
     -
     - (7, 7)

The larger decision magnitude goes to the larger component, and to I when
a = b. The diagonal decision is the mean of the ring point's two magnitudes,
which gives e3 nothing to choose, so it serves the other detectors.

The ring is taken from a radius estimate ρ, the largest projection of (L, S)
on the directions 0, 22.5 and 45 degrees from the larger axis. It lies
between cos(11.25°) = 0.981 times the radius and the radius. Each ring limit
sits halfway between adjacent radii, scaled by (1 + cos 11.25°) / 2 to centre
it in the range of the estimate, so a noiseless point is never off its ring
and the limits need no other tuning.

S-curve study
~~~~~~~~~~~~~

``analysis.py --section hier64`` compares full decisions, the rings without
the thin and wide sectors, and 27 shapes: a thin sector slope of 1/8, 1/16
or 1/32 for the rings 34, 58 and 74, a wide slope of 3/4, 7/8 or 15/16 for the
rings 10 and 26, and ring limits at 0.4, 0.5 or 0.6 of the way between radii.
It measures the first step of the noiseless e3 S-curve beyond 0.05 degrees
(a change above 0.005 between points 0.01 degrees apart), the smallest
S-curve value between 2 and 42 degrees divided by the detector gain, noiseless
and at 25 dB, and σ/Ke at zero phase error at 25 dB. A selection of the
output follows.

.. list-table::
   :header-rows: 1

   * - Decision
     - First discontinuity (deg)
     - Minimum S/Ke, noiseless (rad)
     - Minimum S/Ke, 25 dB (rad)
     - σ/Ke at 0 degrees, 25 dB (rad)
   * - full 64-QAM
     - 7.70
     - -0.009
     - 0.017
     - 0.044
   * - rings, no thin or wide sectors
     - 11.31
     - -0.032
     - 0.029
     - 0.303
   * - thin 1/8, wide 3/4
     - 16.08
     - 0.039
     - 0.035
     - 0.294
   * - thin 1/16, wide 3/4
     - 18.44
     - 0.031
     - 0.035
     - 0.244
   * - thin 1/16, wide 7/8
     - 18.44
     - 0.023
     - 0.035
     - 0.247
   * - thin 1/32, wide 7/8
     - 18.44
     - -0.001
     - 0.035
     - 0.239
   * - thin 1/32, wide 3/4, chosen
     - 18.44
     - 0.030
     - 0.035
     - 0.236

The rows are for ring limits at 0.5. Moving the limits to 0.4 or 0.6 changed
no first discontinuity and raised σ/Ke by up to 0.07 rad or left it
unchanged. The thin sectors
must be narrower than 1/8, or the ring 58 steps at 16.08 degrees. A negative
noiseless minimum marks a false lock point, which the thin 1/32 sector with
the wide 7/8 or 15/16 sector has between 37.3 and 37.6 degrees. The chosen shape keeps the
widest first discontinuity, 18.44 degrees against 7.70 for full decisions,
keeps the noiseless S-curve positive from 2 to 42 degrees and has the least
self-noise of those that do. At 25 dB the minimum of 0.035 rad is the value at
2 degrees for every nested shape, because the S-curve has no dip there.

The self-noise is about five times that of full decisions, because most
off-diagonal points are decided onto the diagonal or the axis. The lock
detector therefore averages the nested error over a longer time (see the
phase detector chapter) and switches a locked channel to full decisions.
Acquisition from a uniformly random phase is measured in the loop accuracy
targets chapter.

In Q4.12, with 4096 the unit amplitude, the ring limits, the sector tests and
the decision magnitudes are given in the phase detector chapter.

Lock detector thresholds
------------------------

The lock detector declares lock only while the phase error is small, so that
a hierarchical channel does not switch to full decisions during pull-in. It
tests the mean M and the variance V of the error word (phase detector
chapter). The mean follows the S-curve, and it rules out the phase errors
from the threshold angle θ\ :sub:`T` up to the hang-up point. The variance
rules out the hang-up region, where the mean returns to zero, and the false
zeros of the full 16-QAM and 64-QAM S-curves beyond their first
discontinuity, where both the mean and the variance of the full decision are
small at high Es/N0.

θ\ :sub:`T` lies below the first discontinuity of the full decision of each
constellation, so the full decision that takes over at lock still pulls the
loop toward zero. The phase error is counted modulo 90 degrees (45 degrees
for 8PSK).

.. list-table::
   :header-rows: 1

   * - Decision set
     - T\ :sub:`enter`
     - T\ :sub:`mean`
     - T\ :sub:`leave`
     - θ\ :sub:`T`, never locked at or above (deg)
     - θ\ :sub:`L`, locked at or below (deg)
   * - QPSK, and codes 5 to 7
     - 819
     - 200
     - 1434
     - 15
     - 6
   * - 8PSK
     - 287
     - 130
     - 389
     - 10
     - 4
   * - 16-QAM, full
     - 102
     - 130
     - 328
     - 10
     - 4
   * - 16-QAM, hierarchical
     - 901
     - 100
     - 328
     - 10
     - 2
   * - 64-QAM, full
     - 48
     - 48
     - 102
     - 6
     - 1
   * - 64-QAM, nested
     - 900
     - 48
     - 102
     - 6
     - 1

T\ :sub:`enter` and T\ :sub:`leave` are in units of 2\ :sup:`-12` signal
units², T\ :sub:`mean` in units of 2\ :sup:`-10` signal units. The table
holds at a power target of 0 (unit symbol energy). Below it the lock
detector scales them to the target's level, as the phase detector chapter
gives, and the angles then hold alike. For the
hierarchical sets T\ :sub:`enter` and T\ :sub:`mean` apply to the
hierarchical or nested error before lock and T\ :sub:`leave` to the full
error after it. With the phase error held at any angle from 0 to 45 degrees,
at Es/N0 of 20 dB and above, a channel starting from the default context must
never declare lock at or above θ\ :sub:`T`, and must declare it within 2,000
symbols at or below θ\ :sub:`L`. Between the two angles either can happen.

The thresholds were fixed with ``dv/unit/lock/lock_study.py``, which runs the
update rules of the phase detector chapter bit for bit on e3 error words
from the floating-point model (symbols and decisions rounded to Q4.12). Its
``statistics`` section gives the mean and the variance of the clipped error
at a held phase error (40,000 symbols per point). The last column is the
smallest variance among the angles at or beyond θ\ :sub:`T` where the mean is
below T\ :sub:`mean`, which is what T\ :sub:`enter` must stay under.

.. list-table::
   :header-rows: 1

   * - Decision and Es/N0
     - M at 0, θ\ :sub:`L`, θ\ :sub:`T`
     - V at 0 degrees
     - Smallest V with M < T\ :sub:`mean` beyond θ\ :sub:`T`
   * - 16-QAM hierarchical, 20 dB
     - 0.000, 0.057, 0.261
     - 0.101
     - 0.430 (44 degrees)
   * - 16-QAM hierarchical, 40 dB
     - -0.001, 0.043, 0.219
     - 0.067
     - 0.439 (45 degrees)
   * - 16-QAM full, 17 dB
     - 0.000, 0.084, 0.180
     - 0.020
     - 0.071 (24 degrees)
   * - 16-QAM full, 30 dB
     - 0.000, 0.088, 0.220
     - 0.001
     - 0.039 (28 degrees)
   * - 64-QAM nested, 20 dB
     - 0.000, 0.014, 0.079
     - 0.148
     - 0.327 (42 degrees)
   * - 64-QAM nested, 40 dB
     - -0.002, 0.020, 0.127
     - 0.082
     - 0.366 (45 degrees)
   * - 64-QAM full, 20 dB
     - -0.001, 0.015, 0.058
     - 0.009
     - 0.017 (9 degrees)
   * - 64-QAM full, 60 dB
     - 0.000, 0.022, 0.129
     - 0.000
     - 0.013 (13 degrees)

Its ``held`` section starts every run from the default context, holds the
phase error at every whole degree from 0 to 45 at 20, 25, 30, 40 and 60 dB
(two runs of 4,000 symbols per point, seed 28) and fails on a lock at or
above θ\ :sub:`T` or a missing lock at or below θ\ :sub:`L`. Run it with
``python3 dv/unit/lock/lock_study.py`` (about two minutes). It passed with
these figures.

.. list-table::
   :header-rows: 1

   * - Decision set
     - Largest phase error locked (deg)
     - Lock time at or below θ\ :sub:`L` (symbols)
   * - QPSK
     - 9
     - 576
   * - 8PSK
     - 7
     - 640
   * - 16-QAM, full
     - 6
     - 704 to 768
   * - 16-QAM, hierarchical
     - 4
     - 576 to 640
   * - 64-QAM, full
     - 3
     - 768 to 1,280
   * - 64-QAM, nested
     - 4
     - 576 to 1,024

The hierarchical 16-QAM T\ :sub:`mean` of 100 (about 3.5 degrees at 20 dB)
is tighter than the angles require, because a second-order loop that passes
through a small phase error with its frequency integrator still charged
overshoots. A switch to full decisions at that moment leaves the loop on the
weak part of the full S-curve beyond 16.88 degrees. In 400 lock trials of the
floating-point loop at 20 dB (``python3 dv/targets/loop_targets.py
study-switch``, gain bytes 0xAB and 0x32, damping 0.623), a T\ :sub:`mean` of
160 locked 80.8 % within 2,000 symbols and 100 locked 92.2 %. On the 1,000
trials of target (c) at that damping the loop without any switch locks
93.1 %. At the damping of 1.233 both thresholds locked every trial.

The 64-QAM sets are the tightest. The nested error has a self-noise of 0.29
to 0.38 signal units, so its mean is averaged over 256 symbols, and even so
θ\ :sub:`L` is 1 degree, because at 2 degrees and 30 dB the mean of 0.044
lies too close to T\ :sub:`mean` = 0.047 for a lock within 2,000 symbols. The
full 64-QAM variance at 60 dB and 13 degrees (0.013) is only 0.0013 above
T\ :sub:`enter`. The full 16-QAM T\ :sub:`enter` of 0.025 is only 0.005 above the
variance of the full decision at 17 dB (0.020 without loop jitter), so a
16-QAM channel without hierarchical decisions reports lock late or not at all
at its operating point of target (b). Below 20 dB the slope of the S-curve
falls, so a channel can be declared locked at a larger phase error than the
table gives.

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
1.19 times) larger per step of order. The winner is kept only if its mean
squared error stays under a ceiling of its candidate and the 8PSK
candidate's mean squared error stays under a level ceiling (see Ambiguity
ceilings below). When no score is positive, or the winner fails either
ceiling, there is no winner, the previous constellation is kept and the
ambiguity is counted.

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

Ambiguity ceilings
~~~~~~~~~~~~~~~~~~

The score S\ :sub:`k` alone cannot tell a weak constellation from a window of
noise. Noise gives every candidate an error mean near zero, yet one of the
four sums is positive in most windows (83 % of the unit-power noise windows
below have a winner without a ceiling), and the study points at 2 degrees rms
reach scores as low as those of noise. The gain control, however, holds the
symbol energy at one signal unit², and the decision thresholds sit at fixed
levels, so the mean squared e3 error of the winning candidate is a
decision-directed noise measure with a known value at each operating point.
Noise at or above the gain's target leaves it large for every candidate.
Noise weaker than the target does not, because every symmetric decision
scales its error with the symbol. The 8PSK candidate's axis decisions lie at
unit radius, so its error grows as the window's level falls. The classifier
therefore confirms the winner k only when its own square sum is under a
ceiling and the 8PSK square sum is under a level ceiling. The integer tests
are given in the classifier chapter (Ceiling), and the mean squares below are
approximate:

.. list-table::
   :header-rows: 1

   * - Test
     - Ceiling, as a mean e² (signal units²)
     - Largest value of a correct window in the study
   * - QPSK winner
     - 0.254 (2\ :sup:`-2` · 65/64)
     - 0.217 (10 dB, 2 degrees rms)
   * - 8PSK winner
     - 0.127 (2\ :sup:`-3` · 65/64)
     - 0.111 (14 dB, 2 degrees rms)
   * - 16-QAM winner
     - 0.127 (2\ :sup:`-3` · 65/64)
     - 0.107 (25 dB, 2 degrees rms)
   * - 64-QAM winner
     - 0.038 (2\ :sup:`-4.75`, rounded up to the table)
     - 0.030 (27.5 dB, 2 degrees rms)
   * - level, 8PSK square sum for any winner
     - 0.178 (2\ :sup:`-2.5`, rounded up to the table)
     - 0.168 (64-QAM, 23 dB, 1 degree rms)

Each winner's ceiling lies 0.17 to 0.33 octave (0.5 to 1.0 dB) above the
largest error of a correctly called window over all study points, with the
windows taken both at the drawn level and scaled to unit mean power, as a
settled gain control leaves them. The level ceiling is the lowest multiple of
1/8 octave that drops no correct call of the study. One step lower (3680)
drops 0.10 % of the 64-QAM windows at 23 dB, and one step higher (3744)
confirms 16 % of the noise windows 4 dB under the target instead of 5.5 %.

The ceilings assume a gain within one gain-control step (1.46 dB) of its
target and a residual of at most 2 degrees rms. In that box no correct call
of QPSK, 8PSK or 16-QAM is lost by more than 0.20 point. The 64-QAM calls
lose up to 7.75 points, all under a gain that is too high, where the score
alone already calls at most 87 % of the 64-QAM windows correctly (0.20 point
lost at +0.73 dB, where the score calls 86.50 %). With 3 degrees rms and a
gain high by a full step, up to 2.45 points of QPSK and 3.60 points of
16-QAM calls are lost. These figures hold the gain error fixed, and they
were measured again after the gain control gained its pilot step and are
unchanged. Raising the ceilings by 1/8 octave would recover most of these,
but it would confirm 4 to 6 points more of the noise windows at the target's
level, so the ceilings were kept. The largest 8PSK square sum of a correct
window in that box lies 2/256 octave under the level ceiling (64-QAM at 23
dB with a gain step down at symbol 32).

After a payload of noise or a step of the carrier's level, the pilot step of
the gain control chapter brings the gain back within one step of what the next frame's
pilots ask for before its window, when the first pilots of that frame vote
for it (an excursion of about 4 dB or more). After a voted excursion of 4 to
12 dB the error of the pilot step's own measure costs no point more than
0.30 point of correct calls, and the ceilings at most 0.05 point. After a
payload of noise the pilot step can leave the gain 0.3 to 0.9 dB high at the
first payload symbol, and there the ceilings cost at most 0.30 point at up
to 3 degrees rms. The high gain itself costs 64-QAM 3.25 to 4.00 points of
correct calls through the score, and 15.10 to 17.35 points when the gain is
0.9 dB high. A smaller excursion, and the window of the frame that carries
the excursion, are left to the block average. A step of 3 dB at a frame
start that the vote misses lies outside the box, and there the ceilings
cost up to 5.10 points of QPSK and 13.60 points of 16-QAM at 3 degrees rms
and +3 dB. The figures are those of the loop accuracy targets chapter
(Ambiguous windows and Ambiguous windows after the pilot step), measured
with ``python3 dv/model/ambiguity_study.py``.

The rule was chosen with ``dv/model/ambiguity_study.py``, which runs the
bit-accurate classifier on the study's windows (same seeds, 2,000 windows a
point) and on windows without an identifiable constellation. It compared
four statistics of the winner, each with a floor or a ceiling:

.. list-table::
   :header-rows: 1

   * - Statistic
     - Setting
     - Correct calls lost, worst point
     - Noise windows ambiguous (unit power, 4.16 power)
   * - handicapped score R
     - at least 0
     - 0.55 % (QPSK 10 dB)
     - 66.7 %, 77.0 %
   * - handicapped score R
     - at least 512 (2 in log2)
     - 4.30 % (QPSK 10 dB)
     - 95.5 %, 96.1 %
   * - sum L(E), the winner's sum against the fixed power
     - at least 1024
     - 0.05 % (QPSK 10 dB)
     - 21.1 %, 37.8 %
   * - margin of R over the runner-up
     - at least 16
     - 0.40 % (QPSK 10 dB)
     - 18.6 %, 38.1 %
   * - square sum L(Q) of the winner
     - ceilings above
     - none
     - 81.3 %, 100 %
   * - the same and the 8PSK square sum, the chosen rule
     - ceilings above
     - none
     - 86.3 %, 100 %

A floor on the score or the sum cannot separate the two, because both
statistics of noise overlap those of the correct calls at 2 degrees rms. The
margin fails by construction at high Es/N0, where the 8PSK decision of a QPSK
point equals the QPSK decision and the margin is exactly the handicap of 0.25.
A floor on the pilot block's correlation energy was not measured, because the
pilots are sent at the carrier's own level whatever the payload carries, so
it cannot mark a payload of noise. A flag from the gain control, set when
its last block inside the window was near the target, would also mark a weak
window, but it would have to travel in every pass structure from the gain
control through timing recovery and the derotator to the frame sync, and
the 8PSK square sum is already at hand in the verdict pass. The measured
figures of the chosen rule are given in the loop accuracy targets chapter.

Loop gains
----------

The loop gains follow equation (2.58) of the thesis (section 2.5) from BL·Ts,
the damping and the detector gain Ke. A gain byte g moves the phase by
g × e / 8 cycle for a detector output e, so a loop gain of x radians is the
byte nearest in ratio to 4x/π. For BL·Ts = 10\ :sup:`-3` and damping 0.707:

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
from the impulse response of the linearized loop. Quantization moves the
damping as well. The 16-QAM e3 pair has a damping of 0.747 and a BL·Ts of
1.065 × 10\ :sup:`-3` at the measured Ke of 1.264, and it is the pair with
which target (c) is measured at the standard damping. The pair 0xAB and 0x32,
chosen before for the BL·Ts nearest 10\ :sup:`-3`, has a damping of only
0.623, and its loop overshoots after a pull-in from far off lock.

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
