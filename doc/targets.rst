Carrier loop accuracy targets
=============================

Targets (b) and (c) are measured on the real carrier loop of the design,
``jd_derotator`` and ``jd_phase_detector`` with their context banks, closed at
the symbol rate in the testbench ``dv/unit/targets``. The testbench drives
symbol passes (``symbol_pass_t``) into the derotator, feeds the rotated passes
to the phase detector and returns its error writes to the derotator's error
queue, so the loop delay is the D = 3 of the specification. It writes one line
per symbol with the rotated symbol and the phase lock flag.

The script ``dv/targets/loop_targets.py`` does the rest in three steps, and
has a fourth for the choice of the lock gains:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Work
   * - ``generate``
     - chooses the loop gains, draws the received symbols from a fixed seed and
       writes them as one stimulus line per cycle to
       ``build/targets/stimulus.txt``
   * - ``model``
     - runs a floating-point loop on the same received symbols, with the same
       gains and detectors, the loop delay of three symbols and the lock
       detector's switch from hierarchical to full decisions in real
       arithmetic. The decisions, the detector and the noise source are those
       of ``dv/model/float_model.py``. The loop is the script's own, because
       the loop there has no lock detector and runs one carrier at a time
   * - ``check``
     - reads the testbench's output, prints every figure beside its target and
       exits with 1 on a miss
   * - ``study``
     - runs the floating-point loop on lock trials of its own for every gain
       pair near the bandwidth (see `Damping for acquisition`_). It is not
       part of ``make test``

Running the measurement
-----------------------

The make fragment ``dv/targets/targets.mk`` runs the three steps around the
unit test and adds ``test-targets`` to ``make test``. Include it in the
Makefile after the top-level fragment::

   include dv/targets/targets.mk

Without the fragment the unit test ``targets`` fails, because its stimulus is
missing. To run the measurement alone, type ``make test-targets``. It
writes three results, ``targets`` for targets (b) and (c) at the gains of the
measurement, ``targets/damping`` for target (c) at the standard damping and
``targets/iq`` for the I/Q imbalance corrector (see `I/Q imbalance
corrector`_). From a clean build folder the first two take about 85 seconds:
the stimulus (11 seconds), the simulation of 12.8 million cycles (13
seconds), the floating-point loop (39 seconds) and the two checks (22
seconds). The third needs no simulation and runs for about three minutes on
one core, alongside the others when make runs jobs in parallel. The
stimulus and the model are made again only when the script or the
floating-point model changes. They take about 780 MB in ``build/targets/``,
and the testbench writes its 270 MB of rotated symbols into its run folder,
``build/test/unit/targets/1/``. Other
flows that run the testbench (Verilator, coverage) read the same stimulus but
write no symbols, so they check only that every pass returns with known
values.

Stimulus
--------

The received symbol is r = s·e\ :sup:`jθ` + n, with s drawn uniformly from the
constellation at unit average energy and n complex Gaussian at the set Es/N0.
The testbench gets r/K in Q4.12, where K = 1.6467602540 is the CORDIC gain
that gain control absorbs in the design, and the model gets the same rounded
words times K. The 64 channels are split as below. Groups of four channels
take turns, each group for 16 symbols per channel at the four-cycle spacing,
so every channel sees its own previous pass four cycles earlier within a
burst.

.. list-table::
   :header-rows: 1

   * - Channels
     - Case
     - Initial phase
     - Symbols per channel
   * - 0 to 5
     - QPSK, 10 dB, full decisions, e1
     - uniform within ±10 degrees
     - 200,400 in one run
   * - 6 to 11
     - QPSK, 10 dB, full decisions, e3
     - uniform within ±10 degrees
     - 200,400 in one run
   * - 12 to 17
     - 16-QAM, 17 dB, full decisions, e1
     - uniform within ±10 degrees
     - 200,400 in one run
   * - 18 to 23
     - 16-QAM, 17 dB, full decisions, e3
     - uniform within ±10 degrees
     - 200,400 in one run
   * - 24 to 63
     - 16-QAM, 20 dB, hierarchical decisions, e3
     - uniform over the circle
     - trials of 4,000, 50 per channel, 1,000 at the gains of the
       measurement and 1,000 at the gains of the standard damping

A lock trial ends with five idle symbol slots, a channel clear
(``ingress_ctx_clear``) and two more idle slots, so the next trial starts
from the default context of the derotator and the lock detector.

Loop gains
----------

The gains are register bytes (mantissa in bits 7 to 5, exponent in bits 4 to
0) that move the phase by g·e·π/4 radian. For each case the script measures
Ke of the detector under full decisions, takes the bytes within a factor of
1.6 of the gains of equation (2.58) of the thesis *Contribution à l'étude du
problème de synchronisation de porteuse dans le contexte de la Radio
Intelligente* (section 2.5.3.2) at a target damping, and keeps the pair whose
linearized loop, with its delay of three symbols, has BL·Ts nearest
10\ :sup:`-3` within a damping window. BL·Ts is half the sum of the squared
impulse response of the closed loop, and the damping is
α·Ke / (2·√(β·Ke)). The variance cases aim at a damping of 0.707 (window 0.6
to 0.85). The lock trials of the measurement aim at 1.25 (window 1.1 to
1.4), for the reason given below. A second set of 1,000 lock trials takes
the gain equation at the standard damping of 0.707 and rounds each gain to
the byte nearest in ratio, as the loop gain table of the parameters chapter
does. Its quantized loop has a damping of 0.747 and a BL·Ts 6.5 % above
10\ :sup:`-3`.

.. list-table::
   :header-rows: 1

   * - Case
     - Detector
     - Ke
     - alpha byte
     - beta byte
     - BL·Ts
     - Damping
   * - QPSK, 10 dB
     - e1
     - 0.981
     - 0xEB
     - 0xB4
     - 1.019 × 10\ :sup:`-3`
     - 0.687
   * - QPSK, 10 dB
     - e3
     - 1.388
     - 0xAB
     - 0xF5
     - 1.018 × 10\ :sup:`-3`
     - 0.698
   * - 16-QAM, 17 dB
     - e1
     - 0.973
     - 0xEB
     - 0xB4
     - 1.013 × 10\ :sup:`-3`
     - 0.684
   * - 16-QAM, 17 dB
     - e3
     - 1.231
     - 0x6A
     - 0xF5
     - 1.005 × 10\ :sup:`-3`
     - 0.789
   * - 16-QAM, 20 dB, lock trials
     - e3
     - 1.264
     - 0xEB
     - 0x33
     - 1.000 × 10\ :sup:`-3`
     - 1.233
   * - 16-QAM, 20 dB, lock trials at the standard damping
     - e3
     - 1.264
     - 0x6A
     - 0x32
     - 1.065 × 10\ :sup:`-3`
     - 0.747

