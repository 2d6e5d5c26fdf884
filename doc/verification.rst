Top-level verification
======================

The top-level testbench (``tb_top`` in ``dv/top/``) drives the block through
its ports only. Behavioural models stand in for the plant: a transmitter and
channel model per carrier, the channelizer as a TDM source, the LDPC decoder as
a sink with random backpressure, and the host as an AXI4-Lite master. Every
run writes its traffic to logs, the bit-accurate model in ``dv/model/``
predicts the output beats from the same logs, and the comparison must be
bit-exact. The testbench also checks what it can without the model.

Running the tests
-----------------

``make test-top`` runs every scenario in the simulator with assertions on and
with the design's flops started from random values, then runs the model and
the comparison for each. ``make test-top-verilator`` builds the same testbench
with Verilator and runs the same scenarios, for line and branch coverage.
``make test-plant`` checks the plant models alone and needs no design. Each
scenario is a plusarg file ``dv/tests/cases/top_NAME.args`` that holds the
scenario name, its fixed seed and its settings. To run one scenario, make its
result, for example::

   make build/top/top_16qam/result

A run passes only if the simulation prints ``TEST PASSED`` and exits with 0,
and the model and the comparison both exit with 0. The model and the
comparison run even when the simulation fails, so that you see both verdicts.
A missing model script, a log that does not parse or a comparison with no
beats is a failure. The restart scenarios (see `Restarts against a fresh
channel`_) also run ``dv/top/check_fresh.py``, which must exit with 0 as well.

Known failures
~~~~~~~~~~~~~~

A test that fails for a known reason stays in the suite and is listed in
``dv/known_failures.tsv``, one row for each error line that it reports. A row
gives the run's label (``top/NAME`` in the simulator, ``top-verilator/NAME``
in Verilator, which also stands for the coverage run of the same case), the
error's exact text after ``ERROR: cycle N:`` and the reason. The figure is
part of the text, so a run with another count of label errors is not a known
failure.

``make test`` and ``make coverage`` report a failing run as a known failure,
and do not fail on it, only when all of these hold:

* its ``TEST FAILED`` line counts as many errors as its label has rows, and
  the log holds as many ``ERROR:`` lines,
* each of these lines is the text of exactly one row, and each row is
  reported exactly once,
* for a top-level run, the model and the comparison passed.

Any other failing run fails the target, for example one with a further
error, another figure, a watchdog, an assertion, a crash before the verdict,
a time-out or a model mismatch, and the summary says why the rows do not fit.
A listed test that passes is reported as such, so that its rows can be
removed.

Run folder
----------

Each run writes into ``build/top/NAME/``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Content
   * - ``inputs.log``
     - one line per accepted sample: cycle (decimal), TDEST and TDATA (hex,
       8 digits)
   * - ``host.log``
     - one line per AXI4-Lite transaction: cycle, ``W`` or ``R``, address,
       data and response (hex, 0 OKAY, 2 SLVERR). A write gives the cycle of
       the later of its AW and W handshakes, a read that of its AR handshake
   * - ``outputs.log``
     - one line per output beat: cycle, TDEST, TDATA and TUSER (hex)
   * - ``meta.txt``
     - ``key=value`` lines: test, seed, channel count, hold depth, pilot file,
       last cycle, the cycles of reset edges, beat totals, and the
       expectations that some scenarios give the model (``status_reads``,
       ``hold_applies``)
   * - ``carriers.txt``
     - the settings of every carrier (Es/N0, frequency offset, initial phase,
       phase noise, timing and clock offset, frame offset, modulator imbalance)
   * - ``symbols.log``
     - with ``+symbols`` only, every transmitted symbol and its label
   * - ``expected.log``, ``status.log``
     - the model's beats and counters, written by ``dv/model/run_model.py``
   * - ``verdicts.log``
     - the model's classifier verdicts, one line per classified frame with the
       channel, the symbol, the verdict and the final sums
   * - ``registers.log``
     - written by the blind scenarios only, the registers of each blind
       channel read once the run is idle (STATUS, CLASS_COUNT, EVENT, SNR,
       FREQ)
   * - ``fresh.txt``
     - written by the restart scenarios only, one line per channel window
       that ``dv/top/check_fresh.py`` checks: channel, hold and resume
       cycles, the four CFG words in force and the initial gains that the
       window must tell apart from its own
   * - ``simulation.log``
     - the simulator's, the model's and the comparison's output

A cycle is the number of rising clock edges since time zero, counted at the
edge where the handshake takes place. The reset cycles in ``meta.txt`` are the
first edge that sees ``rst_n`` low and the first edge that sees it high again,
in that order for every reset.

Plant models
------------

The transmitter builds frames of 36 QPSK pilot symbols and 1,440 payload
symbols with the pilot sequence of the frame sync chapter, which the
testbench loads from ``dv/tests/cases/pilot_sequence.hex``. The payload is
random, with any of the four constellations and the Gray labels of the
interface. The constellation can change at any frame boundary, from a list or
drawn per frame, and is never announced. The channel model applies a
raised-cosine pulse (roll-off 0.35) at two samples per symbol, a fractional
timing offset that drifts with a sampling clock offset, a carrier frequency
offset, an initial phase, Wiener phase noise and AWGN at a set Es/N0
(measured at the symbol-spaced samples). The Es/N0 can also follow a list,
one value per frame, and the payload of one chosen frame, or only its first
symbols, can be given an Es/N0 of its own. A quarter-turn slip can be forced
at any symbol, and a carrier can be silenced (every sample zero) for a span
of its samples, or have only its signal removed for the span while its noise
goes on at the same power. The carrier level can step by a set number of decibels from
the first symbol of a chosen frame on, with the noise scaled alike, so the
Es/N0 stays. The quadrature modulator can have a gain and phase imbalance of
its Q branch (``+iq_gain_db`` and ``+iq_phase_deg`` for every carrier of a
run, 0 by default), which adds the conjugate image of the baseband before
the carrier's offsets and noise:

.. math::

   x = \mu s + \nu s^{*}, \qquad
   \mu = \frac{1 + g e^{j\varphi}}{2}, \qquad
   \nu = \frac{1 - g e^{j\varphi}}{2}, \qquad g = 10^{\mathrm{dB}/20}

A carrier without imbalance takes no arithmetic of it, so its samples are the
same bit for bit as before the imbalance was modelled. Every
random number comes from a per-carrier xorshift generator
seeded from the test seed, so a run gives the same samples in both simulators
and a carrier gives the same samples whatever the other carriers do.

The channelizer model schedules up to 64 carriers by earliest due time at
their rates, with every carrier's samples at least four transfers apart. A
carrier can instead send bursts of back-to-back samples, or gaps of three and
five transfers in pairs of random order, which keeps its mean rate. The source
can also leave cycles idle at random, or hold every sample back for as long
as a scenario asks while it runs, with the schedule stopped, so that each
carrier resumes with its next sample. The sink drops TREADY with a set
probability, and the host inserts random delays before each VALID and READY.

``make test-plant`` runs ten carriers with large offsets through the source
and checks them in Python against an independent synthesis of the waveform:
points and labels, frame layout, pilots, energy per constellation, samples
within 2e-3 of the synthesis, Es/N0 within 0.3 dB, the phase-noise variance
within 25 %, the forced slip, transfer spacing, the 3 and 5 gaps and the
share of each carrier in the stream. Channel 2 has an imbalance of 2 dB and
-10 degrees, and its μ and ν fitted to the samples must lie within 2e-3 of
the formula above.

Self-checks
-----------

These hold in every scenario, without the model:

* Port assertions in the bound checker: a beat on either stream and a request
  or response on the host port stays unchanged until it is taken, no ready or
  valid is high during reset, handshakes, output beats and host responses
  hold no unknown bits, and TDATA[47:42] reads 0.
* No beat for a channel that was never enabled, and no more than the drain of
  a disabled channel.
* Unused LLRs are zero, no LLR reads -32, the hard label fits the
  constellation, every nonzero LLR has the sign of its label bit, and only a
  frame-start beat carries a slip.
* Under frame lock, frame starts are 1,476 beats apart, the 36 beats from a
  frame start carry the pilot flag and QPSK, and no others do.
* Each locked frame is matched to the transmitted frame it is closest to. The
  symbol error rate of the payload of the matched frames must stay under the
  scenario's limit, and the reported constellation must be the transmitted
  one. The first two locked frames are skipped, because their symbols can
  precede the frequency handoff and the quadrant step.
* After the source stops, SYMBOL_COUNT less the hold depth (143) equals the
  beats received for every channel that was not drained, and is within 2 % of
  half its samples. INPUT_COUNT and OUTPUT_COUNT equal the samples and beats
  counted since the last reset, and DISCARD_COUNT is zero where no sample went
  to a disabled channel.
* ID, CAPABILITY and the reset values of CFG_MODE and CFG_PHASE_LOOP read as
  specified, and unmapped addresses answer SLVERR and read zero.
* Where a scenario checks a channel's status, STATUS shows enable, frame
  lock, a filled hold buffer and the constellation sent, FREQ lies within
  1e-3 cycle per symbol of the carrier's offset, and GAIN lies within 10 % of
  the gain that gives unit symbol energy. The single-channel scenarios also
  check that the frame-lock event raises IRQ_STATUS, IRQ_CHANNEL and the
  interrupt, and that clearing it drops them.
* A watchdog ends a run that passes twice its length plus 50,000 cycles.

To restart, drain or disable a channel, the testbench first holds back that
channel's samples and resumes them only when CTRL reads RESTART and DRAIN as
0, so the samples that the channel processes do not depend on when its
clear happens.

Scenarios
---------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Scenario
     - Stimulus
     - Checks beyond the common ones
   * - ``top_qpsk``, ``top_8psk``, ``top_16qam``, ``top_64qam``
     - one channel at 100 Msample/s, forced mode (hierarchical decisions for
       the QAM modes), frequency offset 0.005 to 0.02, phase noise, timing
       and clock offsets
     - two clean frames at least, symbol error rate limit, no loss of phase
       lock once gained
   * - ``top_hangup``
     - 16-QAM with hierarchical decisions, starting at 45 degrees (the
       hang-up point of the QAM decisions) with no frequency offset
     - as above
   * - ``top_clock_offset``
     - 8PSK with a sampling clock offset of 300 ppm, so the timing NCO skips or
       stuffs every couple of thousand symbols
     - as above
   * - ``top_mix``
     - eight channels at 40 to 100 Msample/s, every constellation, two blind
       channels whose constellation changes at frame boundaries (QPSK to
       64-QAM among them)
     - every channel matched, at most one misclassified frame on a blind
       channel, no slip reported
   * - ``top_slip``
     - a quarter-turn slip in mid payload of the sixth frame
     - one slip of one quarter turn on the next frame start, LOCK_COUNT
       counts one slip, every other frame clean
   * - ``top_slip_sizes``
     - seven 8PSK channels at 50 Msample/s, channel 6 + *k* slipping by
       *k* + 1 eighths of a turn in mid payload of the sixth frame
     - on each channel as above, with the slip field equal to the size in
       45-degree units
   * - ``top_throughput``
     - 64 channels at 1.1 to 100 Msample/s summing to 400 Msample/s,
       always-ready sink
     - accepted rate reported, at least 0.999 sample per cycle, no input stall
   * - ``top_fast``
     - one channel at 100 Msample/s beside 63 at 4.8 Msample/s
     - no input stall, the fast channel's decisions
   * - ``top_jitter``
     - a 100 Msample/s carrier at gaps of 3 and 5 transfers, 63 others
       filling the stream
     - at least 0.995 sample per cycle, at most 16 stall cycles
   * - ``top_backpressure``
     - eight channels, sink ready 25 % of cycles, source valid in 80 % of
       the cycles it could send, host delays up to 4 cycles
     - every sample and beat counted, the sink stalled the output and the
       full egress held the input back
   * - ``top_backpressure_sweep``
     - as ``top_backpressure`` with the sink ready 90 %, 65 %, 40 % and 25 %
       of cycles in four equal parts of the run (``+ready_sweep``), and a
       QPSK carrier at 3 Msample/s on channel 2 (``+extra_rate``)
     - as above
   * - ``top_burst``
     - bursts of 16 back-to-back samples, twice the ingress queue, on one of
       eight carriers
     - TREADY drops during the bursts, every sample processed
   * - ``top_idle``
     - four channels at 100 Msample/s, QPSK, 8PSK, hierarchical 16-QAM and
       nested 64-QAM (6 dB higher), with the source holding every sample
       back for 3,072 cycles from position 700 of channel 0's frame 4
       (``+idle_cycles``, ``+idle_frame``)
     - no sample taken in the hold, which lasts two windows of 1,024 cycles
       or more, INPUT_COUNT and every SYMBOL_COUNT unchanged between a read
       once the pipeline has emptied and a read at the end of the hold, the
       frame of each channel that spans the hold checked under the symbol
       error limit, three clean frames per channel, STATUS, no slip, no loss
       of frame or phase lock, LOCK_COUNT zero
   * - ``top_reset``
     - reset for 13 cycles in mid-traffic, then a write and a read presented
       in the first cycle after the release while the source holds a sample
     - both host accesses answer OKAY, ID reads right, the write reads back,
       counts restart from the reset
   * - ``top_isolation_alone``, ``top_isolation_shared``
     - channel 9 with a commit in mid frame, alone at 80 Msample/s and at
       100 Msample/s among 63 channels that are reconfigured, restarted,
       drained and disabled at random
     - channel 9's beats (TDEST, TDATA, TUSER) identical in both runs
   * - ``top_phase_wrap``
     - two channels at frequency offsets of 0.04 and -0.02 for about nine
       frames, so the phase wraps hundreds of times
     - five clean frames per channel, no loss of phase lock
   * - ``top_restart_commit``
     - a QPSK channel whose carrier turns to 16-QAM, a 16-QAM commit and a
       restart written back to back
     - after the restart, every matched frame is reported as 16-QAM
   * - ``top_switch_qam``
     - two forced 8PSK channels without frequency offset at carrier phases of
       45 and 135 degrees, whose carriers turn to 16-QAM (22 dB) and 64-QAM
       (26 dB) at frame 5, with CFG_MODE (hierarchical decisions) and COMMIT
       written at position 700 of frame 4
     - frame lock and 8PSK in STATUS and COMMIT pending at the write, every
       payload beat of every matched frame in the transmitted constellation,
       two frames or more from the switch on, each under the symbol error
       limit, phase lock on every beat of every matched frame but the frame
       of the switch, no slip, no frame lock loss, LOCK_COUNT zero
   * - ``top_switch_64qam``
     - a forced QPSK channel tracking a frequency offset of 0.005, switched
       to 64-QAM with hierarchical decisions in the same way
     - as above
   * - ``top_switch_back_qpsk``, ``top_switch_back_16qam``,
       ``top_switch_back_64qam``
     - two forced channels switched at frame 5 as above and back to their
       first constellation at frame 7 by a second commit at position 700 of
       frame 6 (``+back_frame``): QPSK to 8PSK and to 16-QAM, 16-QAM to
       64-QAM and to 8PSK, 64-QAM to QPSK and to 8PSK, so that the three
       cases and the two above make every one of the 12 changes
     - as above, each frame in the constellation sent, phase lock on every
       beat but in the two frames of the switches
   * - ``top_skip_pilot``
     - four channels at 100 Msample/s (QPSK and 8PSK at +4081.6 ppm, 16-QAM
       and QPSK at -4048.6 ppm), so the sample grid slides twelve samples a
       frame and the timing NCO must stuff or skip twelve times a frame, with
       each timing offset computed to put one of these events on the first
       pilot symbol of every frame, CFG_TIMING_LOOP 0x2B25
     - the plant's stuff or skip exactly before the first pilot symbol of
       every frame, the NCO's within 12 symbols of it in every locked frame
       and on it in at least one, no slip, no frame lock loss, LOCK_COUNT
       zero, frame starts 1,476 beats apart
   * - ``top_skip_payload``
     - as ``top_skip_pilot``, with the timing offsets computed for the first
       payload symbol (``+event_position=36``)
     - as ``top_skip_pilot`` for the first payload symbol, which a stuff or
       skip inside the locked frames must hit in at least one frame

   * - ``top_scurve_*``
     - five carriers at 80 Msample/s with the loops held from the first
       sample, one per detector e1 to e5, turned through a list of phase
       offsets, without frequency offset, phase noise or clock offset, gain
       frozen at unit symbol energy
     - SCURVE_SUM and SCURVE_COUNT bit-exact at every read, each window's mean
       against the floating-point S-curve, frame lock, a restoring mean
       between 1 and 6 degrees
   * - ``top_commit_acquire``, ``top_commit_lose``
     - four QPSK channels at 100 Msample/s replaying the same carrier in
       every trial, COMMIT of a phase loop alpha of 7/8 written at one cycle
       offset per channel and trial around frame-lock acquisition, or around
       the loss on a silenced pilot block
     - every commit bit-exact with the model, frame lock seen in the probe
       trial, COMMIT read at the end of each trial where the rule fixes it
   * - ``top_commit_collide``
     - 16 channels of noise alone, never frame-locked, at 20 Msample/s with
       the source valid in 85 % of the cycles it could send, each channel
       committing 100 times with its phase loop gains alternating between
       0x2E26 and 0x2EE3
     - every beat bit-exact with the model, all 1,600 commits copied
       (COMMIT read back at 0) before the cycle limit
   * - ``top_slip_together``, ``top_cut_together``
     - all 64 channels at 6.25 Msample/s with frames and symbols aligned
       (QPSK, 8PSK, hierarchical 16-QAM and blind), a quarter-turn slip at
       one transmitted symbol, or a payload at 0 dB followed by a silenced
       pilot block with a frame miss limit of one, so the 64 updates fall in
       consecutive cycles
     - one slip or one frame lock loss on every announced channel, and
       STATUS, SYMBOL_COUNT, LOCK_COUNT, CLASS_COUNT, EVENT, EVENT_MASK,
       SNR, FREQ, GAIN and CORRECTION_COUNT of every channel equal to the
       model once idle
   * - ``top_status_collide``
     - as ``top_slip_together`` with four slips a frame apart: reads of
       LOCK_COUNT and EVENT back to back across the first landing, W1C
       writes of the slip bit swept across the next three at three shifts,
       and LOOP_HOLD written from 0 to 1 at nine offsets from an S-curve
       update of each channel
     - LOCK_COUNT never goes back or skips, the slip bit is kept on the
       channels written before their update and cleared on the others,
       every read of LOCK_COUNT, CLASS_COUNT, EVENT, SCURVE_SUM and
       SCURVE_COUNT equal to the model in its read cycle
   * - ``top_reset_sweep``
     - eight channels reset in traffic three times, the second time again in
       the middle of its initialization sweep, then once more with the
       pipeline empty, with a write, a read and a sample offered from cycle 0
       of the sweep count or from cycle 64
     - first handshakes in cycle 64 on AW, W and AR and in cycle 65 on the
       sample input, no output valid before cycle 64, CFG, STATUS and
       LOCK_COUNT as the sweep leaves them,
       the write read back, counts and registers after the last reset equal
       to the model
   * - ``top_restart_load``
     - 16 channels at 10 Msample/s restarted by one burst of CTRL writes
       among 48 others whose rates alone sum to 400 Msample/s, so the input
       stays saturated while the restarted channels are held back
     - every channel clear within 20,000 cycles of the first write, at least
       0.97 sample a cycle taken from the burst until 2,000 cycles after the
       last resume, every channel equal to a fresh channel model
   * - ``top_restart_drain``
     - eight channels at 50 Msample/s, channels 3 and 6 disabled one after
       the other while the others run, channel 3 enabled as it was and
       drained once more before its first sample, channel 6 committed with
       QPSK and 1.5 times the initial gain while disabled and then enabled
     - both clear within 20,000 cycles, STATUS and GAIN zero after the clear,
       GAIN after the first passes, every channel equal to a fresh channel
       model
   * - ``top_restart_quiet``
     - channels 12 to 14 at 100 and 50 Msample/s and channel 40 enabled
       without samples, held back for 2,000 cycles so the pipeline is empty,
       then channel 12 restarted alone and the other three together
     - each restart clear within 5,000 cycles, GAIN zero after the clear,
       the restarted channels equal to a fresh channel model
   * - ``top_restart_first_pass``
     - four QPSK channels at 50 Msample/s beside eight at 25 Msample/s,
       restarted together: channel 20 with twice the initial gain committed
       just before the restart, channel 21 with it committed and applied
       before, channel 22 with half the gain written to the shadow only,
       channel 23 unchanged at 1.6 times the gain of unit symbol energy
     - COMMIT of channel 20 set before the restart and clear after it, GAIN
       zero after the clear and equal to the gain of the initial gain in
       force after the first passes, every channel equal to a fresh channel
       model that the other initial gains do not match
   * - ``top_reset_first_pass``
     - eight channels at 50 Msample/s reset in traffic, then channels 0 to 3
       started with initial gains of 0, a third, 1.6 times and 3 times the
       gain of unit symbol energy
     - GAIN zero after the reset and equal to the gain of each initial gain
       after the first passes, channels 0 to 3 equal to a fresh channel model

