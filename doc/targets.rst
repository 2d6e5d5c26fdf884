Carrier loop accuracy targets
=============================

Targets (b) and (c) are measured on the real carrier loop of the design,
``jd_derotator`` and ``jd_phase_detector`` with their context banks, closed at
the symbol rate in the testbench ``dv/unit/targets``. The testbench drives
symbol passes (``symbol_pass_t``) into the derotator, feeds the rotated passes
to the phase detector and returns its error writes to the derotator's error
queue, so the loop delay is the D = 3 of the specification. It writes one line
per symbol with the rotated symbol and the phase lock flag.

The script ``dv/targets/loop_targets.py`` does the rest in three steps:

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
       gains, the detector e3, the loop delay of three symbols and the lock
       detector's switch from hierarchical to full decisions in real
       arithmetic. The decisions, the detector and the noise source are those
       of ``dv/model/float_model.py``. The loop is the script's own, because
       the loop there has no lock detector and runs one carrier at a time
   * - ``check``
     - reads the testbench's output, prints every figure beside its target and
       exits with 1 on a miss

Running the measurement
-----------------------

The make fragment ``dv/targets/targets.mk`` runs the three steps around the
unit test and adds ``test-targets`` to ``make test``. Include it in the
Makefile after the top-level fragment::

   include dv/targets/targets.mk

Without the fragment the unit test ``targets`` fails, because its stimulus is
missing. To run the measurement alone, type ``make test-targets``. It takes
about 80 seconds: the stimulus, then the simulation of 5.4 million cycles
(about 15 seconds) beside the floating-point loop, then the check. The
stimulus and the model are made again only when the script or the
floating-point model changes. They take about 320 MB in ``build/targets/``,
and the testbench writes its 110 MB of rotated symbols into its run folder,
``build/test/unit/targets/1/``. Other flows that run the testbench
(Verilator, coverage) read the same stimulus but write no symbols, so they
check only that every pass returns with known values.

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
   * - 0 to 7
     - QPSK, 10 dB, full decisions
     - uniform within ±10 degrees
     - 84,176 in one run
   * - 8 to 15
     - 16-QAM, 17 dB, full decisions
     - uniform within ±10 degrees
     - 84,176 in one run
   * - 16 to 63
     - 16-QAM, 20 dB, hierarchical decisions
     - uniform over the circle
     - trials of 4,000, 20 or 21 per channel, 1,000 in all

A lock trial ends with five idle symbol slots, a channel clear
(``ingress_ctx_clear``) and two more idle slots, so the next trial starts
from the default context of the derotator and the lock detector.

Loop gains
----------

The gains are register bytes (mantissa in bits 7 to 5, exponent in bits 4 to
0) that move the phase by g·e·π/4 radian. The script measures Ke of e3 under
full decisions at each operating point, takes the bytes within a factor of 1.6
of the gains of equation (2.58) of the thesis *Contribution à l'étude du
problème de synchronisation de porteuse dans le contexte de la Radio
Intelligente* (section 2.5.3.2), and keeps the pair whose linearized loop, with its
delay of three symbols, has BL·Ts nearest 10\ :sup:`-3` at a damping between
0.6 and 0.85. BL·Ts is half the sum of the squared impulse response of the
closed loop.

.. list-table::
   :header-rows: 1

   * - Case
     - Ke of e3
     - alpha byte
     - beta byte
     - BL·Ts
     - Damping
   * - QPSK, 10 dB
     - 1.388
     - 0xAB
     - 0xF5
     - 1.018 × 10\ :sup:`-3`
     - 0.698
   * - 16-QAM, 17 dB
     - 1.231
     - 0x6A
     - 0xF5
     - 1.005 × 10\ :sup:`-3`
     - 0.789
   * - 16-QAM, 20 dB
     - 1.264
     - 0xAB
     - 0x32
     - 1.008 × 10\ :sup:`-3`
     - 0.623

Measurement
-----------

The phase P of the derotator for each symbol is taken from the rotated symbol
against the symbol fed in, P = -arg(w·r*). The phase error is θ - P modulo a
quarter turn. Symbols fed in with a magnitude below 0.5 (variance) or 0.1
(lock) are left out for the design and the model alike, because their angle
is coarse in Q4.12.

For target (b) the variance is the mean squared phase error after 5,000
symbols of settling. The design is compared with the model on the same eight
runs per point. The model is compared with the bound BL·Ts/(Es/N0), with
BL·Ts = 10\ :sup:`-3`, on those eight runs and 120 more of its own (128 in
all). The figures in parentheses are two standard errors, from the spread over
the runs.

For target (c) a trial is locked at the first symbol from which the phase
error stays within 5 degrees to the end of the trial. The 1,000 trials run on
the design, and the model runs on the same symbols for comparison. The script
also reports the share with tolerances of 7.5 and 10 degrees and the phase
lock flag, for information only.

Results
-------

The figures below are from one run of ``make test-targets``. The check
prints them with the same wording.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - Result
     - Limit
     - Verdict
   * - (b), design against model
     - QPSK, 10 dB
     - 0.000 dB (±0.005)
     - ±0.5 dB
     - pass
   * - (b), design against model
     - 16-QAM, 17 dB
     - +0.011 dB (±0.009)
     - ±0.5 dB
     - pass
   * - (b), model against bound
     - QPSK, 10 dB
     - +0.227 dB (±0.088)
     - ±1 dB
     - pass
   * - (b), model against bound
     - 16-QAM, 17 dB
     - +1.194 dB (±0.078)
     - ±1 dB
     - fail
   * - (c)
     - 16-QAM, 20 dB, 1,000 trials on the design
     - 73.1 % locked within 2,000 symbols
     - 95 %
     - fail

The design follows the model closely. Its phase is 0.01 degree rms from the
model's on the same noise, and 999 of the 1,000 lock trials get the same
verdict from both.

Target (b) misses at 16-QAM because the detector e3 is noisier than the bound
there. This agrees with the detector and classifier parameters chapter, where
the model alone gives +1.12 dB with e3.

Target (c) misses with the 5 degree tolerance. In the model every failing
trial starts more than 31 degrees from lock, and 96 % of the trials that start
beyond 35 degrees fail. Such a trial overshoots by up to about 10 degrees and
decays with a time constant of about 800 symbols at this bandwidth. The lock detector
adds to it. With hierarchical decisions to the end, the model locks 92.5 % of
the same trials, and the design's phase lock flag is set in every trial, at a
median of 417 symbols, when the error is still 2.6 degrees (median) and up to
8.2 degrees. With a 7.5 degree tolerance the design locks 95.2 %, and with 10
degrees 99.9 %. The tolerance is not widened here to meet the target.

Limits
------

The testbench runs the derotator and the phase detector only. Gain control,
timing recovery, frame sync and the frequency estimator are left out, so no
carrier has a frequency offset, pilots or a timing error, and no pass is held.
The lock trials use one set of gains. A pair with a damping of 0.8 (0x6A and
0xF5, BL·Ts 1.024 × 10\ :sup:`-3`) locked 87.8 % of the same trials in the
model with the switch and 98.4 % without it. That comparison was run once by
hand and is not part of ``make test``.