The lock trials keep e3, the detector without false lock points in the
comparison of the thesis (section 3.6.1.3).

Damping for acquisition
~~~~~~~~~~~~~~~~~~~~~~~

A trial that starts far from lock builds up the frequency integrator while
the hierarchical S-curve pulls the phase in, and then overshoots. A higher
damping at the same BL·Ts gives a larger proportional gain and a smaller
integral gain, so the overshoot is smaller. The cost is a slower pull-in of a
frequency error by the integrator. To choose the damping, run::

   python3 dv/targets/loop_targets.py study

It takes about four minutes. It lists every distinct gain pair whose loop
has BL·Ts within 0.9 to 1.1 × 10\ :sup:`-3` and a damping within 0.6 to
2.2 (21 pairs at Ke = 1.264) and runs each on 500 lock trials of its own
(seed 4177, not the trials of the measurement), with the lock detector's
switch and with hierarchical decisions to the end. A selection of its output
follows, with lock as defined below.

.. list-table::
   :header-rows: 1

   * - alpha byte
     - beta byte
     - BL·Ts (10\ :sup:`-3`)
     - Damping
     - Locked, with the switch
     - Locked, without the switch
   * - 0xAB
     - 0x32
     - 1.008
     - 0.623
     - 93.4 %
     - 93.4 %
   * - 0xAB
     - 0xF5
     - 0.958
     - 0.666
     - 89.8 %
     - 90.0 %
   * - 0xAB
     - 0x74
     - 0.908
     - 0.719
     - 86.0 %
     - 87.0 %
   * - 0x6A
     - 0x32
     - 1.065
     - 0.747
     - 98.6 %
     - 98.6 %
   * - 0x6A
     - 0xF5
     - 1.024
     - 0.799
     - 97.4 %
     - 97.8 %
   * - 0x6A
     - 0x74
     - 0.983
     - 0.863
     - 96.6 %
     - 97.4 %
   * - 0x6A
     - 0xB5
     - 0.941
     - 0.945
     - 94.0 %
     - 97.4 %
   * - 0xEB
     - 0x74
     - 1.071
     - 1.007
     - 99.8 %
     - 100 %
   * - 0xEB
     - 0x33
     - 1.000
     - 1.233
     - 100 %
     - 100 %
   * - 0x28
     - 0xF6
     - 1.092
     - 1.507
     - 100 %
     - 100 %
   * - 0x28
     - 0xF7
     - 1.037
     - 2.131
     - 100 %
     - 100 %

The figures are those of the present lock detector. Below a damping of 0.75
the three pairs lock at most 93.4 % of the trials, with or without the
switch. The share depends on BL·Ts as well as on the damping, so 0x6A and
0xB5 (damping 0.945, BL·Ts 6 % below 10\ :sup:`-3`) locks only 94.0 % with
the switch. Every pair from 1.2 to 2.13 locks all of them, and the median lock
time stays between 306 and 356 symbols from 1.0 to 2.13. A damping of 1.25
sits inside that range, away from its lower edge, where the quantized pairs
differ by up to 10 % in damping, and below the dampings that would slow the
integrator further.

Measurement
-----------

The phase P of the derotator for each symbol is taken from the rotated symbol
against the symbol fed in, P = -arg(w·r*). The phase error is θ - P modulo a
quarter turn. Symbols fed in with a magnitude below 0.5 (variance) or 0.1
(lock) are left out for the design and the model alike, because their angle
is coarse in Q4.12.

For target (b) the variance is the mean squared phase error after 5,000
symbols of settling. The design is compared with the model on the same six
runs per point and detector, and this comparison is judged for both
detectors. The model is compared with the bound BL·Ts/(Es/N0), with
BL·Ts = 10\ :sup:`-3`, on those six runs and 60 more of its own (66 in
all, the same 120 for both detectors). This comparison is judged for e1,
the detector whose loop variance meets the bound at high Es/N0 in the thesis
(section 3.6.2, figure 3.6), where the variance of e3 stays a constant step
above it. The figures of e3 are printed for comparison. The figures in
parentheses are two standard errors, from the spread over the runs.

For target (c) a trial is locked at the first symbol from which the phase
error stays within 5 degrees to the end of the trial of 4,000 symbols, and it
counts when that symbol is 2,000 (2/(BL·Ts)) or earlier. Both attempts use
this definition. The 1,000 trials run on
the design, and the model runs on the same symbols for comparison. The script
also reports the share with tolerances of 7.5 and 10 degrees and the phase
lock flag, for information only.

Results
-------

The first attempt measured every case with e3 and the lock trials with a
damping of 0.623 (0xAB and 0x32), on a layout of eight runs of 84,176 symbols
per point and 1,000 other trials, with the former lock detector. The present
setting is the layout above with the mean-gated lock detector of the phase
detector chapter and its loss on loud ticks. Its figures are from one run of ``make test-targets``, and
the check prints them with the same wording. The standard damping is judged
in its own result, ``targets/damping``.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - First attempt
     - Present setting
     - Limit
     - Verdict
   * - (b), design against model
     - QPSK, 10 dB, e1
     - not run
     - +0.004 dB (±0.003)
     - ±0.5 dB
     - pass
   * - (b), design against model
     - 16-QAM, 17 dB, e1
     - not run
     - +0.008 dB (±0.006)
     - ±0.5 dB
     - pass
   * - (b), design against model
     - QPSK, 10 dB, e3
     - 0.000 dB (±0.005)
     - -0.002 dB (±0.003)
     - ±0.5 dB
     - pass
   * - (b), design against model
     - 16-QAM, 17 dB, e3
     - +0.011 dB (±0.009)
     - +0.008 dB (±0.003)
     - ±0.5 dB
     - pass
   * - (b), model against bound
     - QPSK, 10 dB, e1
     - not run
     - +0.300 dB (±0.075)
     - ±1 dB
     - pass
   * - (b), model against bound
     - 16-QAM, 17 dB, e1
     - not run
     - +0.273 dB (±0.070)
     - ±1 dB
     - pass
   * - (b), model against bound, for comparison
     - QPSK, 10 dB, e3
     - +0.227 dB (±0.088)
     - +0.287 dB (±0.080)
     - ±1 dB
     - not judged
   * - (b), model against bound, for comparison
     - 16-QAM, 17 dB, e3
     - +1.194 dB (±0.078)
     - +1.214 dB (±0.076)
     - ±1 dB
     - not judged
   * - (c)
     - 16-QAM, 20 dB, e3, damping 1.233, 1,000 trials on the design
     - not run
     - 100.0 % locked within 2,000 symbols
     - 95 %
     - pass
   * - (c), standard damping
     - 16-QAM, 20 dB, e3, 1,000 trials on the design
     - 73.1 % at damping 0.623
     - 98.6 % at damping 0.747 locked within 2,000 symbols
     - 95 %
     - pass