The blind scenarios are listed under `Blind channels`_. Every scenario is
also compared bit-exactly with the model. The isolation check compares the two
runs with ``dv/top/compare_channel.py`` and ignores the cycle column.

Further seeds
~~~~~~~~~~~~~

Each of the scenarios ``top_qpsk``, ``top_8psk``, ``top_16qam``,
``top_64qam``, ``top_switch_qam``, ``top_switch_64qam``, ``top_mix``,
``top_fast``, ``top_isolation_alone``, ``top_isolation_shared``,
``top_reset`` and ``top_backpressure`` also runs on two more fixed seeds, in
case files named with ``_s2`` and ``_s3``. Only the seed differs, so the
carriers get other initial phases, timing offsets, frame offsets, data and
noise. Every isolation pair of one seed is compared as the first one is
(``build/top/isolation_s2/result`` and ``build/top/isolation_s3/result``).
A seed that fails stays in the suite and is listed in
``dv/known_failures.tsv`` with its reason.

Restarts against a fresh channel
--------------------------------

The restart scenarios (``dv/top/tb_top_restart.svh``) check that a restarted
or reset channel starts exactly as a channel that has never run. Each holds
the channel's samples back before the restart or reset, polls CTRL until
RESTART and DRAIN read 0, and only then lets the samples in again. The port
behaviour is then independent of when the clear happened, so the same
checks hold whatever the restart timing of the design.

For every such channel, and for every channel that is not restarted, the
testbench writes a window into ``fresh.txt``. ``dv/top/check_fresh.py``
builds a new channel model of ``dv/model/bitexact.py`` for each window, with
the CFG words that the testbench wrote and so knows to be in force, and
feeds it the channel's samples from the resume cycle on. The channel's beats
from the resume cycle on must equal the model's beats exactly, with no
further beat, and the window must hold at least 100 beats. A sample of the
channel between the hold and the resume cycle fails the window. The script
takes neither the host log nor the run model's restart handling, so it
checks the run model's clear as well as the design. For each initial gain
that a window lists beside its own (4096, which gives a log gain of zero,
and the gain before a change), the script runs the model once more with that
gain and fails unless the beats differ, so the window shows which initial
gain the first passes used.

The first passes are also checked at the registers. GAIN must read 0 in the
first read after CTRL shows the restart complete, or after a reset. Once
eight samples of the channel have been taken and 400 more cycles have
passed, GAIN must equal the gain A that the gain control chapter derives
from the initial gain in force, which the testbench computes on its own from
the logarithm and exponent formulas. No gain step can land by then, because
the first power block is 64 symbols long.

The time from the first restart write until every channel of the burst reads
clear is bounded at 20,000 cycles for ``top_restart_load``,
``top_restart_drain`` and ``top_restart_first_pass`` and at 5,000 cycles
for ``top_restart_quiet``, so that a restart that never completes fails at
the bound. These are generous figures and not the specification's limits.

With one restart at a time, the 16 channels of ``top_restart_load`` read
clear 60 to 1,008 cycles after the first write, about 63 cycles apart in
round-robin order, and the input ran at 0.9964 samples a cycle over the
3,033 cycles of the restarts, with 11 cycles of TREADY low for the forced
free cycles. ``top_restart_quiet``'s channels read clear within 11 to 109
cycles, one read a channel per poll. The drains of ``top_restart_drain``
took 674 and 1,230 cycles to the clear.

The first beat after a restart is the same for every initial gain tried,
and the windows differ from the second or third beat on. The first pass's
gain is therefore seen at the port only through the following beats, and
directly through the GAIN read.

Commits across a change of frame lock
-------------------------------------

The ``commit`` scenario checks the commit rule of the interface where the
outcome is most sensitive to timing, next to a change of frame lock. Four
channels run at 100 Msample/s, each with a fresh copy of one carrier in every
trial (QPSK at 20 dB, first frame start at symbol 60, frame miss limit 1), so
that every trial gives the same samples at the same cycles after the first
one. A trial commits the reset phase loop gains (CFG_PHASE_LOOP 0x2E26) on
each channel while it is disabled, leaves an alpha of 7/8 (0x2EE3) in the
shadow, enables the channel and releases the four carriers together. The
large alpha turns the derotator by tens of degrees within a few symbols of
the apply, so the applying sample shows in the hard labels whether the
channel has frame lock or not. A change of constellation would not do,
because the output section takes the constellation of a frame from one
position of its payload. A trial ends by writing the shadow back to 0x2E26
and disabling the channels, which drains their hold buffers, so every symbol
of the trial leaves as a beat and a commit still pending is copied without
effect.

The first trial is a probe. It polls STATUS of channel 0 until frame lock
reads 1 (``+edge=acquire``) or, with the pilot block of the second frame
silenced for 96 samples, until it reads 0 again (``+edge=lose``). In every
later trial channel *c* gets a COMMIT write at its own offset from the cycle
at which the probe saw the change, one cycle further in each trial, so the
four channels together sweep every offset from ``+from`` to ``+to``. The
applying sample follows from the write cycle and the frame flags of the
channel's symbols only, so the run model predicts every outcome, and the
comparison must be bit-exact. ``run_model.py`` writes ``commits.log`` with
one line per commit: the write cycle, its distance from the nearest sample
whose symbol changed the frame lock, the sample that took the request with
that symbol's frame lock and frame start flags, and the sample that applied
it. The testbench also reads CTRL at the end of every trial and checks
COMMIT where the rule fixes it without the model. Around a loss every
request meets an unlocked symbol within the trial, so COMMIT must read 0.
A request written after the probe saw the acquisition meets only locked
symbols before the next frame start, which lies beyond the trial, so COMMIT
must read 1.

The sweep of ``top_commit_acquire`` (−128 to +31 cycles from the probe) puts
a write in every cycle from 96 cycles before to 67 cycles after the
handshake of the sample whose symbol first has frame lock, and that of
``top_commit_lose`` in every cycle from 97 before to 66 after the sample
whose symbol first has none, as ``commits.log`` of
``make build/top/top_commit_acquire/result`` and
``make build/top/top_commit_lose/result`` shows. Both spans reach past
``PASS_LATENCY`` after the change. The frame start of the frame in which the
lock is lost lies about 290 cycles before the loss and is not swept there.
A commit at a frame start is covered by the switch scenarios.

Commit requests during another channel's apply
----------------------------------------------

A commit request is refused only while a sample of its own channel applies
a commit (ingress chapter, Configuration commit). A request of another
channel that arrives in that cycle must be taken, and if it were dropped,
the channel's next request would be taken instead and its commit would
apply a symbol later without frame lock, or a frame later with it. Two
tests present such requests.

The ingress unit test (``make unit-ingress``) aims them. For the channel
pairs 42 and 43, and 45 and 44, the first channel's commit is scheduled, and
the stand-in frame sync holds the second channel's first request and
presents it from two cycles before to two cycles after the lookup of the
first channel's applying sample, once without frame lock and once with it.
The testbench's model expects the second request to be taken, and every
pass of both channels is checked for its ``copy`` and ``commit_pending``
flags and its configuration. In the trials off the applying cycle, a request
of the applying channel itself is presented in that cycle, where it must be
ignored. The test fails unless each pair and lock state reaches every
offset, and the summary prints the requests that met an applying lookup of
another channel (4 on each seed) and of their own channel (16 or 17).

The top-level case ``top_commit_collide`` reaches the same event at the
ports of the block by chance alignment. Sixteen unlocked channels commit
over and over under random input gaps, so every symbol of a channel with
COMMIT set sends a request, and the requests fall on the lookups of the
other channels. The shadow is written only while COMMIT reads 0, so the run
model knows the applying sample of every commit, and a commit that applies
a symbol late changes the derotation of the following symbols. The case
fails unless all 1,600 commits are copied within its cycle limit. The ports
do not show when two channels' requests and applies meet, so the case
cannot count its collisions itself. A probe copy of the ingress counted 35
requests on seed 131 that met another channel's apply and would be taken,
and 32 to 54 on seeds 132 to 134. Planted fault 95 (below) guards the case,
because ``make mutants`` fails if a change of the traffic or of the
pipeline removes these collisions and the fault survives.

The planted faults 94 and 95 drop a request that arrives while another
channel applies, and both tests catch them (``make mutants``). The same
faults let a request of the applying channel through, which cannot change
any output, because the applying channel's record is ``SCHEDULED`` and that
state refuses every request.

S-curves through the loop hold
------------------------------

The ``scurve`` scenario measures the mean phase detector output at a set of
carrier phase offsets through AXI4-Lite alone. Channel *d* (0 to 4) runs the
detector e\ *d+1* with the constellation and decision set of the case. Each
channel is configured with gain freeze and an initial gain of unit symbol
energy, and CTRL is written with LOOP_HOLD before ENABLE, so the derotator
stays at zero phase and the lock detector never leaves the acquisition set.
The phase offset seen by the detector is then the carrier phase set in the
plant. The testbench waits two frames for frame lock, because a pilot symbol
under frame lock counts with a zero error.

For every offset the testbench holds back the five carriers, turns them,
lets 32 symbols pass so that no interpolant spans the turn, holds them back
again and reads SCURVE_SUM and SCURVE_COUNT of each channel. It then lets a
window of 2,000 symbols pass and reads both again. Before each read, the
carriers are held back for 400 cycles, far beyond ``PASS_LATENCY``, so every
report of an accepted sample has reached the registers. The testbench writes
every window into ``scurve.txt`` in the run folder.

.. list-table::
   :header-rows: 1
   :widths: 30 16 18 36

   * - Case
     - Decision set
     - Es/N0 (dB)
     - Offsets (degrees)
   * - ``top_scurve_qpsk``
     - QPSK full
     - 10
     - 0, ±2, ±5, ±15, ±30, ±44
   * - ``top_scurve_8psk``
     - 8PSK full
     - 14
     - 0, ±2, ±4, ±8, ±15, ±20
   * - ``top_scurve_16qam_high``, ``_moderate``
     - 16-QAM full
     - 30, 17
     - 0, ±3, ±6, ±12, ±24, ±40
   * - ``top_scurve_hier16_high``, ``_moderate``
     - 16-QAM hierarchical
     - 30, 17
     - 0, ±3, ±10, ±20, ±30, ±40
   * - ``top_scurve_64qam_high``, ``_moderate``
     - 64-QAM full
     - 30, 23
     - 0, ±2, ±5, ±10, ±15, ±30
   * - ``top_scurve_nested64_high``, ``_moderate``
     - 64-QAM nested
     - 30, 23
     - 0, ±2, ±5, ±10, ±15, ±30

The offsets keep at least 1 degree from the first discontinuity of each
noiseless S-curve and from the hang-up point at 45 degrees, where a small
difference in noise would move the mean a long way.

``run_model.py`` keeps the sum and count of the error words of every pass
that the model runs with LOOP_HOLD set, cleared when LOOP_HOLD is written
from 0 to 1, and compares every read of SCURVE_SUM and SCURVE_COUNT taken at
least 256 cycles after the channel's last sample. Each such read must match
exactly. For each window, ``dv/model/scurve.py`` then compares the mean
error, SUM / (128 × COUNT) in signal units, with the S-curve of the
floating-point model at the same Es/N0 and offset over 200,000 random symbols.
The floating-point mean is scaled by the share of payload symbols in the
window, because pilot symbols count with zero, and for e2, e4 and e5 by the
1/8 of their error words, as is their standard deviation. The tolerance is

   0.01 + 4 σ √(1/N + 1/200000)

where σ is the standard deviation of the floating-point detector output at
that point and N the number of payload symbols in the window. The constant
0.01 covers the rounding of the error word, the decision levels in Q4.12 and
what is left of the interpolation error. Every window is written to
``scurve.log`` with both means and the verdict.

Constellation switches
----------------------

In ``top_switch_qam`` and ``top_switch_64qam`` the carrier changes its payload
constellation at frame 5, and the testbench writes the new mode and COMMIT at
position 700 of frame 4, so that the commit is applied at the channel's next
frame start. The run prints one line per matched frame with its payload label
errors, the payload beats reported in another constellation and the beats
without phase lock. Only the frame of the switch may lose phase lock.

Skips and stuffs
----------------

The plant records every uneven gap between the symbol instants of a
carrier's sample grid, that is where a receiver locked to the carrier must
skip or stuff. The testbench also reads where the timing NCO did skip or
stuff, from the design's ports. With the channel's samples exactly four cycles
apart and the sink always ready, a symbol pass produces one beat after a fixed
latency, so the beats of a channel are normally two samples apart, three
after a skip and one after a stuff. A beat carries the symbol 143 symbols
(the hold depth) before the one whose pass produced it, so an uneven gap
before the beat of symbol n is a skip or stuff just before symbol n + 143. The
frame starts on the port give that symbol's frame position.

The scenario places these events by computation rather than by a tuned
seed. The plant takes a sample every 0.5 (1 + ppm × 10\ :sup:`-6`) symbols,
so symbol n lies at the sample position
x(n) = (n − 8 − timing offset) × s with s = 2 / (1 + ppm × 10\ :sup:`-6`),
8 being the pulse span of the plant. A timing NCO that follows the carrier
strobes in the first sample at or after x(n), so it stuffs before symbol n
when s < 2 and the fraction of x(n − 1) is at most 2 − s, and skips when
s > 2 and that fraction exceeds 3 − s. The scenario sets s = 2 ∓ 12 / 1,476,
so the fraction moves by 12 / 1,476 a symbol and wraps twelve times a frame at
the same frame positions, and chooses the timing offset that puts the
fraction before the first pilot symbol in the middle of the stuff or skip
window. The rate offset of about 0.41 % lies inside the ±0.78 % range of the
NCO integrator, and CFG_TIMING_LOOP 0x2B25 (alpha 2\ :sup:`-5`, beta
2\ :sup:`-11`) lets the loop pull it in. With the reset gains the channels
lost frame lock, and with beta 2\ :sup:`-12` some seeds still lost it once
while the loop pulled in.

The plant's record must show the event exactly before the first pilot symbol
of every frame. The design's events follow the plant's within the jitter of
the timing loop, which at this slide moves them by a few symbols, so the
scenario asks for the NCO's event of the same kind within 12 symbols of the
first pilot symbol of every locked frame, and exactly next to it (the gap
before frame position 0 or 1) in at least one locked frame. With seed 1 the
24 locked frames had their nearest event 0 to 8 symbols from the first pilot
symbol, and 5 exactly on it (``make build/top/top_skip_pilot/result``).
Seeds 2 to 5, run by hand with the same settings on an earlier design, gave
0 to 9 symbols and 5 to 11 frames exactly on it. The window of 12 symbols is
a bound of this testbench, not of the specification. It stands for a timing
error of 0.05 symbol at this slide.

``top_skip_payload`` computes the timing offsets for the first payload
symbol (frame position 36) instead, with the same seed and loop, and asks
for the NCO's event exactly next to it (the gap before position 36 or 37) in
at least one locked frame and in at least one event inside the locked
frames. With seed 1 its 24 locked frames had their nearest event 0 to 6
symbols from the first payload symbol and 7 exactly on it, stuffs on
channels 0 and 2 and skips on channel 3
(``make build/top/top_skip_payload/result``). Every channel kept frame lock
with no slip, and its four checked frames had no payload label error.

Frequency handoff
-----------------

The handoff cases (``dv/top/tb_top_handoff.svh``) run hierarchical 16-QAM
channels at 20 dB Es/N0 and 0.3 of full scale with detector e3, a frame miss
limit of 3 and a narrow phase loop (CFG_PHASE_LOOP 0x33EB, BL·Ts = 1.25 ×
10\ :sup:`-3` with the e3 gain at 20 dB), without phase noise or clock
offset. CFG_TIMING_LOOP and CFG_GAIN keep their reset values, with the initial
gain matched to the level. Each of the *n* channels takes 400 / *n*
Msample/s, and the sink is always ready. The
testbench reads STATUS, FREQ, EVENT (and clears it), LOCK_COUNT and
CORRECTION_COUNT of every channel at position 700 of every transmitted frame.
The first read with frame lock gives the frame of frame lock, and the handoff
is placed at the first payload symbol (position 36) of the frame B later. Every locked frame is checked,
the first two included.

From the first frame of a channel whose payload has at most 7 label errors
(``+ser=5e-3`` of 1,440 symbols), every later frame must match its
transmitted frame with at most 7 label errors, and at least two of them must
follow the handoff frame. No slip (LOCK_COUNT[15:0], EVENT bit 3 or a TUSER
slip field) and no false-lock correction (CORRECTION_COUNT, EVENT bit 6) may
follow the read of that first frame, and frame lock is never lost. Once idle,
STATUS must show enable, frame lock and phase lock, and FREQ must lie within
1.7e-4 cycle per symbol of the carrier's offset. The symbol error rate of
16-QAM at 20 dB is 2.3e-5, or 0.03 errors a frame, and a frame at the rate
that the other 16-QAM cases allow over a run (2e-3, 2.9 errors a frame on
average) has more than 7 errors in about 1 % of frames. A frame that a slip or
a false lock breaks has hundreds. The FREQ bound is the standard deviation of
the estimate over eight pilot blocks at 20 dB in a floating-point simulation
of the estimator, which ``python3 analysis.py --section estimator`` prints
from ``dv/model`` (a few seconds). It gives the figures of the frequency
acquisition chapter at 10 dB, and 4.9e-4, 3.5e-4, 2.5e-4 and 1.7e-4 cycle per
symbol for 1, 2, 4 and 8 blocks at 20 dB. A loop that tracks holds the
frequency closer than any estimate.

