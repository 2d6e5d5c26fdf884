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
beats is a failure.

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
       last cycle, the cycles of reset edges, beat totals
   * - ``carriers.txt``
     - the settings of every carrier (Es/N0, frequency offset, initial phase,
       phase noise, timing and clock offset, frame offset)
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
one value per frame, and the payload of one chosen frame can be given an
Es/N0 of its own. A quarter-turn slip can be forced at any symbol, and a
carrier can be silenced (every sample zero) for a span of its samples. Every
random number comes from a per-carrier xorshift generator
seeded from the test seed, so a run gives the same samples in both simulators
and a carrier gives the same samples whatever the other carriers do.

The channelizer model schedules up to 64 carriers by earliest due time at
their rates, with every carrier's samples at least four transfers apart. A
carrier can instead send bursts of back-to-back samples, or gaps of three and
five transfers in pairs of random order, which keeps its mean rate. The source
can also leave cycles idle at random. The sink drops TREADY with a set
probability, and the host inserts random delays before each VALID and READY.

``make test-plant`` runs ten carriers with large offsets through the source
and checks them in Python against an independent synthesis of the waveform:
points and labels, frame layout, pilots, energy per constellation, samples
within 2e-3 of the synthesis, Es/N0 within 0.3 dB, the phase-noise variance
within 25 %, the forced slip, transfer spacing, the 3 and 5 gaps and the
share of each carrier in the stream.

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
     - four channels at 100 Msample/s (QPSK and 8PSK at +338.9 ppm, 16-QAM
       and QPSK at -338.6 ppm), so the sample grid slides half a symbol a
       frame and the timing NCO must stuff or skip about once a frame, with the
       frame offsets chosen to bring these events to the frame start
     - every skip and stuff reported with its distance from the frame start,
       at least one next to the first pilot symbol under frame lock, no slip,
       no frame lock loss, LOCK_COUNT zero, frame starts 1,476 beats apart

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
   * - ``top_slip_together``, ``top_cut_together``
     - all 64 channels at 6.25 Msample/s with frames and symbols aligned
       (QPSK, 8PSK, hierarchical 16-QAM and blind), a quarter-turn slip at
       one transmitted symbol, or a payload at 0 dB followed by a silenced
       pilot block with a frame miss limit of one, so the 64 updates fall in
       consecutive cycles
     - one slip or one frame lock loss on every announced channel, and
       STATUS, SYMBOL_COUNT, LOCK_COUNT, CLASS_COUNT, EVENT, SNR, FREQ and
       GAIN of every channel equal to the model once idle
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
window, because pilot symbols count with zero. The tolerance is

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

The events of the design fall within some tens of symbols of the plant's,
because the timing loop jitters, and a skipping channel near the boundary
often skips and stuffs several times in a row. The placement on the first
pilot therefore holds for the fixed seed and frame offsets of
``top_skip_pilot`` only. The scenario fails if no event lands just before or
just after the first pilot symbol of a locked frame, and it prints every
event with its distance from the frame start.

Blind channels
--------------

A blind channel (CFG_MODE constellation mode 0) is never told its payload
constellation. Its frequency handoff comes at pilot 35 of block B after frame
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
STATUS, CLASS_COUNT, SNR and FREQ of every blind channel bit for bit against
``status.log``, and EVENT bits 4 and 5 where the model can tell them. A W1C
write of EVENT close to a verdict's report can clear the bit or leave it, as
the interface gives for a report two or three cycles before the write cycle,
and the bit is then left out.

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
       bit 5 never, two frames or more of each constellation, STATUS and FREQ
       at the end, no slip, no frame lock loss, LOCK_COUNT zero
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
       point, every constellation checked at least once, no slip
   * - ``top_blind_detectors``
     - four blind channels at 100 Msample/s as in ``top_blind_cycle``, with
       the detectors e1, e2, e4 and e5 (``+other_detectors``)
     - as in ``top_blind_cycle``
   * - ``top_blind_detectors_high``
     - the same with every Es/N0 6 dB higher (``+esn0_offset``)
     - as in ``top_blind_cycle``
   * - ``top_blind_ambiguous``
     - a blind 16-QAM carrier at 25 dB whose frame 4 carries QPSK with its
       payload at -5 dB
     - EVENT bit 5 raised and CLASS_COUNT changed during frame 4, EVENT bit 4
       clear, STATUS reporting 16-QAM in frame 4, at most the low frame and
       the one after it called wrong
   * - ``top_blind_ambiguous_turned``
     - the same carrier, with frame 4 at 25 dB and its window (positions 36
       to 165) turned 9 degrees clockwise, which gives every candidate a
       negative sum
     - as above
   * - ``top_blind_isolation_alone``, ``top_blind_isolation_shared``
     - blind channel 9 cycling 16-QAM, QPSK, 64-QAM and 8PSK, alone at
       80 Msample/s and at 100 Msample/s among 63 channels (every third one
       blind) whose carriers change constellation at random frames and which
       are reconfigured, restarted, drained and disabled at random
     - channel 9's beats identical in both runs (``blind_isolation``), every
       checked frame called right