The design's phase is 0.009 to 0.010 degree rms from the model's on the same
noise. At the damping of 1.233 every lock trial gets the same verdict from
both, the trials lock at a median of 356 symbols and a 95th percentile of 840
symbols, and the model without the switch to full decisions also locks
100 %. The phase lock flag is set by symbol 2,000 and held to the end in
99.7 % of these trials (median 1,089), because the lock detector now waits for
a small mean error.

At the standard damping (0x6A and 0x32) the design locks 98.6 % (median
354, 95th percentile 1,858), and the model on the same noise 98.7 % with or
without the switch to full decisions. The phase lock flag is set by symbol
2,000 and held to the end in only 69.0 % of these trials, for information.
With tolerances of 7.5 and 10 degrees the design locks 100 %. The
quantization of this pair raises BL·Ts by 6.5 %, which shortens the pull-in
a little against the fixed limit of 2,000 symbols, so part of the margin
comes from the wider loop.

The pair chosen before for the standard damping, 0xAB and 0x32 (BL·Ts
nearest 10\ :sup:`-3` in the damping window, damping 0.623), locked 93.0 %
of the same trials on the design and 93.1 % in the model, with or without
the switch. Its misses are trials that start more than about 31 degrees from
lock, overshoot by up to about 10 degrees and decay with a time constant of
about 800 symbols. The pair 0xAB and 0xF5 (damping 0.666, BL·Ts 4.2 % below
10\ :sup:`-3`) is as close to 0.707 as 0x6A and 0x32 and locks fewer
trials, as the study above shows. Of the quantized pairs within 10 % of the
bandwidth, none with a damping below 0.747 locks 95 % of the study trials.

With e1, target (b) is met at both points. The variance of e3 at 16-QAM,
17 dB, is still 1.21 dB above the bound, which agrees with the thesis.

The mean threshold of the hierarchical 16-QAM lock detector was set with::

   python3 dv/targets/loop_targets.py study-switch

which runs 400 trials of its own (seed 4177) at three gain pairs. With a mean
threshold of 160 it locked 80.8 %, 92.2 % and 100 % at dampings of 0.623,
0.799 and 1.233, and with the chosen 100 it locked 92.2 %, 98.0 % and 100 %.

64-QAM acquisition with nested decisions
----------------------------------------

``python3 dv/model/analysis.py --section acquisition64`` runs 1,000 trials of
4,000 symbols per point in the floating-point loop, with the e3 detector, a
uniformly random initial phase, the loop delay of three symbols, BL·Ts =
10\ :sup:`-3` and unquantized gains from equation (2.58) of the thesis with
the detector gain of full decisions. A trial is locked as for target (c). The
decision is kept to the end of the trial, without the lock detector's
switch. It takes about ten minutes.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - Damping
     - Full decisions, locked within 2,000 symbols
     - Nested decisions, locked within 2,000 symbols
     - Median lock time, full and nested (symbols)
     - 95th percentile, full and nested (symbols)
   * - 20
     - 0.707
     - 66.6 %
     - 69.8 %
     - 1,305 and 1,534
     - 4,000 or more and 2,654
   * - 25
     - 0.707
     - 70.0 %
     - 73.4 %
     - 1,456 and 539
     - 3,920 and 2,655
   * - 30
     - 0.707
     - 71.7 %
     - 81.7 %
     - 1,402 and 443
     - 3,572 and 2,471
   * - 25
     - 1.25
     - 63.5 %
     - 96.4 %
     - 1,544 and 452
     - 3,433 and 1,797

The nested decision locks more trials than full decisions at every point and
cuts the 95th percentile of the lock time. Its gain is largest at the damping
of 1.25, where the overshoot that limits the standard damping is small. At
20 dB the self-noise of the nested decision slows the pull-in from small
angles, so the median is later than with full decisions. There is no 64-QAM
acquisition target, and the lock detector's switch is not part of these
runs.

Limits
------

The testbench runs the derotator and the phase detector only. Gain control,
timing recovery, frame sync and the frequency estimator are left out, so no
carrier has a frequency offset, pilots or a timing error, and no pass is held.
The lock trials of the measurement use one set of gains, chosen in the
floating-point loop on trials of its own, and the second set follows the gain
equation at the standard damping. The lock gains are not used for the
variance points, and the variance gains not for the lock trials. No carrier in these runs has a
frequency offset, so the slower pull-in of a frequency error at the higher
damping is not measured here. The study of the damping runs outside
``make test``, on the model only.

I/Q imbalance corrector
-----------------------

The targets of the corrector are measured on the floating-point model alone by
``dv/targets/iq_targets.py``. ``make test-targets`` runs it as the result
``targets/iq``, and ``make build/targets/iq/result`` runs it alone in about
three minutes. It prints every figure beside its limit and its margin, with
two standard errors from the spread over the runs.

Imbalance and carrier
~~~~~~~~~~~~~~~~~~~~~

The transmitter adds the image before the carrier turns the symbol:
x = μ·s + ν·s\ :sup:`*`, with

.. math::

   \mu = \frac{1 + g e^{-j\varphi}}{2c}, \qquad
   \nu = \frac{1 - g e^{j\varphi}}{2c}, \qquad
   c = \sqrt{(1 + g^2) / 2}

where g is the gain of the Q branch over the I branch, φ the skew of its
carrier and c keeps the power of s, as a settled gain control does. With
g = 1 dB and φ = 5 degrees, μ = 0.996342 - 0.046008j and
ν = -0.055398 - 0.046008j, an image of -22.83 dB. The carrier then turns x by
its phase and adds complex Gaussian noise at the set Es/N0
(``float_model.impaired_carrier``). On the imbalanced runs the carrier has a
residual frequency offset of 1.5 × 10\ :sup:`-5` cycle per symbol, half the
step of the frequency handoff, and a phase walk of 10\ :sup:`-8` rad\ :sup:`2`
per symbol. Every run starts within ±10 degrees of lock.