``top_handoff_locked`` runs 16 channels without frequency offset at random
phases, with B = 1, 4 and 8 in turn. The ten channels with B of 4 or 8 hand
off three frames or more after frame lock, and at least eight channels must
show phase lock in the read of the frame before their handoff, so that the
case exercises the handoff of a phase-locked channel.
``top_handoff_locked_s2`` repeats it with seed 43.

``top_handoff_offset`` runs 16 channels with B = 1 and offsets spread evenly
from -0.002 to 0.002 cycle per symbol, at random phases. Each channel must
show phase lock in a read of the handoff frame or of one of the three frames
after it, and the two frames decided right are counted after the first such
read. Three frames (4,428 symbols) are over twice the lock time of target (c),
2/(BL·Ts) or 1,600 symbols at this loop, which leaves the loop time to pull in
the residual of a one-block estimate.

``top_handoff_relock``, ``_s2`` and ``_zero`` run 16 channels each at 0.25
to 0.35 of full scale, with B = 1 and offsets uniform in +-0.002 cycle per
symbol (seeds 51 and 52) or none (seed 53), and poll every channel for 13
frames. Each channel must show phase lock within 5 frames of its handoff and
hold it on every poll and every beat from then on, have at most 7 payload
label errors in every later frame with at least three frames judged, report
no slip or false-lock correction after its first lock, and end with FREQ
within 1.7e-4 of its offset. The bound of 5 frames was set before the first
run from the re-estimate gains, which take the one-block deviation of 4.9e-4
to about 2.6e-4 in three frames, with two frames more for the loop's own
pull-in. The testbench prints a summary line per channel with the frame of
first phase lock, the frames lost and the final FREQ error.

``top_handoff_image_relock`` runs twelve 64-QAM channels at 27 dB with e3,
full decisions, B = 1, the reset loop gains, the corrector on at rate code 0
and 1 dB and 5 degrees of imbalance, without offset, each starting 48 symbols
ahead of a frame start so that frame lock comes at its first pilot block. It
requires phase lock within 2 frames of the handoff, at most 28 label errors a
frame after it and the other checks above. ``top_handoff_weak`` runs nine QPSK
channels at 14 dB with the reset loop gains and power targets of -32, -48 and
-64 in turn, the initial gain matched, and offsets of 0.011 to 0.028 cycle
per symbol of either sign. FREQ must lie within 5e-3 of the offset in the
poll of the handoff frame, and lock within 2 frames, at most 1 label error a
frame and the other checks above must hold.

``top_handoff_turning`` runs the same 16 hierarchical 16-QAM channels as
``top_handoff_relock`` on seed 90, polled until each is judged, with a bound
of 14 frames from the handoff to phase lock. The bound is that of the sweep
below. ``make handoff-sweep`` (outside CI, about four minutes on eight cores)
runs this case on seeds 201 to 216, each polled for 30 frames, and prints the
distribution of the frames from the handoff to the first phase lock.

``top_handoff_pulled_in`` and ``top_handoff_pulled_in_image`` run 16 64-QAM
channels each at 27 dB with full decisions, the reset loop gains and the
corrector on at rate code 0, without offset, the second with 1 dB and 5
degrees of imbalance. They take the default check with ``+lead_symbols=480``:
the last 480 payload symbols that reach the output ahead of the first framed
frame are judged at the best quarter turn and aligned with the first matched
frame, a channel with at most ``ser`` of them wrong there counts as decided
right in that frame, and from then on every frame must be decided right,
the handoff frame included. ``+lead_decided`` sets how many channels must
qualify, so the check cannot pass by judging none. The image case allows
5e-2 label errors a frame, the rate that the uncorrected image of the first
frames leaves at 27 dB.

``top_handoff_low_target`` and ``top_handoff_low_target_offset`` run eight
QPSK channels at power targets of -80, -96, -112 and -128 in turn, the first
at 20 dB with offsets within +-0.002 and a bound of 3 frames to phase lock,
the second at 14 dB with offsets of 0.01 to 0.03 of either sign and a bound
of 4 frames. ``top_handoff_low_target_6db`` runs QPSK at 14 dB at targets of
-32, -48 and -64 with offsets of 0.01 to 0.03 and a bound of 2 frames.
``top_handoff_8psk_low``, ``_high`` and ``_edges`` run nine 8PSK channels
each at 20 dB with offsets within +-0.002, at targets of -32 to -64 (bound 4
frames), 16 to 64 (bound 2) and -112 to -128 (bound 8). The bounds follow the
2 frames of the unit-energy cases and the loop's bandwidth, which falls with
the e3 gain to half at -6 dB and a quarter at -12 dB. Every one of these
cases also takes the lock_held checks above.

On the design (``make test``, every run bit-exact with the model),
``top_handoff_locked``, ``_s2``, ``top_handoff_relock_zero``,
``top_handoff_image_relock``, ``top_handoff_weak`` and the ten cases above
pass. ``make handoff-sweep`` gives these figures for its 256 channels:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - channels that reach phase lock
     - 256 of 256
   * - frames from the handoff to phase lock
     - median 4, 90th percentile 8, largest 13
   * - frames lost after the handoff
     - 490 in all, at most 11 on a channel
   * - channels that lose their first phase lock
     - 3 (a false lock of the hierarchical decision on a loop that still
       turns, known issues)

``top_handoff_relock`` and ``_s2`` keep their bound of 5 frames, which was set
before their first run from the re-estimate gains, and ``top_handoff_offset``
its bound of 3 frames. A one-block estimate's deviation of about 5e-4 at
20 dB does not allow them on every channel, so all three fail on a few
channels and are listed in ``dv/known_failures.tsv``.

Two cases mix settings across the channels. ``+channel_first`` and
``+channel_step`` place the *n* channels anywhere among the 64, and
``+constellations``, ``+esn0_list``, ``+phase_loops`` (hexadecimal) and
``+gain_targets`` give one value per channel in the order of the channels,
the list repeated when it is shorter. Each channel still takes 400 / *n*
Msample/s, so a channel of the first case gets a sample every 16 cycles and
one of the second every 8. The initial gain is the unit-energy gain times
2\ :sup:`target/64`, capped at 0xFFFF.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Case
     - Stimulus
     - Checks
   * - ``top_handoff_nested``
     - 16 channels 1, 5, ..., 61 at 0.25 to 0.35 of full scale, target 0,
       without offset, each starting 48 symbols ahead of a frame start:
       hierarchical 16-QAM at 20 dB on 1 to 29 and nested 64-QAM at 27 dB on
       33 to 61, CFG_PHASE_LOOP at its reset value on 1, 9, 17, ... and
       0x33EB (BL·Ts = 1e-3) on 5, 13, 21, ..., polled up to frame 7
     - the lead check of ``top_handoff_pulled_in`` (at most 2 label errors
       in the 480 payload symbols ahead of the first framed frame), and on
       every channel that passes it, at least 8 of them
       (``+ahead_only``), at most 7 label errors in every frame from the
       handoff frame on with at least 2 frames after it, no unmatched frame,
       slip or correction, and frame lock held. Phase lock and FREQ once idle
       are not checked (``+idle_lock=0``, ``+freq_bound=0``).
   * - ``top_handoff_high_target``
     - 8 channels 7, 15, ..., 63 at 20 dB and 0.25 to 0.35 of full scale
       with the reset loop gains and offsets uniform in +-0.002 cycle per
       symbol, 8PSK on 7 to 31 and QPSK on 39 to 63, each group at targets
       64, 88, 104 and 127, polled up to frame 10
     - from the second frame after frame lock on (``+judge_from=2``), at most
       1 label error (1e-3) in every frame with at least 6 frames, no
       unmatched frame, slip or correction, and frame lock held. Phase lock
       is not required. A ``target summary`` line per channel gives the frame
       of its first phase lock and the polls and frames that show it.

``make target-sweep`` (outside CI) runs ``top_handoff_high_target`` with
every channel at one target, for each target of ``TARGET_SWEEP_TARGETS``
(0, 64, 88, 104 and 127) and each seed of ``TARGET_SWEEP_SEEDS`` (301 to 303).
``dv/top/target_sweep.py`` then prints, per constellation and target, how
many channels decided every frame right from the third on and the frames from
frame lock to the first phase lock. It fails when a channel decided a frame
wrong or a run was not bit-exact with the model.

Both cases pass, bit-exact with the model. The figures come from
``make build/top/top_handoff_nested/result`` and
``make build/top/top_handoff_high_target/result``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Case
     - Seed
     - Result
   * - ``top_handoff_nested``
     - 10
     - 15 of 16 channels qualify, and each keeps every frame from its
       handoff frame on with no slip or correction. The run takes about
       26 s in the simulator.
   * - ``top_handoff_high_target``
     - 1
     - Every channel decides every frame from frame 3 on right, with no slip
       or correction. QPSK reaches phase lock at every target, in the frame
       of frame lock or the one after it, and 8PSK at 64. 8PSK at 88, 104
       and 127 decides right without phase lock. The run takes about 19 s in
       the simulator.

Seeds 1 to 21 of ``top_handoff_nested``, each run by hand with the same
settings, all pass: 263 of their 336 channels qualify, and every one keeps
its frames.

The planted faults 104 to 114 (``dv/mutants/README.rst``) each drop one term
of the pilots' judgement, the quadrant deferral, the slip window or the
history level, against its unit test and, where one of these cases reaches
the term, against that case. They were run with ``python3 dv/mutants/run.py
--units dv/mutants/units.txt --ids``, which first found both cases passing
without a fault. ``top_handoff_nested`` catches the dropped pilot-settled
term (105) and the removed deferral (109), and ``top_handoff_high_target``
catches the history level dropped from the NCO's rounding (112) and from the
Farrow output (114). No pass of ``top_handoff_nested`` meets the estimate
bound, the deferral's ``blocks`` = B term or the slip window of block B+2,
so only the unit tests show those terms.

The context store without valid bits and slot flags moved 34 rows of the
planted-fault table and changed the lines of rows 1, 14 and 88, which now
plant their faults in the bank's wipe load and in the bank's choice of owner
word or clear word (``dv/mutants/README.rst``). The table still holds 107
rows. Rows 1, 3, 4 and 94 were run with ``python3 dv/mutants/run.py --units
dv/mutants/units.txt --ids``, after ``unit-ctx_store`` and ``unit-ingress``
passed without a fault, and all four were killed. The other repointed rows
were judged by the whole ``make mutants`` of the release.

Blind channels
--------------

A blind channel (CFG_MODE constellation mode 0) is never told its payload
constellation. Its frequency handoff comes at position 36 of block B after frame
lock, B being the pilot blocks of the frequency estimate, and every frame that
starts after the handoff is classified. The classifier scores the first 128
payload symbols of the frame while the loop coasts over the window (frame
positions 36 to 165), and the winner applies from position 166 to the end of
the frame and, through the hold buffer, to every payload beat. Outside the
window the loop tracks with the channel's latest winner, or with QPSK until
it has one. The blind scenarios check, on every checked frame of a blind
channel, that the constellation reported in TUSER is the transmitted one, that
a frame called right carries it on every payload beat, and that its payload
symbol error rate stays under the scenario's limit. A channel's first
classified frame is checked like every other. A frame that matches no
transmitted frame counts as called wrong, and it enters the confusion matrix
under the constellation sent at its place, which the symbol shift of the
matched frames gives. The first locked frame is skipped, because it carries
the frequency handoff and is not classified.

Each blind scenario also writes ``registers.log``, and the comparison checks
STATUS, CLASS_COUNT, SNR, FREQ, LOCK_COUNT, EVENT_MASK and CORRECTION_COUNT of
every blind channel bit for bit against ``status.log``, and the EVENT bits
where the model can tell them. A W1C write of EVENT close to a verdict's
report can clear the bit or leave it, as the interface gives for a report two
or three cycles before the write cycle, and the bit is then left out.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Scenario
     - Stimulus
     - Checks beyond the common ones
   * - ``top_blind_switch_64qam``
     - a blind QPSK carrier at 26 dB tracking a frequency offset of 0.005,
       which turns to 64-QAM at frame 5 and back to QPSK at frame 9 without
       any register write
     - every checked frame called right, EVENT bit 4 set by each switch and
       bit 5 never, two frames or more of each constellation, the first frame
       of each switch checked and called right, phase lock on every beat of
       the frame before it, STATUS and FREQ at the end, no slip, no frame
       lock loss, LOCK_COUNT zero
   * - ``top_blind_switch_8psk``
     - the same with a blind 8PSK carrier (``+from=1``), which turns to
       64-QAM at frame 6 and back to 8PSK at frame 8 (seed 88)
     - as above
   * - ``top_blind_8psk``
     - eight blind 8PSK carriers at 20 dB, 50 Msample/s each, from random
       initial phases, channel 0 at exactly 22.5 degrees and channel 1 at
       67.5 degrees (seed 84)
     - every checked frame called 8PSK, the first classified one included,
       STATUS, no slip
   * - ``top_blind_8psk_first``
     - the same scenario at seed 87, so that other initial phases start the
       first classified frames
     - as above
   * - ``top_blind_freq_blocks``
     - a blind channel at a frequency offset of 0.02 with the estimate over
       four pilot blocks (CFG_MODE[13:12] = 2), its constellation changing at
       every frame
     - FREQ within 1e-3 cycle per symbol of the offset and equal to the
       model's, so the classification windows left the four-block sum alone,
       every frame from block 5 on called right
   * - ``top_blind_cycle``
     - eight blind channels at 50 Msample/s cycling QPSK, 8PSK, 16-QAM and
       64-QAM at 10, 14, 17 and 23 dB, each frame at its constellation's
       Es/N0
     - the confusion matrix and the identification rate over all checked
       frames, which must reach the 96.40 % of the parameter chapter's worst
       point, every constellation checked at least once, no slip, and a
       false-lock correction only at the pilot block after a frame called
       wrong or ambiguous (see `Slips and false-lock corrections`_)
   * - ``top_blind_detectors``
     - four blind channels at 100 Msample/s as in ``top_blind_cycle``, with
       the detectors e1, e2, e4 and e5 (``+other_detectors``)
     - as in ``top_blind_cycle``
   * - ``top_blind_detectors_high``
     - the same with every Es/N0 6 dB higher (``+esn0_offset``)
     - as in ``top_blind_cycle``
   * - ``top_blind_detector_switch``
     - five blind channels at 80 Msample/s with the detectors e1 to e5, QPSK
       carriers at 26 dB tracking frequency offsets of ±0.005, which turn to
       64-QAM at frame 5 without any register write
     - every checked frame called right, two frames or more of each
       constellation, EVENT bit 4 set by the switch and bit 5 never, no slip,
       no frame lock loss, LOCK_COUNT zero, phase lock on every beat of every
       matched frame after the first but the frame of the switch, and in
       STATUS at the end
   * - ``top_blind_hangup``, ``top_blind_hangup_qpsk``
     - five blind channels at 80 Msample/s with the detectors e1 to e5,
       16-QAM at 20 dB or QPSK at 14 dB, every carrier starting at 45 degrees
       without frequency offset or phase noise
     - every checked frame called right, EVENT bits 4 and 5 clear, no slip,
       no frame lock loss, LOCK_COUNT zero, phase lock on every beat of every
       matched frame after the first, and in STATUS at the end
   * - ``top_blind_hangup_8psk``
     - the same with 8PSK at 20 dB, every carrier starting at 0 degrees
     - as above
   * - ``top_blind_stale``, ``top_blind_stale_s2``
     - five blind channels at 80 Msample/s with the detectors e1 to e5,
       16-QAM at 23 dB, 64-QAM from frame 4, whose window (positions 36 to
       165) is turned 26 degrees clockwise, at seeds 110 and 111
     - EVENT bit 5 raised and bit 4 clear in frame 4, the turned frame
       reported as 16-QAM, every other checked frame called right, two
       64-QAM frames or more, a change to 64-QAM afterwards and no further
       ambiguity, no slip, no frame lock loss, LOCK_COUNT zero, phase lock
       on every beat of every matched frame after the first but frames 4 and
       5, and in STATUS at the end
   * - ``top_blind_ambiguous``, ``top_blind_ambiguous_s2``,
       ``top_blind_ambiguous_s3``
     - a blind 16-QAM carrier at 25 dB whose frame 4 carries QPSK with its
       payload at -5 dB, at seeds 95, 96 and 97
     - EVENT bit 5 raised and CLASS_COUNT changed during frame 4, EVENT bit 4
       clear, STATUS reporting 16-QAM in frame 4, at most the low frame and
       the one after it called wrong
   * - ``top_blind_ambiguous_turned``
     - the same carrier, with frame 4 at 25 dB and its window (positions 36
       to 165) turned 9 degrees clockwise, which gives every candidate a
       negative sum
     - as above
   * - ``top_blind_noise_64qam``
     - a blind 64-QAM carrier at 26 dB whose frame 4 carries QPSK with its
       payload at -5 dB (seed 103), without the classifier checks of the low
       frame (``+class_checks=0``)
     - only the low frame called wrong or unmatched, frames 5 and 6 delivered
       and called right under the symbol error limit, STATUS and GAIN at the
       end, no slip, no frame lock loss, LOCK_COUNT zero
       (``+recovery_checks``)
   * - ``top_level_step_up``, ``top_level_step_down``,
       ``top_level_step_up_small``, ``top_level_step_down_small``
     - a blind 16-QAM carrier on channel 2 and an announced 16-QAM carrier
       with hierarchical decisions on channel 3, both at 25 dB and 100
       Msample/s, stepped by +6 dB from amplitude 0.125 or by -6 dB from
       0.25 at the first pilot symbol of their frame 4 (seeds 101 and 102).
       ``top_level_step_up_small`` and ``top_level_step_down_small`` step by
       +3 dB from 0.177 and by -3 dB from 0.25 (seeds 104 and 105)
     - every checked frame called right or in the announced constellation,
       each under the symbol error limit, frames 4 and 5 delivered on both
       channels, GAIN within 10 % of the stepped level's ideal, no slip, no
       frame lock loss, LOCK_COUNT zero
   * - ``top_blind_isolation_alone``, ``top_blind_isolation_shared``
     - blind channel 9 cycling 16-QAM, QPSK, 64-QAM and 8PSK, alone at
       80 Msample/s and at 100 Msample/s among 63 channels (every third one
       blind) whose carriers change constellation at random frames and which
       are reconfigured, restarted, drained and disabled at random
     - channel 9's beats identical in both runs (``blind_isolation``), every
       checked frame called right