The low frame of ``top_blind_ambiguous`` is noise at -5 dB, and nothing in
the classifier rule makes every sum of such a window negative. In the run at
seed 95 the 8PSK candidate wins, in the model as in the design, so the
scenario stands in the known failures. ``top_blind_ambiguous_turned`` reaches
the ambiguous verdict by the turn instead, which the frame sync unit test uses
too.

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
   * - ``top_blind_ambiguous``
     - fail, the low frame is called 8PSK with a change event
   * - ``top_blind_cycle``
     - fail, 96.67 % identified, but one slip on channel 1 and two on
       channel 7 after frames called wrong

The model now has the revised loss rule (three loud ticks), and the lock
detector in this branch does not. The runs whose blind or locked channels
lose the phase lock then differ in the phase lock flag and the LLRs from the
first loss on, while their scenario checks give the same verdicts as above.
The known failures list them with the first differing symbol. The same
scenarios run on the Verilator build (``build/top-verilator/<case>/result``)
gave the same verdicts and the same first differing symbols.

Classifier unit test
--------------------

The unit testbench ``dv/unit/classifier`` drives ``jd_classifier`` alone with
140 windows from ``vectors.txt``, which ``make_vectors.py`` writes from the
bit-accurate classifier. The windows cover every candidate at its operating
Es/N0, at 30 dB and without noise, at residual phases from -6 to +6 degrees,
pairs of candidates whose handicapped scores differ by -1, 0 and +1, windows
without a positive sum, and words that saturate the turn and clamp the error.
They run on four channels at the four-cycle spacing or wider, and the
testbench returns each channel's union word as the frame sync would. Four
cycles after every window pass the union write must equal the running sums of
the model, and after every verdict pass the verdict word and the class event
must equal the model's. The folder's ``README.rst`` gives the details.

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

Functional coverage
-------------------

The cover points of this plan are covergroups, collected by ``make coverage``
as ``dv/coverage/README.rst`` describes. The top-level testbench samples them
from its own view of the block: the plant's settings, the host's transactions
at the AXI4-Lite port and the beats at the stream ports. The configuration of
a channel is the CFG_MODE value that the host last committed. Events inside
a unit that the ports cannot show are sampled in the unit testbenches of the
phase detector, the classifier and the register block, from their stimulus
and their reference models. ``make coverage`` fails when a bin below has no
hit in a passing run, so a scenario that fails its own checks adds nothing.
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
       ``top_mix``. Blind with e1, e2, e4 and e5: ``top_blind_detectors``
       and ``top_blind_detectors_high`` only, which fail their own checks
   * - ``cg_transition``
     - from (4) × to (4) × announced or blind, each while tracking, 32 bins
     - announced: ``top_switch_qam``, ``top_switch_64qam`` and the three
       ``top_switch_back_*`` cases, which make all 12 changes, the 4 pairs
       without a change by every announced scenario. Blind:
       ``top_blind_switch_64qam``, the blind isolation pair, ``top_mix`` and
       ``top_blind_freq_blocks``. No passing run makes the blind changes
       from 8PSK and from 16-QAM to 64-QAM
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
     - ``top_skip_pilot``, the only scenario that times the beats. It
       places no skip or stuff on the first payload symbols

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
       (no idle input), the single-channel cases (mostly idle). No scenario
       holds every carrier back for a whole window while the source runs
   * - ``cg_reset``
     - reset phase (idle, in traffic, during the initialization sweep) ×
       port (AW, W, AR, sample input) with a handshake in the first cycle
       in which the port opens after the reset
     - ``top_reset_sweep``, whose four resets are made in traffic, in the
       sweep and idle. A reset counts as in traffic when a sample was taken
       or an output beat was valid within 16 cycles before it. The output
       port carries no beat before a sample has passed, so it has no bin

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
     - each of the 25 registers and unmapped addresses × read and write,
       response OKAY and SLVERR × read and write. EXOKAY and DECERR are
       ignored, because the block never answers them
     - ``tb_regs`` (``test_access_types``, ``test_unmapped``), and the
       register map check of every top-level run
   * - ``cg_host_collision``
     - write address before, after and in the same cycle as the write data,
       a read in progress while a write is, a CFG read answered in
       h + 3 and one delayed behind configuration copies
     - ``tb_regs`` with its random host delays and
       ``test_cfg_read_behind_copies``, ``top_backpressure``
   * - ``cg_event_read``
     - each EVENT bit 0 to 6 seen set in a read
     - ``tb_regs`` (``test_events``), the status and blind scenarios. Bit 6
       (false-lock correction) is not built yet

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
     - each event source 0 to 6 raised by an update, and each with its
       EVENT_MASK bit set while the interrupt is high
     - ``test_events``. Source 6 (false-lock correction) is not built yet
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
       hierarchical channel locked, pilot, blind window, blind without a
       verdict), and decision constellation × rule, sampled on every strobe
       pass of the open-loop detector
     - ``tb_phase``. A hierarchical channel locked with e1, e2, e4 and e5
       is reached by its lock and loss block, which locks these channels on
       noiseless 16-QAM under full decisions and then sets the hierarchical
       bit
   * - ``cg_phase_lock``
     - lock acquired or lost × threshold set (QPSK, 8PSK, 16-QAM, 64-QAM)
     - ``tb_phase``, the losses of QPSK, 8PSK and 16-QAM by random words in
       its lock and loss block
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