Loop
~~~~

``float_model.run_corrected_loop`` runs whole frames under frame lock, one
carrier per row, in real arithmetic:

* the phase loop of the floating-point model with the loop delay of three
  symbols and the gains of target (b) (detector e1, 0xEB and 0xB4 at all
  three points, BL·Ts within 2 % of 10\ :sup:`-3`), which coasts over the
  pilots,
* the pilot step: pilots 0 to 31 summed against their decision, the angle
  rounded to 90 degrees for QPSK and 22.5 degrees for 16-QAM and 64-QAM, and
  added to the phase at the first payload symbol,
* the lock detector of the floating-point model on the e3 output of the
  payload, with full decisions unless the case says otherwise,
* the corrector y = z - w·z\ :sup:`*` and its adaptation as the I/Q
  imbalance corrector chapter gives it: the sign pair against the full
  decision, the sums from position 166 to the frame end, the increment
  g·S with g = 2\ :sup:`-(2 + rate)` and no rounding, clamped at 127 units
  of 2\ :sup:`-14` and applied at position 36, and w clamped to -4,096 to
  4,095 units. The sums of a frame are dropped when the pilots write a step,
  and on a channel with hierarchical decisions also when a symbol from
  position 33 of that frame to position 32 of the next finds the loop out of
  phase lock.

The model leaves out the match count of the pilot block (every block is
detected), the loop hold, held frames, blind channels, timing recovery and
the gain control, whose settled state is the unit power of x.

The residual image is \|ν' - w·μ'\ :sup:`*`\|\ :sup:`2` /
\|μ' - w·ν'\ :sup:`*`\|\ :sup:`2` for the coefficient in force at the end
of frame 32, where μ' and ν' are μ and ν turned by the mean phase error of
that frame, so that they are the pair in the loop's frame. The phase-error
variance is taken about each run's mean (the corrected loop locks about
2.6 degrees from the carrier, where the imbalanced symbol has its phase), and
the SNR is the symbol energy over the mean squared error against the full
decision, pilots included, as the decision-directed estimate of the SNR unit
sees it.

Results
~~~~~~~

Each case runs 64 carriers of 48 frames (70,848 symbols), and the
comparisons are made on the same symbols and noise. The figures are from one
run of ``make build/targets/iq/result``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Case
     - Result
     - Limit
     - Margin
     - Verdict
   * - residual image after 32 frames, rate code 0
     - QPSK, 10 dB
     - -47.83 dB (+0.85 dB)
     - -35 dB
     - 12.83 dB
     - pass
   * - residual image after 32 frames, rate code 0
     - 16-QAM, 17 dB, full decisions
     - -53.25 dB (+1.17 dB)
     - -35 dB
     - 18.25 dB
     - pass
   * - residual image after 32 frames, rate code 0
     - 64-QAM, 23 dB
     - -57.06 dB (+1.15 dB)
     - -35 dB
     - 22.06 dB
     - pass
   * - phase-error variance, imbalance against none
     - 64-QAM, 23 dB, frames 32 to 47
     - +0.004 dB (±0.059 dB)
     - ±0.5 dB
     - 0.496 dB
     - pass
   * - SNR, imbalance against none
     - 64-QAM, 23 dB, frames 32 to 47
     - -0.065 dB (±0.001 dB)
     - ±0.5 dB
     - 0.435 dB
     - pass
   * - phase-error variance, corrector on against off, no imbalance
     - QPSK, 10 dB, from symbol 5,000
     - +0.002 dB (±0.005 dB)
     - ±0.1 dB
     - 0.098 dB
     - pass
   * - phase-error variance, corrector on against off, no imbalance
     - 16-QAM, 17 dB, from symbol 5,000
     - -0.001 dB (±0.007 dB)
     - ±0.1 dB
     - 0.099 dB
     - pass
   * - (b), model with the corrector on against BL·Ts/(Es/N0)
     - QPSK, 10 dB, e1
     - +0.239 dB (±0.135 dB)
     - ±1 dB
     - 0.761 dB
     - pass
   * - (b), model with the corrector on against BL·Ts/(Es/N0)
     - 16-QAM, 17 dB, e1
     - +0.381 dB (±0.116 dB)
     - ±1 dB
     - 0.619 dB
     - pass

Without the corrector the same 64-QAM carrier has a phase-error variance
5.16 dB above that of the carrier without imbalance and an SNR 2.85 dB below
it. Without imbalance the coefficient stays within about 40 units of
2\ :sup:`-14` rms at QPSK and 30 at 16-QAM, an image below -50 dB.

The lock detector does not gate a channel with full decisions. With the
uncorrected image the variance of the e3 output of 16-QAM at 17 dB sits at
about 103/4096, just above the entry threshold of 102/4096 for full
decisions, so that carrier is out of phase lock in most of its symbols until
the image is gone. The same carrier with hierarchical decisions, which the
lock state does gate, reaches -54.09 dB (+0.85 dB) after 32 frames and is
locked in 98.4 % of its symbols.

Adaptation rate
~~~~~~~~~~~~~~~

The rate code was chosen with::

   python3 dv/targets/iq_targets.py study

which runs 16 carriers of 320 frames per rate code at each point, with the
imbalance and carrier above and seed 4178. It takes about 25 minutes on one
core and is not part of ``make test``. The table gives the first frame from
which the mean residual image stays at or below -35 dB and the steady state,
the mean over frames 257 to 320. It was measured on the present model, where
the adaptation waits for phase lock only on channels with hierarchical
decisions.

.. list-table::
   :header-rows: 1

   * - Case
     - Rate code 0 (g = 1/4)
     - Rate code 1 (g = 1/8)
     - Rate code 2 (g = 1/16)
     - Rate code 3 (g = 1/32)
   * - QPSK, 10 dB
     - 15 frames, -51.8 dB
     - 29 frames, -53.9 dB
     - 58 frames, -55.5 dB
     - 116 frames, -51.4 dB
   * - 16-QAM, 17 dB, full decisions
     - 8 frames, -54.4 dB
     - 15 frames, -56.9 dB
     - 30 frames, -58.6 dB
     - 60 frames, -60.6 dB
   * - 16-QAM, 17 dB, hierarchical decisions
     - 9 frames, -54.4 dB
     - 16 frames, -56.9 dB
     - 31 frames, -58.6 dB
     - 61 frames, -60.6 dB
   * - 64-QAM, 23 dB, full decisions
     - 7 frames, -56.8 dB
     - 10 frames, -59.7 dB
     - 19 frames, -61.3 dB
     - 36 frames, -63.7 dB
   * - 64-QAM, 23 dB, hierarchical decisions
     - 8 frames, -56.8 dB
     - 11 frames, -59.7 dB
     - 20 frames, -61.3 dB
     - 36 frames, -63.7 dB