A blind channel decides with QPSK until its first winner, so the hang-up
cases start every carrier at an unstable zero of the QPSK decision's S-curve
on its payload, the same angle for all five detectors (a blind channel forms
e3 in place of e2, e4 and e5, and e1 and e3 share these points). For QPSK, 16-QAM and
64-QAM payloads that is 45 degrees. On an 8PSK payload the QPSK decision
falls through zero at 0 and 45 degrees for every detector, and e1 and e3
have their stable point at 22.5 degrees. ``python3 analysis.py --section hangup`` prints these
points from the floating-point model at 20 dB (``dv/model``, about 20
seconds). The QPSK decision also falls through zero at 0 degrees for e2 on
16-QAM, and at 19.5 degrees for e4 and e5 on 16-QAM, which hold a stable
point at 26 degrees.

The stale cases keep a known 16-QAM through a frame of 64-QAM, whose payload
the loop then tracks with the 16-QAM decision. A window of 64-QAM turned by 9
degrees, as in ``top_blind_ambiguous_turned``, is often called 8PSK, so the
window is turned by 26 degrees, which the bit-accurate classifier calls
ambiguous in most windows at 23 dB. Seeds 110 and 111 were chosen because
the model calls the turned window of every channel ambiguous there, with
16-QAM kept.

The blind detector cases were run against the design with the 1/8 scale of
e2, e4 and e5, e3 in their place on blind channels and the lock on the e3
output, in the simulator (``make build/top/<case>/result``) and in Verilator
(``make build/top-verilator/<case>/result``). Every run was bit-exact with
the model and passed:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Runs
     - Frames identified
   * - ``top_blind_detectors``, ``top_blind_detectors_high``
     - 40 of 40 each, no slip and no false-lock correction
   * - ``top_blind_detector_switch``
     - 25 of 25
   * - ``top_blind_hangup``, ``top_blind_hangup_qpsk``,
       ``top_blind_hangup_8psk``
     - 21 of 21, 22 of 22 and 22 of 22
   * - ``top_blind_stale``, ``top_blind_stale_s2``
     - 15 of 20 each, the five turned frames counted as called wrong
   * - ``top_blind_cycle``
     - 174 of 180, as before the change

The ten ``top_scurve_*`` cases and ``make test-targets`` were run again in the
simulator as well and passed, with the figures of target (b) and (c) as
before. These scenarios, whose channels use e3, were run again in the
simulator and passed, bit-exact: ``top_16qam``, ``top_64qam`` and its seeds 2
and 3, ``top_hangup``, ``top_mix``, ``top_slip_64qam``, ``top_switch_qam``
and ``top_switch_64qam`` with their seeds 2 and 3, ``top_switch_back_16qam``,
``top_switch_back_64qam``, ``top_blind_switch_64qam``, ``top_blind_8psk``,
``top_blind_8psk_first``, ``top_blind_freq_blocks``,
``top_blind_ambiguous_s2``, ``top_blind_ambiguous_turned`` and the blind
isolation pair with ``blind_isolation``. The other scenarios were not run
again.

The whole suite was then run on the release RTL by a clean-clone
``.ci/run``, in which every top-level scenario was bit-exact with the model
in the simulator and every run other than the two listed known failures
passed.

The low frame of ``top_blind_ambiguous`` is noise at -5 dB. A window of noise
often has a candidate with a positive sum, so the verdict depends on the
ceilings on the square sums (Constellation classifier, Ceiling). With the
ceilings the model calls the low frame ambiguous at all three seeds.
``top_blind_ambiguous_turned`` reaches the ambiguous verdict by the turn
instead, which the frame sync unit test uses too.

The gain recovery cases ask more than ``top_blind_ambiguous``. After the low
frame of ``top_blind_noise_64qam`` every frame must be delivered and called
right, and the level step cases check the frame whose pilot block carries
the step, so the gain must be back within the symbol error limit by the
first payload symbol after that pilot block. The step is applied to the
samples from the first pilot symbol of the frame on, after the pulse shaping,
as a change of the channel's gain would be.

Against the gain control with the pilot step, run in the simulator and in
Verilator, every run of these cases was bit-exact with the model.
``top_level_step_up``, ``top_level_step_down`` and
``top_level_step_up_small`` pass. ``top_level_step_down_small`` fails,
because single pilots 3 dB under the target lie on the threshold of the
pilot vote, so the step is left to the blocks: frame 4 of the blind channel
matches no transmitted frame and the announced one has 7 label errors.
``top_blind_noise_64qam`` fails. The pilot step leaves the gain 15 to 19/128
octave above its settled value at position 36 of frame 5, frame 5 matches no
transmitted frame and frame 6 has 118 label errors. Before the pilot step
every one of these cases but ``top_level_step_up_small`` failed, with 10 and 21 label
errors in frame 4 after the step of +6 dB.

Results on the design
~~~~~~~~~~~~~~~~~~~~~

The blind, mixed and commit scenarios were run in the simulator against the
merged design, one at a time (``make build/top/<case>/result``). With the
model's loss rule equal to that of this branch's lock detector (16 loud
symbols), every run below was bit-exact against the model, and these
scenario checks passed:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Runs
     - Scenario checks
   * - ``top_blind_switch_64qam``, ``top_blind_8psk``,
       ``top_blind_8psk_first``, ``top_blind_freq_blocks``,
       ``top_blind_ambiguous_turned``, the blind isolation pair and
       ``blind_isolation``, ``top_mix``, ``top_mix_s2``, ``top_mix_s3``
     - pass
   * - ``top_commit_acquire``, ``top_commit_lose``, ``top_restart_commit``
     - pass
   * - ``top_blind_ambiguous``, ``top_blind_cycle``
     - fail, see `Slips and false-lock corrections`_ for the runs with the
       classifier ceilings and the false-lock correction

The model now has the revised loss rule (three loud ticks), and the lock
detector in this branch does not. The runs whose blind or locked channels
lose the phase lock then differ in the phase lock flag and the LLRs from the
first loss on, while their scenario checks give the same verdicts as above.
The known failures list them with the first differing symbol. The same
scenarios run on the Verilator build (``build/top-verilator/<case>/result``)
gave the same verdicts and the same first differing symbols.

Slips and false-lock corrections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame sync splits every step that it resolves after acquisition into a
slip, when the step is a multiple of the symmetry angle of the pass's
constellation, and a false-lock correction otherwise (Frame sync, Slips and
corrections). The scenarios of ``dv/top/tb_top_correction.svh`` turn the
carrier of one announced channel (channel 6, 100 Msample/s) by a set angle at
one transmitted symbol. The plant's carrier takes the angle as
``slip_angle``, a quarter turn unless the scenario sets it. Each scenario
reads LOCK_COUNT, CORRECTION_COUNT and EVENT once idle and writes the
channel's status registers to ``registers.log``.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Scenario
     - Stimulus
     - Checks beyond the common ones
   * - ``top_slip``
     - announced QPSK, a quarter turn at position 700 of frame 5
     - as listed above, and CORRECTION_COUNT zero with EVENT bit 6 clear
   * - ``top_slip_16qam``, ``top_slip_64qam``
     - announced 16-QAM (hierarchical, 20 dB) or 64-QAM (nested, 26 dB), a
       quarter turn at position 700 of frame 5
     - one slip of one 90-degree unit on the next frame-start beat,
       LOCK_COUNT[15:0] one, CORRECTION_COUNT zero, EVENT bit 3 set and bit 6
       clear, every frame but the turned one clean
   * - ``top_slip_8psk``
     - announced 8PSK at 18 dB, a quarter turn
     - as above with a slip of two 45-degree units
   * - ``top_slip_8psk_eighth``
     - announced 8PSK at 18 dB, a turn of -45 degrees
     - as above with a slip of seven 45-degree units
   * - ``top_false_lock``
     - announced 16-QAM with full decisions at 40 dB, no frequency offset or
       phase noise, a step of 24 degrees at position 1300 of frame 5
     - at least 100 payload label errors in the stepped frame, the next
       frame clean, no slip on the output, LOCK_COUNT[15:0] zero,
       CORRECTION_COUNT one, EVENT bit 6 set and bit 3 clear, the interrupt
       raised through EVENT_MASK bit 6 and dropped by the W1C clear

``top_slip_together`` covers the quarter turn on QPSK, 8PSK and hierarchical
16-QAM at 25 dB. It checks LOCK_COUNT and EVENT of the announced channels
itself, and the comparison checks CORRECTION_COUNT of every channel against
the model.

The false lock point of ``top_false_lock`` was taken from the model's
S-curves, which ``python3 analysis.py --section falselock`` prints from
``dv/model`` (about 10 seconds). The noiseless e3 S-curve of the full 16-QAM
decision in the floating-point model falls below zero at its jump at 20.78
degrees and crosses zero upward again at 23.18 degrees, which is a stable
point of the loop. The noisy curve of ``float_model.s_curve``, which
``scurve.py`` uses, keeps that crossing at 35 and 40 dB (23.15 degrees) and
loses it at 32 dB. The bit-accurate detector (``bitexact.phase_error``),
averaged over 4,000 symbols at 40 dB, falls below zero at 21.15 degrees and
crosses upward at 22.95 degrees. The basin below the point is therefore about
2 degrees wide, and the error there is loud. With steps of 30 and 24 degrees
at position 700 the loop left the point after about 150 and 350 symbols,
before the next pilot block. The scenario therefore steps the carrier by 24
degrees 176 symbols before the next pilot block, which resolves a rotation of
one 22.5-degree unit.

In ``top_blind_cycle`` the testbench reads CORRECTION_COUNT and CLASS_COUNT
of every channel at position 700 of every transmitted frame, in the order in
which the channels reach it, and fails a read that lands after position
1400. A rise of CORRECTION_COUNT between the reads of frames f - 1 and f
belongs to the pilot block of frame f. It is allowed when frame f - 1 was
called wrong, matched no transmitted frame, or raised CLASS_COUNT[31:16]
between the reads of frames f - 2 and f - 1. More than one correction at one
pilot block fails.

The cases were run in the simulator against the design with the classifier
ceilings and the false-lock correction (``make build/top/<case>/result``).
Every run was bit-exact against the model, with the registers read once idle
equal to ``status.log``:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Runs
     - Scenario checks
   * - ``top_false_lock``, ``top_slip``, ``top_slip_16qam``,
       ``top_slip_64qam``, ``top_slip_8psk``, ``top_slip_8psk_eighth``,
       ``top_blind_ambiguous_s2``, ``top_blind_cycle``
     - pass
   * - ``top_blind_ambiguous``
     - fail, the frame after the low one has 140 payload label errors
   * - ``top_blind_ambiguous_s3``
     - fail, frame lock lost after the low frame, four frames unmatched

The scenarios whose outcome the new rules can change, and a few others, were
run the same way and passed: the 16-QAM and 64-QAM cases at their first seed
and at seeds 2 and 3, ``top_switch_qam``, ``top_switch_64qam``, the three
``top_mix`` seeds, ``top_skip_pilot``, ``top_hangup``, ``top_slip_together``,
``top_cut_together``, ``top_status_collide``, ``top_reset_sweep``, every other
blind scenario with ``blind_isolation``, the first isolation pair with
``isolation``, the three commit scenarios, ``top_scurve_hier16_high``,
``top_scurve_nested64_high``, ``top_scurve_16qam_high``, ``top_qpsk``,
``top_8psk``, ``top_switch_qam_s2``, ``top_backpressure`` and the three
``top_reset`` seeds. The other scenarios were not run against it. Against the
design without the new rules, every read of CORRECTION_COUNT is answered with
SLVERR and ID reads map version 1, so every scenario fails there.

The ten runs of the first table were repeated on the Verilator build
(``make build/top-verilator/<case>/result``) with the same verdicts, every
one bit-exact. So were ``top_16qam``, ``top_64qam``, ``top_switch_qam``,
``top_switch_64qam``, ``top_mix``, ``top_reset_sweep``,
``top_slip_together``, ``top_status_collide``, ``top_blind_switch_64qam``,
``top_blind_8psk``, ``top_blind_freq_blocks``,
``top_blind_ambiguous_turned`` and the blind isolation pair with
``blind_isolation``, which all passed.

The model's output was also checked against the transmitted symbols of each
new case before the design was run, by an ad hoc comparison of
``expected.log`` with the symbol log of a run with ``+symbols``, and it gave
the verdicts that the design then gave.

Without the correction, ``top_blind_cycle`` reported one slip on channel 1
and two on channel 7. With it, the step of -22.5 degrees on channel 1, after
a frame called wrong, and the step of -112.5 degrees at block 3 of channel 7,
after an ambiguous frame, are corrections. The step of -90 degrees at block 4
of channel 7 follows a QPSK frame at 10 dB that was itself ambiguous, and the
channel had no winner yet. A blind channel that has never identified its
constellation reports every step as a correction, so this step is a
correction too, and the scenario passes with no slip on any channel.

All three ``top_blind_ambiguous`` seeds call the low frame ambiguous and keep
16-QAM. At seed 96 the frame after the low one is called QPSK and no further
frame is missed. At seed 95 the frame after the low one is ambiguous as well
and keeps 16-QAM, but it has 140 payload label errors at positions 36 to 370
while the gain, halved by the noise, recovers, and the limit on a frame
called right fails the scenario. At seed 97 the channel loses frame lock and
slips after the low frame, and four frames match nothing.

With the pilot step of the gain control the three seeds were run again in
the simulator and in Verilator, bit-exact with the model. Seed 97 now
passes, with no slip and no loss of frame lock. Seed 95 fails with 7 label
errors in frame 5, and seed 96, which passed before, fails with 179, because
its frame 5 is now called 16-QAM and counted. The pilot step leaves the gain
at payload position 36 of frame 5 between 6 and 8/128 octave (seed 95) and
between 18 and 20/128 octave (seed 96) above the value it settles to later
in that frame.

I/Q imbalance corrector
-----------------------

The corrector scenarios of ``dv/top/tb_top_iq.svh`` give their carriers the
modulator imbalance of the plant, 1 dB and 5 degrees unless the case sets
another, which puts the image 22.8 dB under the wanted term. Announced QAM
channels take full decisions, because with hierarchical or nested decisions
the corrector adapts only under phase lock. ``top_iq_phase_lock`` is the
exception, because it tests that rule. The carriers of a case run at
100 Msample/s unless the case sets another rate, with frame offset 1,200, so
their frames are
aligned and the testbench reaches a frame position on every channel within
a few cycles. It reads IQ_COEFF of every channel at transmitted positions 400
and 1,300 of every frame and writes each read to ``iq.log`` in the run folder,
with the residual image of that w. The receiver runs about eight symbols
behind the plant's sample count, so both reads lie well inside the span from
position 36 of one frame to position 35 of the next, in which w must not
change. Each case ends by writing the status registers and IQ_COEFF of its
channels to ``registers.log`` for the comparison with the model.

Every read is checked without the model:

* both parts are 13-bit values sign-extended to 16 bits,
* the two reads of a frame are equal,
* from one frame to the next each part moves by at most 127, unless w turns
  to zero, which a disabled pass writes.

The model also predicts the IQ_COEFF reads (``run_model.py``). A pass
reports its coefficient to the status RAM between 66 and 226 cycles after
its sample is taken, so the model compares a read only where no pass in that
span before the read changed the coefficient. This holds for the reads at the
poll positions, and a read that differs fails the run.

Reads across a restart or a reset are not compared. The residual image is
taken in the loop's frame. The phase loop locks on the wanted term, which
turns μ onto the real axis, so there the image term is
ν' = ν e\ :sup:`-j arg μ`, the target is w = ν' / \|μ\|, and a coefficient w
leaves the image

.. math::

   \rho = \frac{|\nu' - w\,|\mu||^{2}}{\big||\mu| - w\,\nu'^{*}\big|^{2}}

The feature's target is ρ ≤ -35 dB after 32 frames at 1 dB and 5 degrees
with the corrector on at rate code 0 from the first sample, for QPSK at
10 dB, 16-QAM at 17 dB and 64-QAM at 23 dB. ``top_iq_converge`` measures it
(``make build/top/top_iq_converge/result``) and prints the figures, with
8PSK at 14 dB and hierarchical 16-QAM at 17 dB beside them, in the line that
begins with ``iq converge: residual image after 32 frames``. Other cases use the same bound to show that w has
converged before their event, or again after it.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Scenario
     - Stimulus
     - Checks beyond the common ones
   * - ``top_iq_converge``
     - QPSK at 10 dB, 16-QAM at 17 dB, 64-QAM at 23 dB, 8PSK at 14 dB and
       hierarchical 16-QAM at 17 dB, announced, at 80 Msample/s, corrector
       on from the first sample
     - ρ ≤ -35 dB in frame 32 on QPSK, 16-QAM and 64-QAM, no slip, no
       frame lock loss and LOCK_COUNT zero on every channel
   * - ``top_iq_blind_cycle``
     - four blind channels cycling QPSK, 8PSK, 16-QAM and 64-QAM at 10, 14,
       17 and 23 dB, each starting at another constellation, corrector on
     - ρ ≤ -35 dB in frame 32, at least 96.40 % of the frames from frame 12
       on identified (the parameter chapter's worst point), frames called
       right under a symbol error rate of 2e-2, no slip, no frame lock loss
   * - ``top_iq_slip``
     - QPSK at 15 dB, 8PSK at 18 dB and 16-QAM at 20 dB turned
       by 90 degrees (8PSK by 45) at position 900 of frame 16, and a second
       QPSK channel turned alike whose pilot block of frame 17 is silenced
     - ρ ≤ -35 dB in frame 16, w of frame 17 equal to that of frame 16 (the
       block resolves the slip with a step), on the silenced channel w equal
       in frames 16 to 18 (a missed block, then the step), exactly one slip
       of one unit on the port and LOCK_COUNT one on every channel over the
       whole run, no frame lock loss, ρ ≤ -35 dB in frame 22
   * - ``top_iq_held``
     - blind 64-QAM at 26 dB and blind 16-QAM at 25 dB, the payload of frame
       14 sent as QPSK at -5 dB
     - ρ ≤ -35 dB in frame 13, EVENT bit 5 set in frame 14, so the frame is
       held, w of frame 15 equal to that of frame 14, ρ ≤ -35 dB in frame
       18, no slip, no frame lock loss
   * - ``top_iq_loop_hold``
     - QPSK at 20 dB and 16-QAM at 25 dB without frequency
       offset, phase noise or clock offset, LOOP_HOLD from position 200 of
       frame 14 to position 800 of frame 16, the carrier turned 45 degrees
       from position 300 of frame 14 to position 300 of frame 16
     - ρ ≤ -35 dB in frame 13, w equal in frames 14 to 17
   * - ``top_iq_enable``
     - QPSK at 15 dB, 16-QAM at 20 dB and 64-QAM at 26 dB with the corrector
       off until a commit written at position 700 of frame 7
     - IQ_COEFF zero up to frame 8, the first enabled one, which drops the
       sums of the disabled frame, CFG_MODE read back, ρ ≤ -35 dB in frame
       24, no slip, no frame lock loss, LOCK_COUNT zero
   * - ``top_iq_restart``
     - QPSK at 15 dB and 16-QAM at 20 dB restarted at position 1,400 of
       frame 16
     - ρ ≤ -35 dB in frame 16, IQ_COEFF zero 16 symbols after the restart
       and in frame 17, ρ ≤ -35 dB in frame 32
   * - ``top_iq_commits``
     - four channels: rate codes 1, 2, 3 and 0 committed for frames 6, 9, 12
       and 15, IQ_HOLD for frames 8 to 11, the corrector off for frames 8 to
       10, and on the fourth channel one commit a frame written at positions
       1,462 to 1,474 before a frame start or 0 to 38 after one
     - w equal in frames 8 to 12 of the held channel (the frame after the
       release drops the sums of a held one), zero in frames 8 to 11 of the
       disabled one, every apply bit-exact with the model, no slip, no frame
       lock loss, LOCK_COUNT zero
   * - ``top_iq_clamp``
     - four QPSK channels at 20 dB with +5 dB, -5 dB, +30 degrees and -30
       degrees of imbalance, whose targets are -0.28, 0.28, -0.27j and
       0.27j, EVENT_MASK 0x80 and IRQ_ENABLE set
     - no clamp event and the interrupt low in frame 20, before any part can
       reach a limit, the part past the range at -4,096 or 4,095 from the
       frame it gets there to the end, EVENT bit 7 on every channel, IRQ_STATUS,
       IRQ_CHANNEL_LO 0xF and the interrupt high, all dropped by the W1C of
       bit 7, a write to IQ_COEFF answered OKAY without effect
   * - ``top_iq_isolation_alone``, ``top_iq_isolation_shared``
     - channel 9 with 16-QAM at 20 dB and the corrector on, a rate commit at
       position 700 of frame 3, alone at 80 Msample/s and at 100 Msample/s
       among 63 channels whose corrector runs at rate code c mod 4 and that
       are reconfigured with random corrector fields
     - channel 9's beats and its registers once idle, IQ_COEFF included,
       identical in both runs (``iq_isolation``), w nonzero and ρ at least
       3 dB under the uncorrected image
   * - ``top_iq_reset``
     - a channel of every constellation at 25 dB with the corrector on,
       reset for 13 cycles at position 900 of frame 8, then a read of
       IQ_COEFF, a CFG_MODE write and a sample offered from cycle 0 of the
       sweep count
     - w nonzero and ρ 3 dB under the uncorrected image before the reset,
       first handshakes in cycle 64 on AW, W and AR and in cycle 65 on the
       sample input, the read answered OKAY with zero, CFG_MODE read back,
       w adapted again by frame 16
   * - ``top_iq_phase_lock``
     - hierarchical 16-QAM at 25 dB and nested 64-QAM at 30 dB, two channels
       of each, without frequency offset, phase noise or clock offset, the
       first 400 payload symbols of frame 7 at 0 dB on the second channel of
       each pair
     - EVENT bit 2 (phase lock lost) in frame 7 on the second channels only,
       w of frame 8 equal to that of frame 7 there and moved on the first
       channels, w moved in frames 7 and 9 on every channel, no slip,
       false-lock correction or frame lock loss from frame 6 on
   * - ``top_iq_blind_unknown``
     - blind QPSK at 20 dB and blind 16-QAM at 25 dB without frequency
       offset, phase noise or clock offset, corrector on from the first
       sample
     - EVENT bit 0 (frame lock) in frame 1, which makes frame 3 the first
       classified frame, w zero up to frame 4 and moved in frame 5, frames 4
       to 6 identified, no slip, false-lock correction or frame lock loss
   * - ``top_iq_hold_apply``
     - QPSK at 20 dB and 16-QAM at 25 dB at 50 Msample/s without frequency
       offset, phase noise or clock offset, LOOP_HOLD written as soon as the
       sample of the pass at position 33 of frame 6 is taken, and cleared at
       position 120
     - w moved in frame 6, w of frame 7 equal to that of frame 6, w moved in
       frame 8, exactly one increment applied under loop hold on each
       channel by the model's count, no slip or false-lock correction

The ``iq_isolation`` comparison runs ``dv/top/compare_channel.py`` with
``--registers``, which also compares the channel's lines of both
``registers.log`` files. The slipped and silenced blocks, the held frame, the
loop hold, the hold bit, the disabled frames, the lost phase lock, the
unknown class and the apply under loop hold are each checked by the rule of
the corrector chapter alone, so these checks need no model.

The last three cases reach the drop reasons that the others do not. In
``top_iq_phase_lock`` the low burst takes the lock detector over its leave
threshold, while the loop stays within half a resolution step of the
pilots. The lock returns within the payload, so the sums of frame 7 alone
are dropped. The pilot block of frame 8 is detected with no step, which the
unchanged slip and correction counts show, so the phase lock is the only
reason. In ``top_iq_blind_unknown`` frame lock comes with the pilot block of
frame 1, the handoff with that of frame 2, and frame 3 is armed and
classified. Its window passes read ``class_known`` 0, so the update of frame
4 drops its sums. The winner of frame 3 lets frame 4 adapt, which moves w in
frame 5.

In ``top_iq_hold_apply`` the decision pass at position 32 runs without the
hold and writes the increment, and the apply pass at position 36 runs under
it. The derotator consumes a due update whatever ``loop_hold`` is and the
corrector chapter makes no exception for it, so w must take the increment.
The testbench takes the sample of a pass to be the second after the last
sample before the symbol's pulse peak, which lies at sample 2(k - 8 - τ) for
symbol k (``PULSE_SPAN`` and the timing offset τ). The run writes
``hold_applies=0:1,1:1`` into ``meta.txt``, and the model fails it unless
exactly one increment on each channel was applied by a pass with loop hold
set, so a misplaced write cannot pass.

Every case of the table, with the ``iq_isolation`` comparison, was run
against the design with the corrector in the simulator and in Verilator,
with the model's prediction of the IQ_COEFF reads, and passed. The figures
of ``top_iq_converge`` are given in the README.

Frequency handoff
-----------------

The scenarios of ``dv/top/tb_top_fade.svh`` test the handoff rule of the
frequency acquisition chapter on six announced channels at 64 Msample/s with
the common impairments and a random carrier phase per channel. Every locked
frame is matched to the transmitted labels, and a frame that matches no
transmitted frame counts as decided wrong, placed by the symbol shift of the
matched frames. The testbench prints FREQ and GAIN of every channel every
10,000 cycles without judging them, so you can see where the handoff lands.

``top_handoff_image`` sends 64-QAM at 27 dB without frequency offset and
with 1 dB and 5 degrees of modulator imbalance. The channels take CFG_MODE
code 4 with e3, full decisions, the reset phase loop gains and the corrector
on at rate code 0 from the first sample, and the estimate spans one pilot
block on the even channels and four on the odd ones (CFG_MODE[13:12] 0 and
2). From the first frame of a channel decided within the limit, every later
locked frame must match and have at most 28 payload label errors (2e-2 of
1,440), and at least 14 such frames must be checked in the run of about 20
frames. No slip or false-lock correction may be reported, on TUSER, in
LOCK_COUNT and CORRECTION_COUNT or in EVENT bits 3 and 6, and frame lock must
hold. The limit is that of the corrector cases for a frame decided right.
The noise alone gives 64-QAM at 27 dB a symbol error rate of about 2e-6, so
the limit is set by the image, 22.8 dB under the wanted term, which the
corrector removes only over tens of frames. A channel that the handoff
throws off decides most of its payload wrong, far beyond the limit.

``top_handoff_fade`` sends QPSK at 18 dB on the even channels and 16-QAM at
24 dB with hierarchical decisions on the odd ones, with offsets within
+-0.002 cycle per symbol, frame offset 1,200, the reset loop gains, frame
miss limit 3 and B = 1. The signal of every carrier is removed for the whole
of frame 2 while its noise goes on at the same power, from the sample at the
pulse peak of the frame's first symbol for one frame of samples. Frame lock
must be set by position 1,000 of frame 1 (EVENT bit 0 and STATUS bit 1), so
the block of frame 1 brings it and the block of frame 2 is a missed block
under frame lock. Once idle, STATUS, FREQ and GAIN are checked as in every
status check, so FREQ must lie within 1e-3 cycle per symbol of the offset,
far from the clamp at 1/16. Every locked frame from frame 4 on must match
and have at most 1 payload label error (1e-3), at least 8 such frames must
be checked, and frame lock must hold. Both points lie 7 to 8 dB above the
operating points of the parameter chapter, where the noise gives a symbol
error rate far below 1e-6, and the single-channel cases allow 2e-3 at 12 and
20 dB. Frame 3 is not judged, because the gain and the loops recover in it.
Slips and corrections are printed, not judged, because the loop's phase
wanders while the carrier is absent, and a slip after frame 3 already fails
the frame check.

Both cases were run against the design with the handoff that needs a found
block and hands off zero under phase lock, in the simulator
(``make build/top/top_handoff_fade/result`` and
``make build/top/top_handoff_image/result``) and in Verilator
(``build/top-verilator/<case>/result``), with the same verdicts and figures,
and every run was bit-exact with the model. ``top_handoff_fade`` passes. FREQ lies within 2.1e-5 cycle
per symbol of every offset once idle, and no payload label error occurs from
frame 4 on. ``top_handoff_image`` passes since the pilot span of 1 to 34.
With the span of 1 to 35 it failed on channel 4 alone, and the other five
channels handed off zero under phase lock and passed, with at most 22 payload label errors in a frame. The 1 dB and
5 degree imbalance biases the lag-one estimate by -5.4e-4 cycle per symbol
with the pilot sequence, whatever the carrier phase, which follows from the
image term of the stripped pilots. The carrier of channel 4 has an initial
phase of 41.6 degrees, near the hang-up point, so its phase lock is still
clear at pilot 35 of its first block after frame lock (TUSER[4] is 0 on every
beat of frames 2 to 4), and it took the biased estimate. Its frames 2 to 6
then matched no transmitted frame, with one slip and two false-lock
corrections.

Classifier unit test
--------------------

The unit testbench ``dv/unit/classifier`` drives ``jd_classifier`` alone with
222 windows from ``vectors.txt``, which ``make_vectors.py`` writes from the
bit-accurate classifier's error words and score, applying the classifier
chapter's ceilings itself. The windows cover every candidate at its operating
Es/N0, at 30 dB and without noise, at residual phases from -6 to +6 degrees,
pairs of candidates whose handicapped scores differ by -1, 0 and +1, every
candidate's square sum and the 8PSK square sum just under and just over their
bounds, noise from -20 to +6 dB, windows without a positive sum, words
that saturate the turn and clamp the error, and for every entry of the log
table, one higher and one lower, a window whose verdict changes with it.
They run on four channels at the four-cycle spacing or wider, and the
testbench returns each channel's union word as the frame sync would. Four
cycles after every window pass the union write must equal the running sums of
the model, and after every verdict pass the verdict word and the class event
must equal the model's. The folder's ``README.rst`` gives the details.

Gain control unit tests
-----------------------

``dv/unit/agc`` drives ``jd_agc`` alone on nine channels with random idles
and drains, and returns a power measure for every second output sample after
40 cycles, as the SNR unit would. A reference written from the gain control
chapter predicts the gain and both gained samples of every pass, and it keeps
the power bank word as the chapter packs it, with the pilot state in its top
bits at frame positions 0 to 35. Locked channels take frame flags from a
frame schedule of 260 strobes that starts at position 36, as frame lock
does. The frames are shorter than the block's own frame, which the gain
control cannot tell, because it reads only the position of each measure.

The testbench issues no pass while the banks sweep their rows after reset,
and it sets ``fresh`` on the first sample pass of every channel, where the
reference takes the configured initial gain. The channel at the target of
+3 dB is cleared once, after 1,500 of its samples, as the ingress would clear
it: in a cycle without a pass, once no pass or power measure of the channel
is left in the unit, and with its next pass at least four cycles later. The
reference then starts that channel again from the clear words of the gain
bank, the power bank and the gain slot. The run must count one clear and ten
fresh passes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Channel
     - Checks beyond the bit-exact passes and the settled gain (1.5 %)
   * - three channels without frame lock, one frozen, one at a target of +3 dB
     - the channel at +3 dB back at its initial gain on its first pass after
       the clear
   * - locked, level +8 dB at the first pilot of frame 3
     - a pilot step
   * - block code 7, locked at strobe 1300, level -9 dB at frame 3, frame
       lock lost after position 35 of frame 5
     - the free block of 1300 symbols dropped without a step at lock, a pilot
       step
   * - locked and frozen, level +8 dB at frame 3
     - a pilot section without a pilot step
   * - silent, block code 5
     - five steps of +31
   * - locked at a target of +6 dB, level +9 dB at frame 3
     - pilots at +15 dB measured above the block's clamp, a pilot step of
       -23 to -25 (about -9 dB)
   * - block code lowered from 6 to 0 with 500 symbols in the block
     - the block dropped without a step

``dv/unit/agc_slot`` sends whole blocks of equal powers to two channels and
checks that a due step meets a frozen pass and is discarded, and that an
unfrozen one applies at its count modulo 32. It waits out the banks' sweep
after reset and sets ``fresh`` on the first sample pass of each channel. At
the end it clears one channel with a step pending, in a cycle without a pass,
and restarts it at a new initial gain (5,793) from count 0. The step must
not apply at its count after the clear, and the first pass must take the new
initial gain, which differs from the gain of the bank's clear word.

Phase detector unit test
------------------------

The unit testbench ``dv/unit/phase`` drives ``jd_phase_detector`` open loop
and, through the real derotator, closed loop. Every error word is compared
with the integer rules of the lock model package and, away from decision
boundaries, with real arithmetic, and every phase lock flag and lock event
with the package's lock detector fed the e3 word of the same decision. A
directed block holds noiseless QPSK at 8 degrees on half the channels and at
12 degrees on the other half, with every detector. On the e3 word every
channel locks at 8 degrees and none at 12, while e1, e2 and e4 would lock at
12 degrees on their own output and e5 never at 8. Beside these checks the testbench keeps
cover bins that it fills from the model, not from the design, and the run
fails if one stays empty:

* a positive and a negative error of every detector e1 to e5 under every
  decision set (full QPSK, 8PSK, 16-QAM and 64-QAM, hierarchical 16-QAM,
  nested 64-QAM and blind),
* the clamp at 511 and at -512 for e1 and e3 (with their scale of 1/8, e2 and
  e4 stay within 256 and e5 within 32, so they never reach it),
* every decision magnitude that the model's decision sets give, each
  multiplied by e1 at least once.

On its own (``make build/coverage/unit/phase/1/result`` and ``.../2/result``,
merged), the test covers 125 of 168 lines (74.4 %) and 51 of 89 branches
(57.3 %) of ``jd_phase_detector`` without exclusions, and every line and
branch with them. Every line it misses is a case item of ``level_code`` or
``scale_by_level`` whose statement is a ``return``. Verilator places a case item's counter after the
item's statements, so a returning item never reaches its counter and reads
zero although it runs. The coverage exclusions list these items with that
reason, and the third bin above shows from the model's side that they run.
The configuration block ``jd_regs_config`` needs no exclusion. Its own test
(``make build/coverage/unit/regs_config/1/result``) covers all 88 of its lines
and 30 branches.

The functions ``pilot_differences`` and ``pilot_quadrant`` of
``jd_frame_sync_window`` and ``square_table`` of ``jd_classifier`` also run
only at elaboration and are excluded as whole functions. With these exclusions,
the frame and classifier unit tests merged (``make coverage UNIT_TESTS="frame
classifier" TOP_CASES=``, which fails its target because it leaves out the
other tests) cover every line and branch of ``jd_frame_sync_window`` and
every line and 25 of 28 branches of ``jd_classifier``. The three branches
left are ``if`` arms that end in ``return``.

Register unit test
------------------

Beyond the register map, timing and races, the register testbench
``dv/unit/regs`` checks two rules of the interface chapter against its cycle
model.

Every strobe pattern is written to CTRL, EVENT, EVENT_MASK, IRQ_ENABLE and to
two read-only registers, and each result is compared with the strobe rules of
the interface chapter as well as with the model. While COMMIT, RESTART and
DRAIN are written the channel is held busy, so that the copy engine cannot
clear COMMIT before it is read.

Every counter is taken across its limit from a preloaded value. The testbench
writes a status row two steps below every limit into both copies of the
status RAM model and into the cycle model, then drives four passes that step
each counter. SYMBOL_COUNT, SCURVE_SUM (upward and downward) and
SCURVE_COUNT must wrap, and both halves of LOCK_COUNT and CLASS_COUNT must stop
at 0xFFFF. DISCARD_COUNT, INPUT_COUNT and OUTPUT_COUNT are preloaded in their
flops three steps below the limit and stepped five times, and only
DISCARD_COUNT must stop. The preload names the macro models of the status
RAM, so it builds only while that RAM uses five 64-bit register-file macros,
which is the case at 64 channels. CORRECTION_COUNT is preloaded and stepped
with the other counts.

The corrector's registers have tests of their own. ``test_corrector_mode``
commits all 16 combinations of the CFG_MODE enable, hold and rate fields and
checks each in the word read at issue, and writes byte 2 and the reserved
bits 19 to 17 alone. ``test_coefficients`` reads IQ_COEFF of channels 0, 37
and 63 with both parts at the ends of their range, writes the words of the
coefficient block whose low bits match channel 0's offsets and checks that
channel 0 is unchanged, expects SLVERR at 0x2100 and 0x3FFC, and clears a
coefficient with a restart. ``test_events`` raises EVENT bit 7 and takes it
through EVENT_MASK to the interrupt, and ``test_status_read_race`` places
IQ_COEFF reads around the write cycle of their update.

Ingress reset case
------------------

The ingress testbench asserts reset in mid-traffic and presents a sample and
an ENABLE write for one channel while reset is active. The source follows the
AXI4-Stream reset rule, so a transfer that it holds when reset is asserted is
dropped and TVALID stays low until reset ends. The ENABLE write is then taken
in cycle 64 after reset and is in force from cycle 65, the first sample is
accepted in cycle 65 and looked up in cycle 66, and the test expects both
samples kept: INPUT_COUNT 2 and DISCARD_COUNT 0, in both simulators. The
source used to keep the transfer that it held across the reset. That stale
sample was then the first one accepted, and it was discarded unless its
channel was the one being enabled. Its channel came from the random traffic
before the reset, which differs between the two simulators.

Targets (b) and (c)
-------------------

Target (b) compares the steady-state phase-error variance of the design with
that of the floating-point model of the same loop at BL·Ts = 1e-3, at 10 dB
for QPSK and 17 dB for 16-QAM. The ``variance`` scenario runs both points on
two channels. You give the loop gains with ``+phase_loop`` (the
CFG_PHASE_LOOP value in hex) and add ``+symbols``, so that the transmitted
symbols, the carriers' settings and the received samples are all in the run
folder. The floating-point model then runs on the same
received samples, so both see the same noise. The phase error of the design
is taken from the bit-accurate model, which is checked bit-exact against the
design on the same run.

Target (c) asks that 95 % of 1,000 16-QAM trials at 20 dB from a uniformly
random initial phase lock within 2/(BL·Ts) symbols with hierarchical
decisions. The ``lock_trials`` scenario runs one trial per channel, 64 at a
time, with the initial phases in ``carriers.txt``. The 1,000 trials run on the
bit-accurate model, and the design is checked bit-exact against the model on
at least one run of 64 trials. Reports of this target say that it was
measured this way.

Neither scenario has a case file, and neither measurement is part of
``make test-top``. Their cases need the loop gain bytes for BL·Ts = 1e-3 from
the model and a run length of about 110,000 symbols for (b) and 4,000 symbols
per trial for (c).

Assertions
----------

Most units carry a checker module in ``rtl/``, bound into the unit by
``rtl/jd_checkers.f``, so the same concurrent assertions run in the unit
tests and the top-level tests in both simulators. Two checkers are bound to
``jd_demod_top`` itself. ``jd_demod_top_checker`` reads only the ports and
checks both sides of every handshake, so that a fault of a testbench driver
shows as well as one of the block. ``jd_demod_flow_checker`` counts samples,
passes, symbol strobes and beats per channel from the top level's internal
nets. The properties that the proofs hold are listed with their concurrent
twins in ``formal/README.rst``. The sequences are written with counters and
auxiliary flops in the checkers, without ``or``, ``within`` or ``[->N]``,
because Verilator does not check those operators.

End-to-end properties
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``pass_from_sample``, ``drain_after_every_sample``,
       ``clear_after_every_sample``
     - A channel issues at most as many sample passes as it has counted
       samples (accepted and not discarded), and exactly as many when its
       first drain pass is issued and when it is cleared.
   * - ``pass_has_sample``, ``pass_sample_in_order`` (ingress checker)
     - Every sample pass carries the oldest counted sample of its channel not
       yet issued, bit for bit.
   * - ``beat_from_symbol``, ``beats_complete_when_idle``
     - The checker keeps the hold buffer's fill per channel from the symbol
       strobes and drain passes at the timing output, with K = 143. Each
       strobe of a full buffer and each drain pass of a nonempty one expects
       one beat. No beat enters the egress beyond that count, and when the
       channel's last pass in flight retires the counts are equal.
   * - ``beat_sent_once``, ``beat_in_order`` (egress checker)
     - No channel sends more beats than entered the egress, and every beat
       leaves whole and in entry order.
   * - ``issue_within_bound`` (ingress checker)
     - A counted sample is issued within 32 open cycles of its channel from
       the cycle its accept flag is set. An open cycle has a credit free and
       no drain pass selected, and is not a clear cycle while the channel has
       a commit copy queued.
   * - ``beat_not_early``, ``beat_on_port_in_time`` (egress checker)
     - A beat on the port is the oldest in the egress and entered at least
       four cycles before, and the oldest beat is valid on the port from the
       fourth cycle after its entry on.
   * - ``read_response_in_time``, ``write_response_next_cycle``
     - RVALID rises no later than 67 cycles after the AR handshake, plus one
       cycle for each write completed while the read waits. BVALID rises in
       the cycle after the write address and data are both held.

The issue bound is the one of the ingress chapter (Queue and issue). The
checker counts the open cycles of each channel on its own, so a clear cycle
is left out only for the channel that the scheduler holds back in it. The
two egress assertions check the output latency of the output chapter: a beat
becomes valid in the fourth cycle after its entry or in the cycle after the
handshake of the beat ahead of it, whichever is later, which gives both the
earliest and the latest figure for a ready sink. The read bound is the
interface's h + 3 with at most 64 cycles of configuration copies, and it
allows one cycle for every write completed during the wait, which covers the
COMMIT writes.

Port protocol
~~~~~~~~~~~~~

``jd_demod_top_checker`` asserts that the block keeps each output beat and
each host response unchanged until its handshake, takes one write and one
read at a time, answers each request once and never before it, keeps its
ready outputs low in reset and during the initialization sweep (cycles 64 and
65 of the interface) and holds every valid and IRQ output low in reset. On
the driver side it asserts that the channelizer and the host hold VALID and
the payload until READY, and that no valid or ready input is unknown out of
reset. The last check can only fire in the simulator, because Verilator has
no unknown values.

Negative tests
~~~~~~~~~~~~~~

``dv/assertions/negative.tsv`` lists deliberate faults, each with the file,
the text it replaces, the new text, the test that runs it and the assertions
that must fire. ``make negative`` runs ``dv/assertions/negative.py``, which
copies the repository under ``build/assertions/`` once per group of faults
that share a test build, plants every fault of the group behind its own
plusarg (``+negative_ID``), and runs the test first without a fault and then
once per fault in the simulator and in Verilator. A fault passes only if every
named assertion appears in the log of that run. A build error, a time-out, or
a clean run that fails or fires a named assertion makes it fail. The logs are
kept in ``build/assertions/logs/`` and the verdicts in
``build/assertions/summary.tsv``. The Verilator runs continue past the first
failed assertion, so every assertion that fires is in the log. Such a run
can then end with its own test passed, which is why the verdict is taken from
the log and not from the test's result.

The target is not part of ``make test``, because its three Verilator builds
of planted copies alone take longer than the CI budget on a shared machine.

The table below gives the last results, from runs of the unit and top-level
groups on their own while other jobs loaded the eight cores. The times are
wall-clock and include the Verilator builds of the planted copies, which took
about 8 minutes for a unit and over 40 minutes for the top level on that
machine.

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 18 20

   * - Group and tests
     - Faults
     - Simulator
     - Verilator
     - Time (simulator, Verilator)
   * - ``unit/ingress/1`` (ingress and egress)
     - 22
     - 22 fire
     - 22 fire
     - 12 min, 25 min for both unit groups
   * - ``unit/ctx_store/1`` (bank, queue, slot)
     - 9
     - 9 fire
     - 9 fire
     - included above
   * - ``top_reset``, ``top_reset`` with ``+host_delay=3``,
       ``top_backpressure``, ``top_restart_commit``
     - 20
     - 20 fire
     - 20 fire
     - 27 min, 42 min

The fault ``egress_valid_early`` of ``beat_not_early`` was added after these
runs and run alone (``python3 dv/assertions/negative.py --only
egress_valid_early``): the clean ``unit/ingress/1`` passed and the fault fired
``beat_not_early`` in the simulator and in Verilator.

The 13 faults of the assertions added with the pilot step of the gain
control, the timing hold, the held payload and the scaled phase detectors
were run alone with ``python3 dv/assertions/negative.py --only``, each group
in both simulators. ``ingress_starve`` and ``egress_valid_early`` were run
again in the same way, because ``issue_within_bound`` now counts the open
cycles of each channel. Every clean run passed and fired none of the named
assertions, and every fault fired its assertion in both simulators. A whole
``make negative`` on the release RTL followed. It ran all 65 faults in
both simulators in about 33 minutes of wall-clock time on a machine shared
with other runs, and every one of the 130 runs fired the assertion it names,
with every clean run passing.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Faults and their assertions
     - Simulator
     - Verilator
   * - ``unit/agc/1``
     - ``agc_power_write_lost`` (``power_write_five_after_measure``),
       ``agc_step_every_pass`` (``slot_write_at_block_end``),
       ``agc_block_step_coarse`` (``coarse_step_at_pilot_end``),
       ``agc_vote_kept`` (``vote_cleared_after_pilots``)
     - 4 fire
     - 4 fire
   * - ``unit/frame/1``
     - ``frame_window_whole_frame`` (``a_class_window``),
       ``frame_hold_lost`` (``a_timing_hold``),
       ``frame_hold_parity`` (``a_timing_hold_pass``),
       ``frame_hold_any_mode`` (``a_timing_hold_blind``),
       ``frame_clear_with_verdict`` (``a_union_owner``)
     - 5 fire
     - 5 fire
   * - ``unit/frame_step/1``
     - ``frame_iq_live_on_fail`` (``a_iq_drop_on_fail``),
       ``frame_increment_with_step`` (``a_update_one``,
       ``a_update_increment``),
       ``frame_write_back_dead`` (``a_iq_write_back``),
       ``frame_handoff_apply_armed`` (``a_update_handoff``)
     - 4 fire
     - 4 fire
   * - ``unit/phase/1``
     - ``phase_e5_unit`` (``e5_values``),
       ``phase_e2_aligned`` (``scaled_range``),
       ``phase_lock_error_offset`` (``lock_takes_e3``)
     - 3 fire
     - 3 fire
   * - ``unit/timing/1``
     - ``timing_held_error`` (``queue_write_held``)
     - 1 fires
     - 1 fires
   * - ``unit/ingress/1``
     - ``ingress_starve`` (``issue_within_bound``),
       ``egress_valid_early`` (``beat_not_early``)
     - 2 fire
     - 2 fire

The four faults of ``unit/frame_step/1`` came with the corrector's
adaptation and were run alone with ``python3 dv/assertions/negative.py
--only``, in both simulators. The five faults of ``unit/frame/1`` were then
run again in the simulator alone, because their file changed with it,
and every one fired its assertion.

The two faults of the sign pair assertions of the phase detector,
``phase_pair_late`` (``iq_pair_per_symbol``) and ``phase_pair_range``
(``iq_pair_range``), run on ``unit/lock/1``, whose testbench drives the phase
detector without the derotator. They were run alone with ``python3
dv/assertions/negative.py --only phase_pair_late phase_pair_range``, and
each fired its assertion in the simulator and in Verilator.

The fault ``phase_queue_unclamped`` (``status_matches_write``) came with the
9-bit queue word of the phase loop, which the write now carries clamped. It
was run together with ``phase_e5_unit`` and ``phase_e2_aligned``, whose
assertions now read the error word of the status report, with ``python3
dv/assertions/negative.py --only phase_queue_unclamped phase_e5_unit
phase_e2_aligned``. The clean ``unit/phase/1`` passed, and each fault fired
its assertion in the simulator and in Verilator.

The I/Q corrector, the clamped 9-bit queue word of the phase loop and the
rewrite of the checkers' delay registers and messages added or changed
assertions in the derotator, frame sync, phase detector, register block,
lock detector, hold buffer, SNR and egress checkers. Each new or changed
assertion without a row got one, with a one-line fault in the design. Each
row whose design line had moved since its last run was run again. Every old
line was still found exactly once, so no row's text changed. The timing
checker changed only in a message, and ``rtl/jd_timing.sv`` has not changed
since the release run, so ``timing_held_error`` was not run again. The
rows were run with ``python3 dv/assertions/negative.py --only`` and the row
names, in five calls, each in the simulator and in Verilator. The two calls
with top-level rows used ``--limit 1800``, the wall-clock limit of a
top-level run. Every clean run passed and fired none of the named
assertions. Every fault fired each assertion that its row names in both
simulators, 98 fault runs in all. The calls took 3 to 20 minutes each on
the shared machine, the longest being the two with a top-level Verilator
build.

.. list-table::
   :header-rows: 1
   :widths: 16 42 22 10 10

   * - Test
     - New rows and their assertions
     - Rows run again
     - Simulator
     - Verilator
   * - ``unit/derotator/1``
     - ``derotator_status_every_pass`` (``iq_one_output_per_pass``,
       ``idle_output_zero``), ``derotator_step_steps_coeff``
       (``iq_coefficient_at_apply``), ``derotator_disabled_kept``
       (``iq_disabled_zero``), ``derotator_handoff_write_stuck``
       (``handoff_registered``, ``update_store_age``),
       ``derotator_increment_store_lost`` (``update_store_single_write``),
       ``derotator_step_in_store`` (``update_store_ports_apart``),
       ``derotator_slot_read_idle`` (``reads_on_symbol``)
     -
     - 7 fire
     - 7 fire
   * - ``unit/regs/1``
     - ``regs_coefficient_unsigned`` (``coefficient_read_from_status``)
     -
     - 1 fires
     - 1 fires
   * - ``unit/phase/1``
     - ``phase_held_not_coasting`` (``coast_zero``),
       ``phase_write_count_off`` (``write_per_symbol``)
     - ``phase_e5_unit``, ``phase_e2_aligned``,
       ``phase_lock_error_offset``, ``phase_queue_unclamped``
     - 6 fire
     - 6 fire
   * - ``unit/lock/1``
     - ``lock_write_on_hold`` (``write_follows_read``),
       ``lock_blind_tracks`` (``blind_default``)
     - ``phase_pair_late``, ``phase_pair_range``
     - 4 fire
     - 4 fire
   * - ``unit/frame/1``
     - ``frame_coast_at_store`` (``a_coast``)
     - the five rows of ``unit/frame/1``
     - 6 fire
     - 6 fire
   * - ``unit/frame_step/1``
     - ``frame_update_lead_short`` (``a_update_pass``),
       ``frame_step_zero_written`` (``a_update_step``),
       ``frame_handoff_channel_flip`` (``a_handoff``),
       ``frame_iq_start_missed`` (``a_iq_field_start``),
       ``frame_sum_floor`` (``a_iq_field_range``),
       ``frame_spoil_at_verdict`` (``a_iq_spoil``)
     - the four rows of ``unit/frame_step/1``
     - 10 fire
     - 10 fire
   * - ``unit/agc/1``
     -
     - the four rows of ``unit/agc/1``
     - 4 fire
     - 4 fire
   * - ``unit/output/1``
     - ``hold_channel_flip`` (``output_aligned`` of the hold buffer),
       ``hold_beat_lost`` (``beat_from_read``), ``hold_status_lost``
       (``status_on_access``), ``snr_write_channel_flip``
       (``write_after_read``)
     -
     - 4 fire
     - 4 fire
   * - ``unit/ingress/1``
     -
     - ``egress_shift_stalled``, whose ``output_held`` now compares the beat
       with a register of the last cycle
     - 1 fires
     - 1 fires
   * - ``top_reset``
     - ``top_derotator_report_every_pass`` (``derotator_report_paired``),
       ``top_derotator_report_channel`` (``aligned_same_channel``, with its
       new derotator tag), ``top_sign_pair_late`` (``a_iq_signs``)
     - ``top_read_response_slow``, ``flow_retire_channel``,
       ``flow_beat_dropped``
     - 6 fire
     - 6 fire

``derotator_report_paired``, the derotator tag of ``aligned_same_channel``
and ``a_iq_signs`` check reports that another unit hands over. In
``unit/regs_status/1`` and ``unit/frame_step/1`` the testbench drives those
reports, so these faults sit in the derotator and the phase detector and run
on ``top_reset``. ``update_store_age`` bounds the age of the update store's
word at 3 cycles. The derotator testbench writes the updates itself and
keeps that bound, so the row holds the handoff write enable high, which
rewrites the store in every cycle after the first handoff.

Every clean run passed and fired none of the named assertions. In the
Verilator run of ``flow_beat_dropped`` the demapper checker's assertions
reached the error limit of that time (10,000) before
``beats_complete_when_idle`` fired. With the present limit of a million the
same fault, rerun on the same build, fired it eight times, as in the
simulator. ``make negative`` runs all its copies in parallel, now 34 (17
groups in both simulators), so it takes about as long as its longest group.
In the release run that was the top-level Verilator group, at 33 to 45
minutes on a loaded machine. The Verilator group of ``unit/regs`` now
takes about 30 minutes on its own, because several of its faults hang the
host until the testbench's watchdog.

A whole ``make negative`` on the final RTL of release 1.1 ran the table as
it stood with the 20 rows below, 118 faults, in about 60 minutes on a
machine shared with a CI run. Every one of the 236 runs showed the
assertion it names, with every clean run passing. The 94 rows after them
were added later and run alone.

The 20 rows below give every assertion of the derotator, lock detector,
frequency estimator, SNR, hold buffer and demapper checkers a fault, except
``a_union_known`` (see the list of known reasons). Each plants one line in
the design. ``a_accumulate_pilot`` and ``a_clear_first_pilot`` check the
requests that the frame sync sends the frequency estimator, so their faults
sit in ``rtl/jd_frame_sync.sv``, and the group runs on ``unit/freq/1``,
whose testbench contains both units. The rows were run with ``python3
dv/assertions/negative.py --only`` and the row names, in the simulator and
in Verilator. Every clean run passed and fired none of the named
assertions, and every fault fired its assertion in both simulators, 40
fault runs in all. Each call took 1 to 5 minutes on the shared machine.
Two rows were replaced after a first fault fired nothing (see below), so
the ``unit/freq/1`` and ``unit/output/1`` groups were then run once more
in one call with all their new rows as they stand in the table, and all 30
runs fired again.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Test
     - New rows and their assertions
     - Simulator
     - Verilator
   * - ``unit/derotator/1``
     - ``derotator_write_channel`` (``bank_write_after_read``),
       ``derotator_count_off`` (``output_aligned`` of the derotator)
     - 2 fire
     - 2 fire
   * - ``unit/lock/1``
     - ``lock_loss_late`` (``written_state_range``),
       ``lock_acquired_moment`` (``event_matches_state``),
       ``lock_loss_off_tick`` (``loss_at_tick``)
     - 3 fire
     - 3 fire
   * - ``unit/freq/1``
     - ``freq_accumulate_data`` (``a_accumulate_pilot``),
       ``freq_clear_every_pilot`` (``a_clear_first_pilot``),
       ``freq_write_early`` (``a_union_write``), ``freq_handoff_lost``
       (``a_handoff_source``), ``freq_handoff_scale`` (``a_handoff_value``)
     - 5 fire
     - 5 fire
   * - ``unit/output/1``
     - ``snr_symbol_flip`` (``output_aligned`` of the SNR unit),
       ``snr_blind_mode_constellation`` (``blind_constellation``),
       ``snr_power_early`` (``power_on_symbol``), ``snr_cross_doubled``
       (``error_positive``), ``snr_scale_first_entry``
       (``scale_in_table``), ``hold_fill_past_full`` (``fill_in_range``),
       ``hold_read_written_slot`` (``banks_apart``),
       ``demapper_beat_every_pass`` (``entry_aligned``),
       ``demapper_qpsk_slot`` (``beat_fields_legal``),
       ``demapper_idle_stale`` (``idle_entry_zero``)
     - 10 fire
     - 10 fire

The derotator, SNR and hold buffer checkers each have an assertion named
``output_aligned``, and the script matches the name alone. The logs of
``snr_symbol_flip`` were read, and in both simulators the assertion that
fired is the SNR unit's (``tb_output.u_snr.u_checker``).

The SNR unit test sends the SNR unit symbol passes only. A first fault that
measured the power of every pass therefore fired nothing, and the row of
``power_on_symbol`` now takes the power a stage early. The half of that
assertion that forbids power on a pass without a symbol is not shown by
any unit test. A first fault of ``a_handoff_value`` that shifted the angle
one bit less also fired nothing in either simulator, so the row adds half
of the lowest step of the handoff instead.

``loss_at_tick`` compares the loss with the tick that the lock detector
carries itself, so a fault in the decode of the tick is not seen by it.
The row moves the loss count off the tick instead.

The 94 rows below give a fault to the assertions of the classifier and
timing NCO checkers, to the other assertions of the gain control, timing,
phase detector, frame sync and register block checkers, and to the
assertions of the covered checkers that had none. Six assertions of that
set got no row, and they are added with their reasons to the list below.
Most rows plant one line in the design. An assertion on the far side of a
port is given a fault in the model that drives that port, as the top-level
rows of the host and the channelizer already were. These are the host
model of ``unit/regs`` (``write_address_held``, ``write_data_held`` and
``read_address_held``), the channelizer of ``unit/ingress``
(``input_held``) and the slot consumer of ``unit/ctx_store``
(``count_no_skip``). Assertions that check a report that another unit
hands over run on the top level, where that unit exists.

The rows were run with ``python3 dv/assertions/negative.py --only`` and the
row names, first with ``--simulators simulator`` and then with
``--simulators verilator``, a few groups a call so that the Verilator builds
did not all run at once. The top-level calls used ``--limit 1800``. Every
clean run passed and fired none of the named assertions. Every fault fired
the assertion it names in both simulators, 188 fault runs in all. The
Verilator calls took 5 to 40 minutes on the shared machine. The longest
were ``unit/regs/1``, where several faults hang the host until the
testbench's watchdog of 3 million cycles, and the top-level group with its
build.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Test
     - New rows and their assertions
     - Simulator
     - Verilator
   * - ``unit/classifier/1``
     - ``class_verdict_write_lost`` (``a_union_write`` of the classifier),
       ``class_window_write_lost`` (``a_window_write``), ``class_error_floor``
       (``a_error_range``), ``class_sums_not_loaded`` (``a_sum_range``),
       ``class_event_lost`` (``a_event``), ``class_event_channel``
       (``a_event_fields``), ``class_quiet_ignored``
       (``a_confirmed_ceilings``), ``class_winner_flip`` (``a_verdict_word``)
     - 8 fire
     - 8 fire
   * - ``unit/frame_class/1``
     - ``class_window_at_verdict`` (``a_pass_kind``)
     - 1 fires
     - 1 fires
   * - ``unit/timing/1``
     - ``nco_stuff_strobe_lost`` (``stuff_keeps_strobe``),
       ``nco_strobe_on_skip`` (``skip_without_interpolant``),
       ``nco_mid_with_strobe`` (``single_interpolant``),
       ``timing_valid_early`` (``pass_latency`` of the timing unit),
       ``timing_channel_flip`` (``pass_channel`` of the timing unit),
       ``timing_status_on_drain`` (``drain_without_strobe``),
       ``timing_nco_on_drain`` (``nco_write_only_for_samples``),
       ``timing_nco_write_channel`` (``nco_write_channel``),
       ``timing_gardner_write_idle`` (``gardner_write_only_for_samples``),
       ``timing_count_skip`` (``strobe_count``),
       ``timing_queue_read_every_sample`` (``queue_read_on_strobe``),
       ``timing_queue_write_lost`` (``queue_write_after_read``),
       ``timing_queue_count_off`` (``queue_write_symbol``)
     - 13 fire
     - 13 fire
   * - ``unit/agc/1``
     - ``agc_valid_early`` (``pass_latency`` of the gain control),
       ``agc_channel_flip`` (``pass_channel`` of the gain control),
       ``agc_read_on_drain`` (``reads_only_for_samples``),
       ``agc_write_on_drain`` (``write_two_after_read``),
       ``agc_drain_sample`` (``drain_passes_zero``)
     - 5 fire
     - 5 fire
   * - ``unit/phase/1``
     - ``phase_lock_between_symbols`` (``lock_with_write``)
     - 1 fires
     - 1 fires
   * - ``unit/frame/1``
     - ``frame_flags_lock_lost`` (``a_flags_unlocked``),
       ``frame_announced_not_applied`` (``a_class_announced``),
       ``frame_flags_kept`` (``a_flags_frame_pass``), ``frame_start_late``
       (``a_flags_position``), ``frame_label_flip`` (``a_flags_label``),
       ``frame_slip_every_pass`` (``a_flags_slip``),
       ``frame_commit_unrequested`` (``a_commit``), ``frame_status_early``
       (``a_status``), ``frame_acquired_flip`` (``a_status_events``),
       ``frame_correction_with_slip`` (``a_status_step_kind``)
     - 10 fire
     - 10 fire
   * - ``unit/regs/1``
     - ``regs_write_address_drop`` (``write_address_held``),
       ``regs_write_data_drop`` (``write_data_held``),
       ``regs_read_address_drop`` (``read_address_held``),
       ``regs_sweep_skip`` (``sweep_in_order``), ``regs_sweep_not_stopped``
       (``sweep_ends``), ``regs_sweep_done_in_reset`` (``sweep_once``),
       ``regs_ports_open_early`` (``ports_closed_in_sweep``),
       ``regs_commit_kept_after_copy`` (``commit_cleared_by_copy``),
       ``regs_copy_loses_request`` (``commit_kept_by_request``),
       ``regs_commit_dropped`` (``commit_cleared_only_by_copy``),
       ``regs_drain_not_busy`` (``drain_done_when_busy``),
       ``regs_restart_not_busy`` (``clear_when_restarting``),
       ``regs_clear_wins_event`` (``events_kept``),
       ``regs_correction_upper_half`` (``correction_read_from_status``),
       ``regs_clear_copy_unpending`` (``copy_when_pending``),
       ``regs_engine_with_issue`` (``shadow_read_one_user``),
       ``regs_request_not_pending`` (``issue_copy_pending``)
     - 17 fire
     - 17 fire
   * - ``unit/regs_config/1``
     - ``config_copy_in_reset`` (``active_write_one_user``),
       ``config_engine_enabled`` (``engine_copy_idle``),
       ``config_engine_channel_or`` (``engine_copy_lowest``),
       ``config_clear_onehot_flip`` (``copy_onehot_matches``),
       ``config_copy_channel_flip`` (``active_written_after_copy``),
       ``config_grant_withheld`` (``host_read_served``),
       ``config_ports_open_early`` (``shadow_write_one_user``),
       ``config_write_on_issue_read`` (``active_read_not_written``)
     - 8 fire
     - 8 fire
   * - ``unit/regs_status/1``
     - ``status_update_channel_flip`` (``aligned_update_channel``),
       ``status_update_every_cycle`` (``update_spacing``),
       ``status_pipe_kept_in_reset`` (``sweep_without_traffic``),
       ``status_slip_counted_as_correction`` (``corrections_follow_event``),
       ``status_write_lost`` (``update_write``)
     - 5 fire
     - 5 fire
   * - ``unit/ingress/1``
     - ``egress_read_without_room`` (``output_room_for_read``),
       ``egress_retire_channel_flip`` (``retire_in_flight``),
       ``ingress_clear_in_flight`` (``clear_when_idle``),
       ``ingress_copy_every_issue`` (``copy_issue_applied``),
       ``ingress_copy_not_busy`` (``busy_while_copy_queued``),
       ``ingress_drain_without_read`` (``read_with_issue``),
       ``ingress_stale_taken`` (``commit_stale_ignored``),
       ``ingress_source_drop`` (``input_held``)
     - 8 fire
     - 8 fire
   * - ``unit/ctx_store/1``
     - ``slot_count_skipped`` (``count_no_skip``)
     - 1 fires
     - 1 fires
   * - ``top_reset``
     - ``top_derotator_strobe_lost`` (``a_rotated_pass``),
       ``top_derotator_count_off`` (``a_rotated_channel``),
       ``top_drain_busy_in_reset`` (``no_config_read_in_sweep``),
       ``top_drain_every_channel`` (``no_issue_read_in_sweep``),
       ``top_restart_busy_in_reset`` (``no_clear_in_sweep``),
       ``top_timing_status_early`` (``sample_reports_paired``),
       ``top_frame_status_early`` (``symbol_reports_paired``),
       ``top_snr_status_early`` (``snr_report_paired``),
       ``top_lock_event_idle`` (``lock_on_symbol``),
       ``top_hold_status_lost`` (``hold_on_symbol``),
       ``top_hold_access_every_pass`` (``drain_without_sample``),
       ``top_retire_every_pass`` (``retire_after_hold``),
       ``top_freq_zero_extended`` (``freq_sign_extended``),
       ``top_noise_top_bit`` (``noise_zero_extended``)
     - 14 fire
     - 14 fire
   * - ``top_commit_acquire``, ``top_blind_hangup``, ``top_false_lock``
     - ``top_commit_lead_lost`` (``commit_request_in_time``),
       ``top_class_event_stuck`` (``verdict_on_symbol``),
       ``top_slip_with_correction`` (``frame_step_one_kind``)
     - 3 fire
     - 3 fire

The gain control and timing checkers both have ``pass_latency`` and
``pass_channel``, and the classifier and the frequency estimator both have
``a_union_write``. Each of these rows runs on a unit test that holds only
the checker it names, except ``freq_write_early`` on ``unit/freq/1``, which
holds both checkers of ``a_union_write``. The logs were read. The fired
assertion is ``tb_classifier.u_dut.u_checker``, ``tb_agc.u_dut.u_checker``
or ``tb_timing.u_dut.u_checker`` as named, and in the simulator run of
``freq_write_early`` it is the estimator's
(``tb_freq.u_dut.u_freq_est.u_checker``).

Several first faults fired nothing and were replaced before the runs above.
In ``unit/regs`` a sweep that never ends hangs the host before the
testbench's first configuration read. At the top level a reset leaves every
channel disabled, so opening the sample port in the sweep gave no
configuration read on ``top_reset`` or ``top_reset_sweep``. The rows of
``no_config_read_in_sweep`` and ``no_issue_read_in_sweep`` start drain
passes from reset instead. A commit lead of zero fired nothing on
``top_restart_commit``, whose commit is copied by the restart, so the row
runs on ``top_commit_acquire``. In ``unit/regs_config`` an engine copy
never meets an issue copy and a host read never meets an issue read, so the
row of ``shadow_read_one_user`` runs on ``unit/regs``, and the row of
``host_read_served`` withholds the grant in the cycle after a copy. The
testbench of ``unit/regs_status`` starts its sweep two cycles after the
reset, so a wrong reset value of the update pipeline missed
``sweep_without_traffic``, and the row keeps the report flags through the
reset instead.

Nine rows give a fault to the assertions of the handoff rule of the frequency
acquisition chapter and of the trusted pilot resolution. On ``unit/freq/1``
they are ``freq_handoff_locked_value`` (``a_handoff_locked_zero``),
``freq_restart_sum_kept`` (``a_sum_restart`` and ``a_restart_zero_sum``),
``freq_weak_restart_lost`` (the same two and ``a_handoff_strong``),
``freq_weak_handoff`` (``a_handoff_strong`` and ``a_handoff_source``) and
``frame_weak_handed_off`` (``a_handed_off``). On ``unit/frame_class/1`` they
are ``frame_handoff_missed_block`` (``a_handoff_found``) and
``frame_blocks_restart_at_miss`` (``a_blocks_count``), on ``unit/frame/1``
``frame_untrusted_resolved`` (``a_untrusted_step``, ``a_untrusted_state`` and
``a_untrusted_event``), and on ``unit/frame_step/1``
``frame_step_zero_written``. Each was run with ``python3
dv/assertions/negative.py --only`` in both simulators. Every clean run passed
and fired none of the named assertions, and every fault fired all the
assertions it names and failed its test in both simulators.

The re-estimation of the frequency removed the text of the nine rows above
and of ``frame_handoff_apply_armed``, ``freq_clear_every_pilot`` and
``freq_handoff_scale``. Each row now plants the same fault in the line that
holds its rule today. ``freq_handoff_locked_value`` names
``a_handoff_settled_zero``, and ``frame_weak_handed_off`` sets the frame
sync's handed_off at a first payload symbol that did not hand off, because
the weak test now lives in the estimator, which gives the frame sync its
handed_off. Fourteen rows were added for the new and changed checks:
``freq_handoff_quiet_value`` (``a_handoff_settled_zero``),
``freq_reestimate_missed_value`` (``a_handoff_zero`` and
``a_reestimate_zero``), ``freq_reestimate_gain`` (``a_handoff_value``),
``freq_reestimate_sets_handed_off`` (``a_handed_off``),
``freq_reestimate_skipped`` (``a_reestimate`` and ``a_handoff_source``),
``freq_decide_late`` (``a_decide_first_payload``) and
``freq_weak_target_wrapped`` (``a_sum_restart`` and ``a_restart_zero_sum``)
on ``unit/freq/1``; ``frame_reestimate_apply_missing``
(``a_update_handoff_every``), ``frame_freq_kept_flip``
(``a_union_freq_merge``) and ``frame_freq_pilot_35``
(``a_union_freq_position`` and ``a_accumulate_pilot``) on
``unit/frame_step/1``; and ``lock_quiet_on_write_only``
(``quiet_of_word_read``), ``lock_level_above_unit``, ``lock_mean_fraction``
and ``lock_target_wrapped`` (each ``thresholds_follow_target``) on
``unit/lock/1``.

These 23 rows were run with ``python3 dv/assertions/negative.py --only`` in
both simulators, on the unit tests of the re-estimation. On ``unit/freq/1``,
``unit/frame_class/1`` and ``unit/frame_step/1`` the clean runs passed, and
every row fired all its assertions in both simulators except two.
``freq_reestimate_missed_value`` fired nothing and its test passed, because
no trial makes a re-estimate from a missed block while L and the quiet
judgement are clear. ``freq_weak_target_wrapped`` fired nothing, because no
test gives the estimator a power target of 120 to 127, the only targets
that a k formed in eight bits changes. Both rows stay and fail. The four
rows of ``unit/lock/1`` were run after the lock test judged a coasting pilot
pass with the full decision's thresholds, as the phase detector chapter now
gives, and each fires its assertion in both simulators with a clean run
that passes.

The settled judgement of the handoffs and the lock error shifted by whole
octaves of the power target removed the text of four rows. Each row now plants
the same fault in the line that holds its rule today.
``freq_handoff_quiet_value`` drops the settled term of the handoff's zero,
which now covers every handoff of a channel that is not blind.
``lock_quiet_on_write_only`` drops the quiet judgement of a pass that does not
write, which ``quiet_of_word_read`` now reads inside the lock detector, because
the port carries the settled judgement. ``lock_level_above_unit`` scales by a
level above unit energy. ``lock_target_wrapped`` forms the half octaves of the
package's power level in eight bits and now names ``error_follows_target``,
because a wrapped target of 120 to 127 gives the error the shift of a target
of -128 while the thresholds stay unscaled. Four rows were added for the new
and changed checks: ``lock_settled_count_low`` (``settled_of_word_read``) takes
the settled count from bit 1 of C, ``lock_error_octave_kept``
(``error_follows_target``) shifts the error of the first octave below unit
energy by two bits, as at unit energy, ``freq_blind_settled_zero``
(``a_handoff_value``) zeroes a blind channel's first handoff under the settled
judgement, and ``frame_settled_withheld`` (``a_handoff_settled_zero`` of the
frame sync checker) hides the settled judgement from the estimator alone. The
timing and phase detector checkers did not change, so they have no new row.

These eight rows, the other rows of ``unit/lock/1`` and the unchanged rows
of ``a_handoff_settled_zero`` and ``a_handoff_value``
(``freq_handoff_locked_value``, ``freq_handoff_scale`` and
``freq_reestimate_gain``) were run with ``python3 dv/assertions/negative.py
--only``, first with ``--simulators simulator`` and then with ``--simulators
verilator``. Both clean runs passed in both simulators, and all 19 rows fired
every assertion that they name in both. The logs show
``frame_settled_withheld`` firing only in the frame sync checker,
``freq_blind_settled_zero`` only in the estimator's, and
``freq_handoff_quiet_value`` in both. ``lock_quiet_on_write_only`` cannot
change an output, because the state moves on the quiet judgement of written
passes alone, so its test passes in Verilator, which continues past the
assertion.

The history level of the timing recovery added ``interpolant_on_level_grid``
to the timing checker, with the row ``timing_interpolant_level_lost``, which
drops the factor 2\ :sup:`h` of the interpolant. The change moved lines of
``rtl/jd_timing.sv`` and ``rtl/jd_timing_nco.sv``, so all 15 rows of
``unit/timing/1`` were run with ``python3 dv/assertions/negative.py --only``
and the row names, in both simulators. Both clean runs passed, and every row
fired the assertion that it names in both simulators.

The settlement on the pilots added four assertions and five rows.
``frame_aligned_near_turn`` (``a_pilots_aligned_rule``) also aligns a
trusted block at r32 of 1, on ``unit/frame/1``. ``frame_aligned_spoiled``
(``a_pilots_aligned_kept``) clears the alignment with every spoil write of the
corrector, on ``unit/frame_step/1``, the unit test that runs the corrector. On
``unit/freq/1``, ``frame_aligned_withheld`` (``a_handoff_pilots_bound`` of the
frame sync checker) hides the alignment from the estimator,
``freq_pilot_zero_lost`` (``a_handoff_pilots_zero`` and
``a_handoff_pilots_bound``) drops the zero of a loop settled on its pilots,
and ``freq_pilot_bound_dropped`` (``a_handoff_value``) drops the lower bound
of the angle. These five rows and the seven rows of ``a_handoff_value``,
``a_handoff_settled_zero`` and the untrusted resolution
(``freq_handoff_scale``, ``freq_reestimate_gain``, ``freq_blind_settled_zero``,
``freq_handoff_locked_value``, ``freq_handoff_quiet_value``,
``frame_settled_withheld`` and ``frame_untrusted_resolved``) were run with
``python3 dv/assertions/negative.py --only``, once with ``--simulators
simulator`` and once with ``--simulators verilator``. Every clean run passed,
and every row fired all the assertions that it names in both simulators. The
simulator's logs show ``frame_aligned_withheld`` firing only
``a_handoff_pilots_bound`` and ``freq_pilot_bound_dropped`` only
``a_handoff_value``. Under ``frame_aligned_spoiled`` the frame step test
passes in Verilator, which continues past the assertion, because that test
does not read the flag.

The context store without valid bits removed the text of six rows and the
assertion of a seventh. Each of the six now plants the same kind of fault in
the line that does its job today. ``bank_valid_lost`` drops the owner write
of the read cycle from the bank's forwarding, so the read returns the older
RAM word, and ``bank_forward_stale`` drops the staged write from it. Both
name ``newest_data``, which now also covers what ``newest_valid`` checked.
``bank_data_unmasked`` keeps the wipe out of the RAM, so a cleared channel
reads its stale word instead of the clear word (``newest_data``).
``queue_error_flip`` flips bit 0 of the error read from the RAM row
(``read_error_value``). ``ingress_drain_early`` and ``ingress_stale_taken``
keep their faults on the lines that now hold the queued-channel term of the
drain and the stale term of the request take. ``bank_valid_idle`` left the
table with ``idle_not_valid`` and the bank's valid output, because the read
word has no meaning outside the data cycle of a read.

Every new assertion of the bank, queue and ingress checkers has a row:

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Row
     - Fault
     - Assertion
   * - ``bank_access_in_sweep``, ``queue_access_in_sweep``
     - the testbench's owner starts two cycles before the sweep ends
     - ``no_access_in_sweep``
   * - ``bank_sweep_short``, ``queue_sweep_short``
     - the sweep stops after row 0
     - ``sweep_clears_rows``
   * - ``bank_clear_while_wipe_waits``, ``queue_clear_while_wipe_waits``
     - the testbench clears without the span of CLEAR_SPAN cycles
     - ``clear_after_wipe``
   * - ``bank_write_into_wipe``, ``queue_write_into_wipe``
     - the testbench clears the channel that is written in the same cycle
     - ``write_not_wiped_channel``
   * - ``bank_wipe_wrong_row``, ``queue_wipe_wrong_row``
     - the wipe is written into the row of the next channel
     - ``wipe_takes_free_cycle``
   * - ``bank_wipe_held``, ``queue_wipe_held``
     - the testbench writes in every cycle, so no wipe finds a free cycle
     - ``wipe_lands_in_time``
   * - ``bank_wipe_forward_flip``, ``queue_wipe_forward_error``
     - a read of a channel whose wipe waits gets a wrong word, or the staged
       error instead of zero
     - ``newest_data``, ``read_error_value``
   * - ``ingress_clear_beside_pass``
     - the clear goes out after a cycle that issued a pass
     - ``clear_in_free_cycle``
   * - ``ingress_clear_other_channel``
     - the clear names the channel next to the picked one
     - ``clear_of_candidate``
   * - ``ingress_span_short``
     - the span ends after 24 cycles
     - ``clear_span``
   * - ``ingress_issue_when_forced``
     - the queue issues in the forced free cycle
     - ``restart_force_free``
   * - ``ingress_restart_starved``
     - channel 5 is never ready for the restart engine
     - ``restart_not_starved``
   * - ``ingress_fresh_flip``
     - every sample pass carries the inverse of the fresh flag
     - ``pass_fresh_first``
   * - ``ingress_drain_fresh``
     - every drain pass carries the fresh flag
     - ``drain_not_fresh``
   * - ``ingress_clear_not_fresh``
     - the clear puts the commit record in state ``IDLE``
     - ``commit_record_fresh``
   * - ``ingress_fresh_kept``
     - the record stays ``FRESH`` after the first sample
     - ``request_after_first_sample``

The faults of the sweep, the span, the same-cycle write and the long wipe
are planted in the testbench agents of ``unit/ctx_store``, because these
assertions check what the ingress and the owners guarantee and the bank and
queue cannot break it themselves. The ``unit/ctx_store/1`` rows were run with
``python3 dv/assertions/negative.py --only`` and the row names. Both clean
runs passed, and all 18 rows fired the assertions that they name in both
simulators. The simulator's logs show each sweep and wipe-forward row firing
only in the checker of its own bank or queue.

The ``unit/ingress/1`` rows (the two repointed, the nine new and
``ingress_commit_state``) were run in the same way. Both clean runs passed,
and every row fires its assertion in both simulators.
``ingress_restart_starved`` fires ``restart_not_starved``, which watches
every channel. ``ingress_span_short`` fires ``clear_span`` in the unit
test's case of four channels restarted within one span.
``ingress_commit_state`` writes state code 3, which is now ``COMMIT_FRESH``,
so it now names ``pass_fresh_first``, which its fault fires. With four
states every code of the two-bit record is legal, so ``commit_state_legal``
can fail only on an unknown value and has no negative test of its own.

The table now holds 269 rows.

These assertions have no negative test for a known reason:

* ``pass_channel_range`` and the channel range checks of the context store
  cannot fire at 64 channels, because the 6-bit channel field has no code out
  of range.
* ``request_not_in_apply``: the ingress unit test presents requests of a
  channel in the cycle of its own apply, but two terms of the take
  condition refuse each of them (the record in state ``SCHEDULED`` and the
  applying sample of the same channel), so no one-line fault reaches it.
* ``clear_after_samples``: the ingress unit test's restarts find the
  channel's queue empty, so no one-line fault reaches it.
* ``drain_after_every_sample``: none of the top-level cases of the table
  drains a channel. The unit twin ``drain_after_samples`` is shown.
* ``write_one_at_a_time`` and ``read_one_at_a_time`` need a fault in the block
  and an eager host at once, because the host models wait for each response.
* ``inputs_known`` has no row, and cannot fire in Verilator.
* ``producer_in_time``, ``read_not_overtaking`` and ``write_ahead_of_due`` are
  shown by the unit test ``ctx_store_late``, which drives late producers and
  counts the failures that it expects.
* ``a_union_known`` and the unknown-value half of ``a_handoff_value`` can
  fire only on an unknown value. Verilator has none, and every testbench
  that contains the frequency estimator (``unit/freq``, ``unit/frame_step``
  and the top level) starts the design from random two-state values in the
  simulator, so a register that is never loaded holds a number and not an
  unknown. A fault that never loaded the estimator's stage 13 (``if
  (accumulate_s12)``) did not fire ``a_union_known`` in either simulator on
  ``unit/freq/1``, and the row was dropped.