Each halving of the gain about doubles the number of frames that the image
needs to fall below -35 dB and lowers the steady state by 1.6 to 2.9 dB,
because the coefficient's noise comes from fewer sign pairs per unit of
change. The increment clamp of 127 units limits the first frames of the
fast codes, which is why code 0 gains only three frames over code 1 at
64-QAM. At rate code 3 the QPSK carrier is still converging over frames 257
to 320, so its steady state is not reached there.

Rate code 0, the reset value, remains the best default. It is the only code
that brings every point below -35 dB within 16 frames (at most 15, for QPSK),
and its steady state is still 16.8 dB or more below the target. A terminal
whose imbalance drifts or a channel that is reconfigured therefore recovers
within a few frames, and the slower codes remain for a user who wants the
lower floor.

The 16-QAM carrier with full decisions now reaches the target at every code,
after 8 frames at code 0, and is locked in 96.5 to 98.9 % of its symbols. In
the former measurement, where the adaptation of every channel waited for
phase lock, it reached the target at no code except code 1 (after 292
frames), settled between -28.9 and -36.9 dB and was locked in only 53 to
73 % of its symbols. The 16-QAM row of hierarchical decisions, which keeps
the lock gate, is unchanged. The QPSK and 64-QAM rows with full decisions
reach the target one or two frames earlier than before and keep their steady
state within 0.1 dB.

Adaptation at high Es/N0
~~~~~~~~~~~~~~~~~~~~~~~~

The fraction λ of the remaining error that one frame removes grows with the
signal-to-noise ratio (I/Q imbalance corrector chapter, Convergence). At rate
code 0 it passes 2 above about 36 dB, where w cycles at the increment clamp.
To measure it, run::

   python3 dv/targets/iq_targets.py high

It runs 16 carriers of 96 frames per rate code, codes 0 and 3, for QPSK and
16-QAM with full decisions at 30, 33, 36 and 40 dB, with the imbalance and
carrier above and seed 4179 (4180 for 16-QAM). The loop gains are chosen at
each point as for target (b), which gives 0xEB and 0xB4 throughout. It takes
about 15 minutes on one core and is not part of ``make test``. The steady
state is the mean residual image over the last 32 frames, and the share at
the clamp counts the frames of that window whose increment is at 127 units
in either component.

.. list-table::
   :header-rows: 1

   * - Case
     - Rate code 0, after 32 frames
     - Rate code 0, steady state
     - Rate code 0, at the clamp
     - Rate code 3, after 32 frames
     - Rate code 3, steady state
     - Rate code 3, at the clamp
   * - QPSK, 30 dB
     - -62.5 dB
     - -58.6 dB
     - 0 %
     - -49.5 dB
     - -65.4 dB
     - 0 %
   * - QPSK, 33 dB
     - -61.7 dB
     - -58.2 dB
     - 0 %
     - -56.2 dB
     - -65.9 dB
     - 0 %
   * - QPSK, 36 dB
     - -58.1 dB
     - -55.3 dB
     - 0 %
     - -61.8 dB
     - -66.2 dB
     - 0 %
   * - QPSK, 40 dB
     - -45.4 dB
     - -45.4 dB
     - 96.1 %
     - -65.4 dB
     - -66.2 dB
     - 0 %
   * - 16-QAM, 30 dB
     - -57.8 dB
     - -58.0 dB
     - 0 %
     - -46.3 dB
     - -65.7 dB
     - 0 %
   * - 16-QAM, 33 dB
     - -57.5 dB
     - -58.0 dB
     - 0 %
     - -52.7 dB
     - -66.2 dB
     - 0 %
   * - 16-QAM, 36 dB
     - -56.5 dB
     - -56.5 dB
     - 0 %
     - -58.9 dB
     - -66.4 dB
     - 0 %
   * - 16-QAM, 40 dB
     - -48.4 dB
     - -48.5 dB
     - 35.2 %
     - -63.2 dB
     - -66.4 dB
     - 0 %

Up to 36 dB rate code 0 settles with no increment at the clamp, 6.8 to
10.9 dB above rate code 3. At 40 dB it cycles at the clamp and leaves an
image of -45.4 dB (QPSK) and -48.5 dB (16-QAM), still 10 dB or more below
the target. Rate code 3 settles near -66 dB at every point and never reaches
the clamp, so use it on carriers above 35 dB. The onset between 36 and 40 dB
was not measured more finely. Over the whole run, code 0 had 6 to 7
increments at the clamp per carrier at 30 to 36 dB, none of them in the last
32 frames.

Interpolation loss
------------------

The Farrow interpolator of timing recovery adds an error to every strobe,
which counts against the SNR of the dense constellations. It is measured in
floating point, outside ``make test``, with the command::

   python3 dv/model/farrow_design.py report

which designs the coefficients of the timing recovery chapter and prints the
table below in about 15 seconds. Two figures are measured for each set of
coefficients:

* The interpolation error is the mean squared difference between the
  interpolant and the true value of a signal whose power spectrum is that of
  the raised-cosine pulse (roll-off 0.35) at two samples per symbol, relative
  to the signal power. It is given as the mean over 64 fractions and at
  u = 1/2.
* The strobe error and the effective SNR are measured on 64-QAM symbols of
  unit energy through the pulse of the plant (raised cosine, roll-off 0.35,
  cut at ±8 symbols), at 32 sampling phases 1/64 symbol apart with 3,960
  strobes each. The strobe error is taken without noise. The effective SNR is
  the symbol energy over the mean squared error of the strobes against the
  sent symbols, with the plant's white noise added at Es/N0 = 26 dB, and the
  loss is 26 dB minus the effective SNR.

.. list-table::
   :header-rows: 1

   * - Coefficients
     - Error, mean
     - Error at u = 1/2
     - Strobe error
     - Effective SNR
     - Loss at 26 dB
   * - cubic Lagrange
     - -31.44 dB
     - -28.56 dB
     - -29.03 dB
     - 24.95 dB
     - 1.05 dB
   * - band fit, real-valued
     - -39.22 dB
     - -36.32 dB
     - -38.35 dB
     - 26.57 dB
     - -0.57 dB
   * - band fit, multiples of 1/96 (the design)
     - -39.20 dB
     - -36.31 dB
     - -38.28 dB
     - 26.57 dB
     - -0.57 dB