* ``sample_ring_room`` only guards the checker's own storage of 16 waiting
  samples per channel.
* ``second_needs_first``: both instants compare the same distance with the
  same step, the second with half the phase range added to the distance, so
  a second instant without a first needs a wrong comparison. With the first
  comparison inverted the loop of ``unit/timing`` made no stuff, and with
  the second inverted it made no skip, so neither fault fired (the first was
  run in the simulator, the second in both simulators).
* ``gain_range``: the linear gain is an entry of the exponent table (32,768
  to 65,182) shifted right by 0 to 7 bits, so only a wrong first or last
  entry can take it out of range, at the lowest or the highest log gain.
  ``unit/agc`` reaches neither. In the simulator a fault in the last entry
  left the test passing, a fault in the first entry failed the test at a
  higher octave without firing the assertion, and a gain halved throughout
  fired nothing.
* ``a_spacing`` checks the spacing of the passes that the ingress issues.
  With the ingress's spacing check removed, ``top_reset`` still passed in
  the simulator and fired neither ``a_spacing`` nor ``issue_spacing``,
  because no channel of that case has samples waiting close together. The
  unit twin ``issue_spacing`` is shown.
* ``a_class_unused`` needs a pass with an unused mode code (5 to 7), which
  no testbench that contains the frame sync sends.
* ``copy_applied_once``: an apply moves the commit record out of the
  scheduled state, and a copy waiting in the queue blocks a second apply as
  well. With the queue's check removed, ``unit/ingress/1`` passed in the
  simulator and the assertion stayed silent, so a one-line fault does not
  reach it.
* ``no_issue_copy_in_clear``: the fault of its ingress twin
  ``copy_not_in_clear_cycle`` left ``top_restart_commit`` passing in the
  simulator with no copy in a clear cycle. The twin is shown in
  ``unit/ingress``.

Functional coverage
-------------------

The cover points of this plan are covergroups, collected by ``make coverage``
as ``dv/coverage/README.rst`` describes. The top-level testbench samples them
from its own view of the block: the plant's settings, the host's transactions
at the AXI4-Lite port and the beats at the stream ports. The configuration of
a channel is the CFG_MODE and CFG_GAIN values that the host last committed.
Events inside a unit that the ports cannot show are sampled in the unit
testbenches of the phase detector, the classifier and the register block,
from their stimulus and their reference models. The pilots' flags that the
pass at position 36 reads, and the deferred and zeroed frequency handoffs
that follow from them, are such events, but no unit testbench samples them
into a covergroup, so the plan has no bin for them. ``make coverage`` fails when a bin below has no
hit in a passing run, so a scenario that fails its own checks adds nothing,
unless the bin is listed with its reason in
``dv/coverage/known_missed_bins.tsv``. Such a bin is reported as a known
miss, and the target fails once it is hit, so that the list only shrinks.
One bin is listed there now (`Frequency handoff and timing history`_).
The last column names the runs that hit each bin, and
``build/coverage/report.txt`` gives every count.