The band fit lowers the interpolation error by 7.8 dB, which is well beyond
the 3 dB needed to justify a change from Lagrange. The negative loss is not
an error of the measurement. The plant adds white noise at the sample rate,
and between two samples the interpolator sums four noisy samples with weights
whose squares add to less than 1, so it removes part of the noise outside the
signal band. At u = 0 the strobe is the sample itself, with its full noise.
The Lagrange figures include the same effect. The measurement covers the
interpolator alone, on ideal symbol instants, and the timing loop, the
history rounding to 10 bits and the fixed-point recursion are not part of it.

Constellation classification
----------------------------

The classifier's rule was chosen in the parameter chapter from a study in
real arithmetic. ``make build/model/confusion/result``, part of
``make test-model`` and so of ``make test``, repeats that study on the
bit-accurate classifier of ``dv/model/classifier.py``. It draws the windows of
the study with the same seeds (2,000 frames of 128 symbols per point, a
residual phase held over each window with 1 or 2 degrees rms), quantizes them
to the derotator's Q4.12 words and lets the integer classifier call them. It
runs in about 10 seconds.

A point fails when its correct share lies below the parameter chapter's
figure for its row by more than three standard deviations of the difference
of two draws of 2,000 frames. The table gives the worst point of each row
from one run.

.. list-table::
   :header-rows: 1

   * - Transmitted
     - Residual (rms)
     - Worst point
     - Correct, bit-accurate
     - Parameter chapter
     - Lowest accepted
     - Verdict
   * - QPSK
     - 1 degree
     - 10 dB
     - 99.40 %
     - 99.35 %
     - 98.59 %
     - pass
   * - QPSK
     - 2 degrees
     - 10 dB
     - 96.35 %
     - 96.40 %
     - 94.63 %
     - pass
   * - 8PSK
     - 1 degree
     - 14 dB
     - 100.00 %
     - 100 %
     - 99.58 %
     - pass
   * - 8PSK
     - 2 degrees
     - 14 dB
     - 99.05 %
     - 99.05 %
     - 98.13 %
     - pass
   * - 16-QAM
     - 1 degree
     - 17 dB
     - 99.95 %
     - 99.95 %
     - 99.53 %
     - pass
   * - 16-QAM
     - 2 degrees
     - 17 dB
     - 98.90 %
     - 98.90 %
     - 97.91 %
     - pass
   * - 64-QAM
     - 1 degree
     - 23 dB
     - 99.80 %
     - 99.80 %
     - 99.38 %
     - pass
   * - 64-QAM
     - 2 degrees
     - 23 dB
     - 98.45 %
     - 98.45 %
     - 97.28 %
     - pass

Over all five points of each row at 2 degrees rms, the calls were (per cent of
10,000 frames per row):

.. list-table::
   :header-rows: 1

   * - Transmitted
     - No winner
     - QPSK
     - 8PSK
     - 16-QAM
     - 64-QAM
   * - QPSK
     - 0.10
     - 98.98
     - 0.51
     - 0.27
     - 0.14
   * - 8PSK
     - 0.06
     - 0.14
     - 99.67
     - 0.04
     - 0.09
   * - 16-QAM
     - 0.01
     - 0.20
     - 0.17
     - 99.52
     - 0.10
   * - 64-QAM
     - 0.04
     - 0.31
     - 0.09
     - 0.78
     - 98.78

At 1 degree rms every row is called right in 99.86 % of the frames or more.
The integer classifier and the real-valued rule give different verdicts in 43
of the 80,000 windows, all of them near a margin, where the log table of the
score rounds.

Because both draw the same noise, the shares match the chapter's to within a
few frames. They measure the classifier alone, with the residual phase of the
study.

The identification rate of the whole channel on the design is measured by the
``top_blind_cycle`` scenario (``make build/top/top_blind_cycle/result``). Its
eight blind channels cycle QPSK, 8PSK, 16-QAM and 64-QAM at 10, 14, 17 and
23 dB, and the loop coasts only over each frame's classification window. One
run (seed 86) checked 180 frames and printed this confusion matrix:

.. list-table::
   :header-rows: 1

   * - Transmitted
     - QPSK
     - 8PSK
     - 16-QAM
     - 64-QAM
   * - QPSK
     - 48
     - 0
     - 0
     - 0
   * - 8PSK
     - 0
     - 43
     - 1
     - 0
   * - 16-QAM
     - 0
     - 0
     - 40
     - 0
   * - 64-QAM
     - 1
     - 0
     - 1
     - 46

The run identified 174 of 180 frames (96.67 %), which meets the 96.40 % of
the parameter chapter's worst point. A frame whose labels match no
transmitted frame counts as a miss and is placed in the matrix by the symbol
shift of the matched frames, so the diagonal holds three such misses (two
64-QAM and one QPSK frame). Four of the six misses are the first classified
frame of a channel, each a 64-QAM frame at 23 dB. The scenario still fails,
because channels 1 and 7 report one and two slips after frames called wrong
(see the known failures). The beats of the run were bit-exact against the
model with the loss rule of this branch's lock detector.

Ambiguous windows
~~~~~~~~~~~~~~~~~

The ceilings of the classifier (Constellation classifier, Ceiling) were
measured on the bit-accurate classifier with
``python3 dv/model/ambiguity_study.py`` (run from ``dv/model``, about two
minutes on one core). It draws the windows of the classifier study with the same seeds
and 2,000 windows a point, and scores each one at the drawn level (unit
symbol energy plus the noise) and scaled to unit mean power (as a settled
gain control leaves it). It then widens the box at the four operating points
with a gain error of half and one full gain-control step (0.73 and 1.46 dB,
either sign), a step of 1.46 dB at symbol 32, 64 or 96 of the window, and 1,
2 and 3 degrees rms. Last, it draws windows without an identifiable
constellation: complex Gaussian noise from -20 to +6 dB relative to the
gain's target, noise scaled to unit power, and the first two frames after a
carrier at its operating point keeps its pilots and drops its payload, with
the gain control of the gain control chapter (a quarter of the block's error
per 64-symbol block, at most 1.46 dB, from a random block phase). These
windows follow the block average alone. The study then repeats the noise
payloads and the operating points under the gain that the pilot step of the
gain control leaves (see Ambiguous windows after the pilot step below). Every
figure in this section and the next comes from that script. The ceilings were tested
against the requirements' operating points, and no figure below is a limit.