Decisions and constellation changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cg_decision`` is sampled at the first payload beat of every frame under
frame lock, with the constellation from TUSER. ``cg_transition`` is sampled
at the same beat when the previous frame was also locked and the channel
tracked across the boundary, that is, phase lock was set on the last beat
before the frame start and on the frame start itself.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_decision``
     - constellation (QPSK, 8PSK, 16-QAM, 64-QAM) × detector (e1 to e5) ×
       decision set (full, hierarchical 16-QAM, nested 64-QAM, blind), 50
       bins. Hierarchical decisions with another constellation than 16-QAM
       and nested ones with another than 64-QAM are ignored, because a
       channel with the bit set takes the full decision for QPSK and 8PSK.
     - full, hierarchical and nested: the ``top_scurve_*`` cases, one
       detector a channel. Blind with e3: the blind scenarios and
       ``top_mix``. Blind with e1, e2, e4 and e5: ``top_blind_detectors``,
       ``top_blind_detectors_high``, ``top_blind_detector_switch``, the three
       ``top_blind_hangup`` and the two ``top_blind_stale`` cases
   * - ``cg_transition``
     - from (4) × to (4) × announced or blind, each while tracking, 32 bins
     - announced: ``top_switch_qam``, ``top_switch_64qam`` and the three
       ``top_switch_back_*`` cases, which make all 12 changes, the 4 pairs
       without a change by every announced scenario. Blind:
       ``top_blind_switch_64qam``, the blind isolation pair, ``top_mix`` and
       ``top_blind_freq_blocks``. 8PSK to 64-QAM and back:
       ``top_blind_switch_8psk``
   * - ``cg_slip``
     - slip size 45 to 315 degrees in steps of 45, from TUSER[8:6] in the
       channel's units (45 degrees for 8PSK and blind channels, 90 for the
       others)
     - ``top_slip_sizes``, 90 degrees also ``top_slip`` and
       ``top_slip_together``
   * - ``cg_timing_event``
     - skip or stuff × position of the symbol in its frame: first pilot
       (positions 0 and 1), other pilots, first payload (36 and 37) and
       payload, read from the beat spacing as under `Skips and stuffs`_
     - ``top_skip_pilot`` and ``top_skip_payload``, the only scenarios
       that time the beats. The first places its events on the first pilot
       symbol, the second on the first payload symbol

Frequency handoff and timing history
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cg_history`` is sampled on every output beat, each of which carries the
symbol of a strobe pass, with the history level h that the timing recovery
takes from the power target of the committed CFG_GAIN (timing recovery
chapter, History level). ``cg_late_step`` is sampled in the handoff
scenario, which reads STATUS, EVENT and LOCK_COUNT of every channel once in
every frame. Block k is the k-th frame after the first one read with frame
lock, as the scenario places the handoff, and the count stops at a frame
that was not read or at a loss of frame lock. A step is counted when the
read of block B+2 of a channel announced as 16-QAM or 64-QAM with the
hierarchical bit shows a rotation in STATUS[7:5] and EVENT shows neither a
slip nor a correction. A step under 45 degrees reads 0 in STATUS[7:5] and is
not counted.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_history``
     - history level 0, 1 and 2, 3 bins
     - 0: every case at the reset target. 1: ``top_handoff_8psk_high``
       (targets 32 and 64) and ``top_handoff_high_target`` (64). 2:
       ``top_handoff_high_target`` (88, 104 and 127)
   * - ``cg_late_step``
     - a step corrected and not reported in block B+2, on a hierarchical
       16-QAM or a nested 64-QAM channel, 2 bins
     - hierarchical: ``top_handoff_turning``, whose turning loops pull in
       late. Nested: no case, and the bin is listed in
       ``known_missed_bins.tsv``. Only the handoff cases read the status in
       every frame, and ``top_handoff_nested`` is the only one of them with
       nested channels. The frame unit test shows the same step of a nested
       carrier corrected and not reported

Streams and rates
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_input``
     - symbol rate of the sample's carrier, from the channelizer's schedule:
       0.5 to 1, 1 to 2, 2 to 5, 5 to 10, 10 to 25, 25 to 50 and exactly 50
       Msym/s. Cycles since the same channel's last sample: under 4, 4,
       5 to 7, 8 or more
     - ``top_throughput`` (0.5 to 1 and 2 to 50 Msym/s),
       ``top_backpressure_sweep`` (1 to 2 Msym/s), ``top_burst`` (under 4),
       ``top_jitter`` (5 to 7), every 100 Msample/s carrier (4)
   * - ``cg_stream``
     - share of the cycles with TVALID high at the output that TREADY is
       low, over windows of 1,024 cycles: none, under 25 %, 25 to 50 %,
       50 to 75 %, 75 % or more. Share of idle input cycles while the source
       runs: none, under 10 %, 10 to 50 %, 50 to 99.9 %, all
     - ``top_backpressure_sweep`` (every stall level), ``top_throughput``
       (no idle input), the single-channel cases (mostly idle), ``top_idle``
       (all, in its hold of 3,072 cycles)
   * - ``cg_reset``
     - reset phase (idle, in traffic, during the initialization sweep) ×
       port (AW, W, AR, sample input) with a handshake in the first cycle
       in which the port opens after the reset
     - ``top_reset_sweep``, whose four resets are made in traffic, in the
       sweep and idle. A reset counts as in traffic when a sample was taken
       or an output beat was valid within 16 cycles before it. The output
       port carries no beat before a sample has passed, so it has no bin

I/Q corrector
~~~~~~~~~~~~~

``cg_iq`` is sampled at the first IQ_COEFF read of every frame in the
corrector scenarios. The update is the change from the read of the frame
before, and a kept coefficient is binned by the reason that the scenario
created and checked.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_iq``
     - update applied, or w kept with the corrector off, with IQ_HOLD, under
       LOOP_HOLD, at a pilot step, at a missed pilot block, after a held
       frame, without frame lock, without phase lock on a hierarchical
       channel and on a blind channel before its first winner, and an update
       applied under LOOP_HOLD. Rate code 0 to 3 of the committed CFG_MODE
       at an applied update. Each part read at -4,096 and at 4,095
     - applied: every corrector case. Off: ``top_iq_enable``,
       ``top_iq_commits``. IQ_HOLD and the rate codes: ``top_iq_commits``.
       LOOP_HOLD: ``top_iq_loop_hold``, ``top_iq_hold_apply``. Step and
       missed block: ``top_iq_slip``. Held frame: ``top_iq_held``. Without
       frame lock: ``top_iq_restart``. Without phase lock:
       ``top_iq_phase_lock``. Before the first winner:
       ``top_iq_blind_unknown``. Applied under LOOP_HOLD:
       ``top_iq_hold_apply``. The limits: ``top_iq_clamp``

Host port
~~~~~~~~~

``dv/common/tb_axil_coverage.svh`` watches the AXI4-Lite handshakes in both
the top-level and the register testbench.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_host_access``
     - each of the 27 registers (IQ_COEFF included) and unmapped addresses
       × read and write,
       response OKAY and SLVERR × read and write. EXOKAY and DECERR are
       ignored, because the block never answers them
     - ``tb_regs`` (``test_access_types``, ``test_unmapped``), and the
       register map check of every top-level run. IQ_COEFF: the corrector
       cases, the write in ``top_iq_clamp``
   * - ``cg_host_collision``
     - write address before, after and in the same cycle as the write data,
       a read in progress while a write is, a CFG read answered in
       h + 3 and one delayed behind configuration copies
     - ``tb_regs`` with its random host delays and
       ``test_cfg_read_behind_copies``, ``top_backpressure``
   * - ``cg_event_read``
     - each EVENT bit 0 to 7 seen set in a read
     - ``tb_regs`` (``test_events``), the status and blind scenarios. Bit 7
       (coefficient clamp): ``tb_regs`` and ``top_iq_clamp``

Register block
~~~~~~~~~~~~~~

The register testbench places each collision of the interface chapter at a
set offset from the internal event it meets, which its model knows, and
samples the offsets that its tests record.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_regs_collision``
     - write cycle of COMMIT and of a CFG write from 3 cycles before to 3
       after a copy cycle, CFG reads behind 1 to 9 copies, a W1C write of
       EVENT from 2 cycles before to 1 after the update that raises the bit,
       a status read from 2 before to 2 after the update write cycle, the
       mirror clear from 4 before to 3 after an update read cycle and a
       second clear 0 to 2 after, LOOP_HOLD written from 2 before to 2 after
       an update read cycle and a second write 1 to 3 after
     - ``test_copy_against_cfg_write``, ``test_cfg_read_behind_copies``,
       ``test_w1c_race``, ``test_status_read_race``,
       ``test_mirror_clear_race``, ``test_scurve_clear_race``
   * - ``cg_regs_control``
     - COMMIT written while pending, RESTART and DRAIN written while busy
       and in the cycle of their completion
     - ``test_random_mix``, ``test_engine_copy``, ``test_clear_copy``
   * - ``cg_regs_event``, ``cg_regs_interrupt``
     - each event source 0 to 7 raised by an update, and each with its
       EVENT_MASK bit set while the interrupt is high
     - ``test_events``
   * - ``cg_regs_saturation``
     - a slip, a frame lock loss, a class change and an ambiguous verdict
       counted while its 16-bit count reads 0xFFFF, and a discard while
       DISCARD_COUNT reads 0xFFFFFFFF
     - ``test_saturation``. No test reaches the 2\ :sup:`32` discards

Phase detector and classifier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_phase_decision``
     - detector × decision rule (full, hierarchical while acquiring,
       hierarchical channel locked, pilot, coast on a blind channel in its
       window or on a held payload, blind without a verdict), and decision
       constellation × rule, sampled on every strobe pass of the open-loop
       detector. A coasting blind channel whose constellation is known gives
       its decision constellation, so those crossed bins are counted
     - ``tb_phase``. A hierarchical channel locked with e1, e2, e4 and e5
       is reached by its lock and loss block, which locks these channels on
       noiseless 16-QAM under full decisions and then sets the hierarchical
       bit
   * - ``cg_phase_lock``
     - lock acquired or lost × threshold set (QPSK, 8PSK, 16-QAM, 64-QAM)
     - ``tb_phase``, the losses of QPSK, 8PSK and 16-QAM by random words in
       its lock and loss block
   * - ``cg_phase_pair``
     - real part and imaginary part of the sign pair, each from -2 to 2,
       sampled on every sign pair of the open-loop detector
     - ``tb_phase``, the parts of 1 and -1 by the 8PSK axis decisions and by
       differences of zero
   * - ``cg_class_verdict``
     - winner (each candidate or none) × outcome (first winner, same as
       kept, change, ambiguous)
     - ``tb_classifier``

Reporting a failure
-------------------

A failure against the design is reported as a short case: seed, channel,
symbol index, expected and seen value. The comparison prints cases in this
form, and the testbench prints the first differing label of a frame the same
way.