The rule leaves the share of correct calls at every point of the classifier
study, in both scalings, exactly as the score alone gives it. At the
operating points the calls at the drawn level were:

.. list-table::
   :header-rows: 1

   * - Transmitted, Es/N0, residual
     - Correct, score alone
     - Ambiguous, score alone
     - Correct, with the ceilings
     - Ambiguous, with the ceilings
   * - QPSK, 10 dB, 1 degree
     - 99.40 %
     - 0.00 %
     - 99.40 %
     - 0.00 %
   * - QPSK, 10 dB, 2 degrees
     - 96.35 %
     - 0.45 %
     - 96.35 %
     - 0.45 %
   * - 8PSK, 14 dB, 1 degree
     - 100.00 %
     - 0.00 %
     - 100.00 %
     - 0.00 %
   * - 8PSK, 14 dB, 2 degrees
     - 99.05 %
     - 0.25 %
     - 99.05 %
     - 0.55 %
   * - 16-QAM, 17 dB, 1 degree
     - 99.95 %
     - 0.00 %
     - 99.95 %
     - 0.00 %
   * - 16-QAM, 17 dB, 2 degrees
     - 98.90 %
     - 0.05 %
     - 98.90 %
     - 0.10 %
   * - 64-QAM, 23 dB, 1 degree
     - 99.80 %
     - 0.00 %
     - 99.80 %
     - 0.00 %
   * - 64-QAM, 23 dB, 2 degrees
     - 98.45 %
     - 0.05 %
     - 98.45 %
     - 0.25 %

Over all 80 point and scaling pairs the highest ambiguous share of a window
that carries a constellation was 0.55 % (8PSK at 14 dB, 2 degrees rms). In
the wider box the rule costs QPSK, 8PSK and 16-QAM at most 0.20 point with 1
or 2 degrees rms (16-QAM at 17 dB under a gain 1.46 dB high, 98.35 % against
98.55 %), and at 3 degrees rms up to 2.45 points of QPSK and 3.60 points of
16-QAM under a gain 1.46 dB high. 64-QAM loses up to 7.75 points under a gain
that is too high, where the score alone already calls at most 87 % correctly
and a full step calls 8.20 %. These points hold the gain error or
the step fixed, so they do not depend on the gain control, and they were
measured again with the pilot step in place and are unchanged.

Windows without an identifiable constellation ended ambiguous in these
shares, each over 2,000 windows. The noise rows are at a fixed level relative
to the gain's target, and each drop row gives the range over the four
operating points:

.. list-table::
   :header-rows: 1

   * - Window
     - Score alone
     - Winner's ceiling only
     - Both ceilings
   * - noise, -20 to -8 dB
     - 4.65 to 10.80 %
     - 39.70 to 55.25 %
     - 100.00 %
   * - noise, -6 dB
     - 5.05 %
     - 39.75 %
     - 99.95 %
   * - noise, -4 dB
     - 6.15 %
     - 38.60 %
     - 94.45 %
   * - noise, -2 dB
     - 10.10 %
     - 43.95 %
     - 72.60 %
   * - noise, 0 dB
     - 15.70 %
     - 80.25 %
     - 85.45 %
   * - noise, +2 dB
     - 23.65 %
     - 99.80 %
     - 99.90 %
   * - noise, +4 and +6 dB
     - 29.00, 35.05 %
     - 100.00 %
     - 100.00 %
   * - noise scaled to unit power
     - 17.40 %
     - 81.65 %
     - 86.60 %
   * - first frame after a payload drop
     - 4.95 to 10.30 %
     - 43.20 to 51.90 %
     - 100.00 %
   * - second frame after a payload drop
     - 10.00 to 11.85 %
     - 46.15 to 49.75 %
     - 73.10 to 73.90 %
   * - QPSK, -5 dB, drawn level
     - 31.50 %
     - 100.00 %
     - 100.00 %
   * - QPSK, -5 dB, scaled to unit power
     - 13.10 %
     - 79.70 %
     - 84.70 %
   * - QPSK, 0 dB, scaled to unit power
     - 8.15 %
     - 69.15 %
     - 71.50 %

Noise within about 4 dB under to 1 dB over the gain's target is the case that
the rule does not settle. There up to 27.4 % of the windows (at -2 dB) and
13.4 % of the noise windows scaled to unit power still have a confirmed
winner, mostly QPSK or 16-QAM, and a confirmed winner that differs from the
stored constellation raises a change. With the block average alone, a
sustained payload of noise reaches this level from its second frame on,
where 26.1 to 26.9 % of the windows are confirmed. The first frame after a
payload drop ends ambiguous in every window at all four operating points.
Every figure of this section was measured again on the present model after
the gain control gained its pilot step and is unchanged, because these
windows hold the gain fixed or follow the block average alone. The next
section gives the figures with the pilot step. On the design, the
top-level figures of ``top_blind_cycle`` and ``top_blind_ambiguous`` are
those of the README's measured results, from ``make test`` on the release
RTL.

With the ceilings, ``dv/model/confusion.py`` must print for every point, after
the present fields, the ambiguous share as ``ambiguous X.XX %``, and after
the matrices one line per set of noise-only windows, drawn as in the study
script (unit power seed 4100, power 4.16 seed 4101, 2,000 windows each), in
the form ``confusion: noise at power P, ambiguous X.XX %``. Its pass
criterion stays the correct share of each point.

Ambiguous windows after the pilot step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same script repeats the noise payloads and the operating points with the
gain control of the gain control chapter, pilot vote and pilot step
included, frame by frame (``pilot_frames``). The gain runs with 64-symbol
blocks under frame lock. A step is in force 10 symbols after the measure
that wrote it, every measure sees its own symbol's power under the gain in
force, clamped as p and q are, and the vote and both steps are computed in
real arithmetic instead of with the LOG table. The block average of the
previous section keeps its lead of 8 symbols, so that its rows stay as they
were measured. A noise payload keeps its
pilots, which are QPSK at the carrier's level, and the gain is settled on
the carrier before the first noise frame, at a random block phase. The
payload level is given relative to the carrier's level. For the fixed levels
the pilots are at 10 dB, the noisiest operating point, and for a payload
drop they are at the operating point and the payload is the channel's own
noise.

A payload drop now ends ambiguous in every window of its first three frames
at all four operating points, where the second frame was confirmed in 26.1
to 26.9 % of the windows with the block average alone. The pilot step
returns the gain to the carrier's level at every frame start, so the noise
starts the window at least 10 dB under the target and stays about 9 dB under
it after the window's one block step. A payload of noise
within about 3 dB of the carrier's level is not caught by the vote in most
frames, and the shares below then follow the fixed noise rows above. Its
first frame is confirmed in up to 26.85 % of the windows (-2 dB) and a later
frame in up to 18.65 % (-3 dB, second frame), after the blocks have moved the
gain toward the noise. From the second frame the pilot section is taken in
about 95 % of the frames at -6 dB, about 59 % at -4 dB, 27 to 29 % at -3
dB and under 12 % from -2 to +2 dB. The ambiguous shares over 2,000 windows were:

.. list-table::
   :header-rows: 1

   * - Payload, relative to the carrier's level
     - Frame 1
     - Frame 2
     - Frame 3
   * - drop at each of the four operating points
     - 100.00 %
     - 100.00 %
     - 100.00 %
   * - noise, -8 dB
     - 100.00 %
     - 99.90 %
     - 99.80 %
   * - noise, -6 dB
     - 99.60 %
     - 97.90 %
     - 97.85 %
   * - noise, -4 dB
     - 91.10 %
     - 87.10 %
     - 87.20 %
   * - noise, -3 dB
     - 81.35 %
     - 81.35 %
     - 82.45 %
   * - noise, -2 dB
     - 73.15 %
     - 83.60 %
     - 81.70 %
   * - noise, -1 dB
     - 73.95 %
     - 87.00 %
     - 84.75 %
   * - noise, 0 dB
     - 88.05 %
     - 87.35 %
     - 88.30 %
   * - noise, +1 dB
     - 97.35 %
     - 88.85 %
     - 87.45 %
   * - noise, +2 dB
     - 99.85 %
     - 91.15 %
     - 91.40 %
   * - noise, +3 dB
     - 100.00 %
     - 94.70 %
     - 94.40 %
   * - noise, +4 dB
     - 100.00 %
     - 97.65 %
     - 97.80 %
   * - noise, +6 dB
     - 100.00 %
     - 100.00 %
     - 99.90 %

For the operating points, the study takes the windows of the wider box,
scales them to unit mean power and applies the gain that the pilot step
leaves at payload position 36 in three cases:

* After a noise payload the pilot step leaves the gain 0.3 to 0.9 dB high,
  as the top-level runs of the gain recovery cases showed, because the
  mistimed strobes read the pilots low. The study draws this error uniformly
  over that range and also holds it at 0.9 dB. The timing error itself is
  not modelled, so the window's symbols have the carrier's own Es/N0.
* After a voted excursion of 4 to 12 dB of either sign, the error is that of
  the pilot step's measure of 16 QPSK pilots at the point's Es/N0 and of its
  rounding to 8/128 octave.
* A level step of 3 dB at the frame start that the vote misses is left to
  the blocks from a random block phase, with no pilot section.

In the first two cases the first block of the frame covers window symbols 0
to 63, so its step, a quarter of the error it measures, is in force from
window symbol 73, and the next block ends after the window. The correct
shares with the ceilings were:

.. list-table::
   :header-rows: 1

   * - Transmitted, Es/N0, residual
     - Settled gain
     - After noise, 0.3 to 0.9 dB
     - After noise, 0.9 dB
     - Voted excursion
     - Missed step, +3 dB
     - Missed step, -3 dB
   * - QPSK, 10 dB, 1 degree
     - 99.40 %
     - 99.30 %
     - 99.10 %
     - 99.35 %
     - 98.20 %
     - 99.85 %
   * - QPSK, 10 dB, 2 degrees
     - 97.60 %
     - 97.20 %
     - 97.10 %
     - 97.40 %
     - 95.25 %
     - 98.05 %
   * - QPSK, 10 dB, 3 degrees
     - 93.00 %
     - 92.90 %
     - 92.35 %
     - 93.40 %
     - 85.50 %
     - 94.10 %
   * - 8PSK, 14 dB, 1 degree
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 99.35 %
     - 99.95 %
   * - 8PSK, 14 dB, 2 degrees
     - 99.25 %
     - 99.20 %
     - 99.05 %
     - 99.25 %
     - 97.50 %
     - 98.70 %
   * - 8PSK, 14 dB, 3 degrees
     - 96.05 %
     - 96.05 %
     - 95.95 %
     - 95.80 %
     - 93.50 %
     - 92.20 %
   * - 16-QAM, 17 dB, 1 degree
     - 100.00 %
     - 100.00 %
     - 99.95 %
     - 100.00 %
     - 86.25 %
     - 1.90 %
   * - 16-QAM, 17 dB, 2 degrees
     - 99.15 %
     - 99.15 %
     - 99.10 %
     - 99.10 %
     - 74.55 %
     - 2.90 %
   * - 16-QAM, 17 dB, 3 degrees
     - 95.65 %
     - 95.60 %
     - 95.20 %
     - 95.70 %
     - 62.85 %
     - 4.85 %
   * - 64-QAM, 23 dB, 1 degree
     - 99.70 %
     - 95.70 %
     - 82.45 %
     - 99.40 %
     - 0.00 %
     - 0.50 %
   * - 64-QAM, 23 dB, 2 degrees
     - 97.75 %
     - 94.50 %
     - 80.40 %
     - 98.00 %
     - 0.00 %
     - 0.80 %
   * - 64-QAM, 23 dB, 3 degrees
     - 92.15 %
     - 88.50 %
     - 77.05 %
     - 92.00 %
     - 0.00 %
     - 2.40 %

After a noise payload the ceilings cost at most 0.30 point of correct calls
at any of these points, up to 3 degrees rms (64-QAM at 2 degrees rms and
0.9 dB). The high gain itself costs more, through the score and not the
ceilings. Against the settled gain, 64-QAM loses 3.25 to 4.00 points with
the error drawn over 0.3 to 0.9 dB and 15.10 to 17.35 points at 0.9 dB,
while QPSK, 8PSK and 16-QAM lose at most 0.65 point. After a voted excursion
no point is more than 0.30 point under its settled share, within the spread
of 2,000 windows, and the ceilings cost at most 0.05 point. A step that the
vote misses lies outside the box of the ceilings. At +3 dB the ceilings cost
up to 5.10 points of QPSK and 13.60 points of 16-QAM at 3 degrees rms (1.20
and 8.60 points at 2 degrees rms), and 64-QAM is confirmed in no window,
where the score alone calls at most 12.65 % correctly. At -3 dB the score
alone calls 16-QAM and 64-QAM correctly in under 5 % of the windows, and the
ceilings cost up to 3.75 points of 8PSK at 3 degrees rms.
