Design review
=============

The architecture plan was reviewed before any RTL was written, by reviewers
who had only the requirements and the plan, and again later from a second
reading of the plan. Each row gives a failing case that the reviewers could
show, its severity, how the design answers it and the test or run that covers
it. Severity is high where output or state is corrupted or the block hangs,
and medium where output is degraded or a target is at risk.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - Classifier at a 10-degree offset with W = 32 and an unsigned score calls 64-QAM right in only about half the frames at 20 dB, calls QPSK at high SNR 16-QAM, and never sees an 8PSK-to-QPSK change.
     - High
     - Signed score, an offset of 6 degrees, W = 128 and a margin of 0.25 per order step, with ties to the lower order, fixed from the model's confusion matrix (parameter chapter).
     - ``dv/model/analysis.py`` and the confusion test on the bit-accurate classifier (``make build/model/confusion/result``, targets chapter), ``classifier`` unit test (every candidate, both sides of every margin, ties, no winner), ``top_blind_switch_64qam``, ``top_blind_cycle`` (confusion matrix on the design), ``top_mix``, the ``cg_transition`` covergroup (every change of constellation at a frame boundary, announced and blind)
   * - Hold buffer without a fill state returns never-written or stale symbols after reset and restart, and loses the last K symbols when a channel stops.
     - High
     - Per-channel fill count that suppresses output until K symbols are in, and K drain passes on disable and by command.
     - ``output`` unit test (fill suppression after reset and clear, K drain passes), ``ingress`` unit test (drains on disable), ``top_isolation_shared`` and ``top_restart_commit`` with every beat compared to the model, the flow checker's ``beat_from_symbol`` and ``beats_complete_when_idle`` (one beat for every symbol strobe once the buffer is filled)
   * - Block-rate pending slots with a lead of only D+1 symbols are read before the gain, commit or alignment is written, so output depends on spacing.
     - High
     - Each slot has its own lead in the consumer's units, and an assertion fires when a slot is written after it was due.
     - ``top_isolation_alone`` and ``top_isolation_shared`` (channel 9 bit-identical alone and among 63 reconfigured channels, with gain updates, a commit and realignment), the slot checker assertion and its negative test ``ctx_store_late``, ``agc_slot``
   * - Narrow widths still sum to about 704 context bits per channel.
     - High
     - Widths cut to the accuracy targets and a 120-bit union for three groups with disjoint lifetimes.
     - ``ctx_budget`` unit test
   * - The hold buffer needs one write and one read per symbol pass, and no ASAP7 macro deep enough has two ports.
     - High
     - Two one-port banks split by slot parity, K odd and a ring of K+1 slots.
     - ``output`` unit test (four channels in adjacent cycles, ``banks_apart`` assertion), ``top_throughput``, ``make synth`` (36 one-port macros)
   * - A restart with passes in flight lets old passes write state back after the valid bits clear.
     - High
     - The scheduler discards the channel's samples until none of its passes is in flight, then clears valid bits, slots and fill count.
     - ``ingress`` unit test (restart at eight phases of a full-rate channel's spacing), ``top_isolation_shared``, the clear margin table of the context chapter, the flow checker's ``clear_after_every_sample`` (a clear only once every counted sample has made its pass)
   * - Quadrant correction only at the output leaves the loop at 45 degrees after 8PSK, the hang-up point of QAM decisions.
     - High
     - The pilot-resolved rotation is a phase step on the accumulator at the first payload symbol, through its own pending slot.
     - ``top_switch_qam`` (8PSK carriers at 45 and 135 degrees switched to 16-QAM and 64-QAM by a commit), ``frame`` and ``frame_step`` unit tests (steps in 90, 45 and 22.5 degrees), ``derotator`` unit test (step applied at its symbol count), ``top_hangup``, ``top_slip``
   * - Re-enabling a disabled channel that had frame lock waits for a frame start that never comes.
     - High
     - Enable, restart and drain are immediate controls, and disabling clears the channel's context and so its frame lock.
     - ``ingress`` unit test (disable and re-enable with a commit pending, a commit written while disabled), ``regs`` unit test
   * - SNR estimated before the constellation is known overstates the noise by several dB.
     - High
     - Payload symbols update the noise estimate only once the frame's constellation is known, pilots always do.
     - ``output`` unit test (noise estimate within 0.5 dB, blind payload only after the verdict), every top-level scenario's beats against the model, SNR of every blind channel against the model in the ``top_blind_*`` scenarios
   * - A slip in frame f is seen only at the pilots of frame f+1.
     - Medium
     - The frame-start beat of frame f+1 reports the slip of the previous frame.
     - ``top_slip`` (slip on the next frame start, counted once), ``top_slip_sizes`` (8PSK slips of one to seven eighths of a turn), ``top_slip_16qam``, ``top_slip_64qam`` and ``top_slip_8psk``, ``output`` unit test (slip moved to the frame-start beat), ``frame`` unit test, the ``cg_slip`` covergroup
   * - Targets (b) and (c) need about 6 M RTL cycles.
     - Medium
     - Common random numbers between RTL and float model for (b), and for (c) the RTL where the budget allows, otherwise the bit-accurate model with the RTL checked bit-exact on at least 64 trials.
     - ``make test`` measures both targets on a closed loop of the derotator and phase detector, with common noise for (b) and the 1,000 lock trials of (c) on the design (targets chapter)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A blind 8PSK carrier under the blind 4-QAM decision settles 22.5 degrees off, the pilot rotation rounds to 45 or 90 degrees, and the 8PSK candidate then scores negative in every frame.
     - High
     - A blind channel's pilot angle is resolved in 22.5-degree steps.
     - ``frame`` unit test (blind rotation in 22.5-degree steps), ``top_blind_8psk`` (eight blind 8PSK carriers from random phases, one at exactly 22.5 degrees, called 8PSK in every checked frame, the first classified frame included), ``top_blind_8psk_first`` (the same check from other initial phases).
   * - The frequency handoff overwrites the pending phase step in a shared slot on slow carriers, so the frame runs 90 degrees off depending on spacing.
     - High
     - The phase step has its own slot, separate from the frequency handoff.
     - ``derotator`` unit test (each slot applied at its exact count), ``top_qpsk`` to ``top_64qam`` and ``top_phase_wrap`` with a handoff and a step in every acquisition
   * - With in-order issue, a 100 Msample/s carrier whose samples arrive at gaps of 3 and 5 makes the stream lose a cycle at every short gap, about 356 Msample/s.
     - High
     - An ingress queue lets other channels' samples issue past one that waits for its spacing, keeping order within a channel.
     - ``ingress`` unit test (gaps of 3 and 5 at one sample per cycle), ``top_jitter`` (one sample per cycle, no stall), ingress proof
   * - The classifier overwrites a frequency sum that spans several pilot blocks, because both live in the shared union.
     - High
     - The union belongs to the frequency estimator from frame lock until its handoff, and classification starts after it.
     - The rule stands in the frame, frequency and classifier chapters. ``freq`` unit test (averaging over several blocks), ``top_blind_freq_blocks`` (blind channel with the estimate over four pilot blocks and a new constellation every frame, FREQ against the offset and bit-exact against the model)
   * - A restart discards a committed configuration that waited for a frame start.
     - High
     - A commit pending at a restart is applied when the restart completes, before the first new sample is issued.
     - ``ingress`` unit test (restart with a commit pending under frame lock), ``regs`` unit test (restart after commit), ``top_restart_commit``

Classifier review
-----------------

The classifier plan was reviewed from the requirements and the plan alone.
Low marks a fault of the text that leaves the design's behaviour open.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A blind channel under frame lock coasts from lock until its first verdict, and through every frame without a winner, so the handoff residual (0.0024 to 0.0008 cycles per symbol at 10 dB) turns the carrier by 37 to 110 degrees over the window and the channel may never be classified.
     - High
     - The loop coasts only over the window of a classified frame (positions 36 to 165, ``class_window``). Every other blind payload symbol is tracked with the known winner or with the QPSK decision.
     - ``phase`` unit test (window symbols give 0, blind symbols without a known constellation follow the QPSK decision), ``frame`` and ``frame_class`` unit tests (class flags on every pass)
   * - Lowering ``freq_blocks_log2`` below the block count of a lock before its handoff never hands off, and raising it after the handoff stops classification for several frames.
     - High
     - The handoff comes at the first pilot 35 with ``blocks`` at least B, and the window opens on the ``armed`` bit set by the first frame start after the handoff.
     - ``frame_class`` unit test (B lowered from 8 to 1 and raised from 1 to 8 within a lock, every handoff checked)
   * - A handoff suppressed by ``loop_hold`` disables classification for the whole lock.
     - Medium
     - The handoff comes at the next pilot 35 with ``loop_hold`` clear.
     - ``frame_class`` unit test (``loop_hold`` through block 1, handoff in block 2, first verdict in block 3)
   * - The frame and classifier chapters disagree on whether the detection pass keeps the class fields.
     - Medium
     - Both chapters and the design keep ``class_constellation`` and ``class_known`` through detection, so a winner survives a loss of lock.
     - ``frame_class`` unit test (outage carrier reports a change on its first verdict after reacquisition)
   * - The lock detector's ``blind_default`` assertion resets the lock state of every blind frame at position 36.
     - Medium
     - The rule reads "a blind pass without frame lock", and the phase detector holds the lock statistics at the default only then.
     - ``phase`` unit test (blind sweep against the integer model), ``lock`` unit test
   * - The verdict word's text places the constellation in bits 1 to 0 but its field order reads otherwise, and the winner bit has no place.
     - Low
     - The classifier chapter gives the bit positions of every union field, as the package declares them.
     - ``classifier_smoke`` unit test (every verdict word compared bit for bit)
   * - The 64-QAM thresholds of the SNR unit and the phase detector differ at exactly 1264, 2528 and 3792.
     - Low
     - No change of design. Each chapter now states which level a magnitude on a threshold takes (inner in the SNR unit, outer in the phase detector).
     - ``output`` unit test (thresholds case) and ``phase`` unit test (symbols on every threshold)

Commit rule review
------------------

The commit rule, under which the outcome depends only on the order of the
commit's write response and the channel's samples, was reviewed in the same
way and at the same time as the classifier plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - The register chapter and the commit chapter disagree: one still copies a commit at once on an unlocked channel and reserves offset 0x1C, the other schedules the copy 32 samples after the first symbol that sees it and maps CLASS_COUNT there.
     - High
     - One interface chapter holds both the classifier registers and the new commit rule. The copy at once is kept only for a disabled channel.
     - ``regs`` unit test (commit on an unlocked channel, CLASS_COUNT), ``top_commit_acquire``
   * - A channel that is enabled but never gains frame lock would keep COMMIT at 1, because the frame chapter sends a commit request only at a locked frame start.
     - High
     - The frame sync sends the request from every symbol without frame lock as well as from a frame start, and its checker accepts both.
     - ``frame`` unit test (requests from unlocked symbols), ``top_commit_acquire``
   * - The commit is listed as a pending slot, whose later write replaces the earlier one, while the ingress keeps the first request and stale requests from passes queued before an apply arrive after it.
     - High
     - The commit leaves the slot table. The ingress keeps a per-channel commit record (idle, scheduled, window and a 6-bit count) with its own state table and assertions.
     - ``ingress`` unit test (commit in every cycle of a window around lock acquisition and loss, stale requests), ingress proof (four commit-record invariants)
   * - After a restart the record of the last apply survives, so a commit after the restart is taken from sample 41 instead of sample 1 and lands at 73 instead of 33.
     - High
     - The channel clear and the reset return the record to idle. The design already did so, and the chapter now says it.
     - ``ingress`` unit test (apply at 40, ten samples queued, restart, commit lands at 32). A copy of the design without the clear also passes this case, because the window has closed by then, so the test shows the case but cannot catch that fault.
   * - A commit on an unlocked channel can land in the payload of the frame that brings frame lock (near position 46), not at a frame start.
     - Medium
     - Kept and documented in the interface chapter. That frame is never classified, so the classifier is not affected.
     - ``top_commit_acquire`` (every commit offset around acquisition bit-exact with the model)
   * - The per-channel commit record is not counted in the context budget, which then exceeds 640 bits.
     - Medium
     - The specification lists what the 640 bits cover, the record is shrunk to 8 bits and counted, and ``ctx_budget`` sums exactly that list (638 bits).
     - ``ctx_budget`` unit test
   * - "While ENABLE is 0, a pending commit is copied in the first cycle in which COMMIT reads 1" has two readings for a commit already pending when ENABLE falls.
     - Low
     - The copy is made at the end of every cycle in which ENABLE reads 0 and COMMIT reads 1.
     - ``regs`` unit test (three cases), checker assertion ``disabled_commit_copied``
   * - The W1C rule does not say from which cycle a report that meets a write is counted.
     - Low
     - A report arriving in the write cycle W minus 2 or later leaves its bit set, one arriving in W minus 3 or earlier is cleared.
     - ``regs`` unit test (reports at offsets -4 to 0 around the write)

Register and context store review
---------------------------------

The plan that moves the register block's per-channel state and the narrow
context banks into register-file macros was reviewed from the requirements,
the plan and the interface as built. The plan reads a channel's
configuration from RAM at issue, applies every status report of a pass in one
read-modify-write of a status row at retirement, keeps a second copy of the
status RAM for host reads and initializes the RAMs by a sweep after reset.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - COMMIT was cleared at the applying sample's lookup but the shadow was read at its issue, so a CFG write made while the sample waited in the queue (COMMIT already reading 0) was copied without a commit.
     - High
     - COMMIT stays set until the copy, which is made when the flagged entry issues. Entries looked up while a copy-flagged entry of the channel is queued carry no commit request.
     - ``regs`` unit test (copy flag at issue, CFG and COMMIT writes against a copy at issue), ``regs_config`` unit test, ``ingress`` unit test (copies at issue, no second apply while a copy is queued), ingress proof, ``top_commit_acquire``, ``top_commit_lose`` and ``top_restart_commit`` bit-exact with the model
   * - COMMIT cleared one cycle after the shadow read of a copy, so a CFG write performed in that cycle was neither copied nor left with COMMIT reading 1.
     - High
     - Every copy clears COMMIT at the edge that ends its shadow read. A COMMIT write at that edge wins and leaves it set.
     - ``regs_config`` unit test (a CFG write and a COMMIT write at the edge of a copy), ``regs`` unit test, checker assertion on the COMMIT clear at every copy
   * - A commit written while ENABLE reads 0 waits for the copy engine behind other copies. If ENABLE is written 1 first, the commit is no longer copied at once.
     - Medium
     - Kept. The interface gives the engine's bound, and a commit still pending when ENABLE is written 1 follows the sample rule.
     - ``regs_config`` unit test (a CFG write and a COMMIT write at the edge of a copy), ``regs`` unit test, checker assertion on the COMMIT clear at every copyB
   * - A host read of a status word masked the pending mirror and S-curve clears with their value one cycle after the RAM read, so a read that met the clearing update returned pre-restart values.
     - High
     - The pending bits are sampled in the RAM read cycle and travel with the data.
     - ``regs_status`` unit test (host reads in the write cycle of their row, clears against updates in flight), ``regs`` unit test (mirror clear against updates in flight)
   * - A LOOP_HOLD 0-to-1 write between an update's read and its write was lost, because the update cleared the pending bit it had seen.
     - Medium
     - An update clears a pending bit only if no new set took effect after its read.
     - ``regs`` unit test (second mirror clear and second LOOP_HOLD write while the first clear is being released), ``regs_status`` unit test, ``top_status_collide`` (LOOP_HOLD 0 to 1 at nine offsets around an S-curve update on every channel)
   * - A CFG read delayed by copies on the shadow read port returned a write performed after its AR handshake.
     - Low
     - Kept and stated. A CFG read is performed in the first cycle in which the port is free, and returns the writes performed before that cycle.
     - ``regs`` unit test (CFG read waiting behind copies against a CFG write), ``regs_config`` unit test (CFG read delayed by engine copies)
   * - A copy made while a drain runs would change the configuration of later drain passes.
     - Medium
     - The engine copy waits while the channel has a queued sample or a drain in progress, and the ingress does not start a drain with an engine copy pending.
     - ingress proof (no drain start with an engine copy pending), ``ingress`` unit test (every drain pass carries the same configuration word)
   * - Read latency, the first cycle after reset at which each port accepts a transfer, and the cycle at which a report counts were changed by the plan without being restated.
     - Medium
     - The interface chapter restates them, with reports counted from the pass's update.
     - ``regs`` unit test (BVALID and RVALID cycles of every access, accesses in the first cycle after reset and after the sweep, reset in the middle of the sweep), ``top_reset_sweep``, ``top_status_collide`` (every status read predicted by the model in its read cycle)
   * - Masked half-writes of a merged bank after a clear would set the valid bit over stale RAM, and SNR (Y22) and the hold buffer bank (Y26) do not share stages.
     - Low
     - Merged banks always write the whole word. Banks are merged only where read and write stages match.
     - ``ctx_store`` unit test (masked writes on both sides of the 16-bit limit, queue row layout), ``frame``, ``frame_class`` and ``frame_step`` unit tests, bank and queue proofs with their words in a register-file macro

Ambiguity rule review
---------------------

The change that lets the classifier declare a frame ambiguous when its window
carries no identifiable constellation was reviewed from the requirements, the
plan, the changed classifier and parameter chapters and the study behind their
numbers. The reviewer reran the study on the bit-accurate classifier and added
windows of noise at levels under the gain's target, gain errors and residual
phase.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A payload of noise weaker than the gain's level (a carrier that keeps its pilots and drops its payload) is confirmed in 46 to 60 % of first frames by a ceiling on the winner's error alone, and raises a change in up to a third of them.
     - High
     - A second ceiling on the 8PSK square sum, whose error grows as the window falls below the gain's target, makes the test two-sided in level. Noise from 20 to 6 dB under the target and the first frame after a payload drop now end ambiguous in 99.95 to 100 % of windows. Noise within about 4 dB under to 1 dB over the target is still confirmed in up to 27 % of frames, which the classifier chapter states and the known issues list.
     - ``classifier`` unit test (windows on both sides of the level ceiling, noise windows), ``classifier_smoke``, ``dv/model/ambiguity_study.py``, the confusion test (``make build/model/confusion/result``), ``top_blind_ambiguous_s2``
   * - With the gain one step high, or more residual phase than the study used, the winner's ceiling removes a few correct calls (0.35 points at 16-QAM 17 dB, more at 64-QAM in gain transients).
     - Medium
     - The ceilings are kept and the classifier chapter states the tolerance they assume (gain within one step, residual phase at most 2 degrees rms). Raising them would confirm more noise windows. The study gives the losses beyond that tolerance.
     - ``dv/model/ambiguity_study.py``, the confusion test, ``top_blind_cycle``
   * - The parameter chapter tested the mean square error while the classifier chapter tested the integer log, and the two disagree on up to 511 values of a square sum.
     - Low
     - One integer rule, on the log of the square sum, with its exact bounds on the sums. The mean squares are given as approximate.
     - ``classifier_smoke`` (every bound and its neighbour)
   * - The width and signedness of the log compare were not stated, and a signed compare would confirm a quarter of loud noise windows.
     - Low
     - The log and the ceilings are unsigned and 13 bits wide.
     - ``classifier_smoke`` (a QPSK winner with a square sum of 70,000)
   * - The planned checker read the design's own ceiling flag, so it could not catch a wrong ceiling constant.
     - Low
     - The checker recomputes both tests from the sums it reads, against bounds of its own.
     - ``jd_classifier_checker`` in the classifier tests

False-lock correction review
----------------------------

The change that splits a pilot-resolved step into a slip, when it is a
multiple of the constellation's symmetry, and a false-lock correction
otherwise, was reviewed from the requirements, the plan and the changed frame,
status and interface chapters. The reviewer recomputed the S-curves of the
decision-directed detectors at the operating points to place the false lock
points of 16-QAM and 64-QAM against the new 22.5-degree grid.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A commit at a frame start applies inside the pilot block, so the pass that resolves the step would judge it by the new constellation. A real 45-degree slip of an 8PSK frame committed to 16-QAM would be reported as a correction, and a 16-QAM false lock committed to 8PSK as a 45-degree slip.
     - Medium
     - The pass at frame position 0 stores the symmetry of the frame's constellation and the report unit in the frame bank, and the resolving pass classifies and reports with them.
     - ``frame`` unit test (carriers 4 and 23, commits in the pilot block)
   * - The interface and the frame chapter gave a blind channel without a winner after a restart different symmetries.
     - Low
     - Both chapters now say that a blind channel that has never identified its constellation reports every step after acquisition as a correction. This rule was set after ``top_blind_cycle`` showed a quarter turn after two ambiguous frames counted as a slip under QPSK's symmetry.
     - ``frame`` unit test (carriers 28 and 29), ``top_blind_cycle``
   * - The frame unit test placed its 16-QAM and 64-QAM carriers near the new 11.25-degree rounding boundaries, where the pilot sum's noise would flip the step.
     - Low
     - The carriers sit within about 0.5 degree of the 22.5-degree grid or at 17 and 23 dB, and two carriers 2.75 degrees inside a boundary join the 40 dB set.
     - ``frame`` unit test
   * - The register map gained CORRECTION_COUNT and EVENT bit 6 with the ID unchanged, so a driver could not tell the builds apart.
     - Low
     - ID reads 0x4A440200, with the map version in bits 15 to 8.
     - ``regs`` and ``regs_config`` unit tests, the ID check of every top-level case

Gain control pilot step review
------------------------------

The change that lets the gain control correct a large level error from the
pilots of a frame was reviewed from the requirements, the plan and the changed
gain control, context, output, parameter and interface chapters. The reviewer
recomputed the chapter's integer formulas over QPSK pilots with noise (the
vote, the 16-pilot measure and both steps), without the loops.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - ``top_blind_ambiguous_s2`` passes today only because the frame after the noise payload is called wrong and is therefore not counted. With the pilot step the frame is called right and counted, and it has 179 label errors, so a passing test fails.
     - High
     - Not fixed in gain control. The gain is back within 0.2 dB by payload position 36, and the remaining errors follow the timing and phase loops, which the noise payload also moves (the bit-accurate model shows the same errors whatever the gain rule). The case is listed as a failing test and a known issue with this reason, beside ``top_blind_ambiguous``, until those loops recover after a noise payload. ``top_blind_ambiguous_s3``, which slipped and lost frame lock before, passes its own checks with the pilot step.
     - ``top_blind_ambiguous``, ``top_blind_ambiguous_s2``, ``top_blind_ambiguous_s3`` (known failures)
   * - With ``gain_block_code`` 7, a free block that holds more than 1023 symbols when frame lock is acquired ends at the first locked measure and is normalized for 1024 symbols, so a settled channel takes a step of up to -16 (0.75 dB).
     - Medium
     - A block whose count has reached N is dropped without a step. A free block that holds exactly 1023 symbols ends there as a block of 1024.
     - ``agc`` unit test (code 7, lock acquired at a count over 1023)
   * - A commit that lowers ``gain_block_code`` in the middle of a block ends the block with the new N, so a settled channel takes a step of up to -32.
     - Medium
     - The same rule drops such a block without a step, with or without frame lock.
     - ``agc`` unit test (code lowered from 6 to 0 in mid-block)
   * - The plan gave the block step's error e as 12 bits. For a silent channel e reaches 2812, which wraps in 12 bits and steps the gain the wrong way.
     - Medium
     - The chapter states the range of e and a width of at least 13 bits. The design forms e in 14 bits.
     - ``agc`` unit test (silent channel at code 5)
   * - The per-symbol clamp of p at 2047 clips the pilots of a large excursion or of a high ``gain_target``, so the pilot step falls short and leaves the gain high by up to 3 dB.
     - Medium
     - The vote and the pilot sum use q = min((power + 4) >> 3, 32767), which 16 pilots sum without overflow in the 21 bits of the block field. The block average keeps its clamp, so a settled channel is unchanged.
     - ``agc`` unit test (pilots at 15 dB above unit energy with a target of +6 dB)
   * - The parameter chapter claimed the gain within one step at the start of every window after any excursion, but the vote misses most excursions of 3 dB.
     - Medium
     - Both chapters now state the condition: the frame after the excursion, with the vote taken (about 4 dB or more), and the blocks for smaller excursions. A vote on the sum of pilots 0 to 3 would need more than the two free bits of the power bank, so the single-pilot vote stays.
     - Text only
   * - The chapter counted one block step inside the classification window, which holds only from code 2 on.
     - Low
     - The chapter gives the count for codes 0, 1 and 2.
     - Text only
   * - The bound after an excursion left out ``gain_freeze`` and the clamp of L.
     - Low
     - Both conditions are stated with the bound.
     - Text only

Blind detector review
---------------------

The change that scales e2, e4 and e5 by 1/8, lets a blind channel track with
e3 in their place and feeds the lock detector with the e3 output was reviewed
from the requirements, the plan and the changed phase and interface
chapters. The reviewer recomputed the S-curves, the detector gains and the
loop bandwidths with a floating-point loop of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A blind channel with e2, e4 or e5 that keeps a stored 16-QAM after an ambiguous verdict on a 64-QAM payload at 23 dB is driven 6.4 to 7.1 degrees rms off within the frame, a quarter of the trials beyond the first 64-QAM step, where e3 under the same decision ends at 1.1 degrees. The plan had e3 only while no constellation was known.
     - High
     - A blind channel with e2, e4 or e5 selected forms e3 on every symbol. The block stores only the winner, so it cannot tell a frame with a stale or wrong decision from the others, and the ``stale`` section of the detector study shows e2, e4 and e5 failing where e3 holds (64-QAM decided as 16-QAM, 16-QAM decided as QPSK). The pairs that fail for every detector, e3 included, are listed in the README's known issues.
     - ``python3 dv/model/detector_study.py stale``, ``top_blind_detectors``, ``top_blind_detectors_high``, ``phase`` unit test (blind sweep with every detector)
   * - The interface said that e3 replaces e2, e4 and e5 before the first winner after a reset or restart, while the classifier chapter lets an announced mode set ``class_known``, so a channel committed from announced to blind disagreed between the two chapters.
     - Medium
     - Gone with the fix above, because a blind channel with e2, e4 or e5 forms e3 whatever its class flags are. The interface now says so.
     - ``phase`` unit test (blind sweep with random class flags)
   * - SCURVE_SUM of a blind e2 channel under LOOP_HOLD would add unscaled e3 before the first winner and scaled e2 after it, and the interface gave only the scale.
     - Low
     - With the fix above a blind channel with e2, e4 or e5 adds e3 throughout. The SCURVE_SUM paragraph says so and points you to announced channels for the S-curves of e2, e4 and e5.
     - ``top_scurve_*`` (announced channels)
   * - The checker compares the lock input with E only where the two are equal, so an RTL that fed E instead of E\ :sub:`3` on e1 or on scaled passes would pass every assertion.
     - Low
     - The phase chapter's verification section requires lock sweeps with e1 and with announced e2, e4 and e5 whose lock events differ between the two inputs, which the unit test's integer model catches. No independent e3 is built into the checker, because it would repeat the detector's own terms.
     - ``phase`` and ``lock`` unit tests

Held payload review
-------------------

The change that holds the phase loop, the timing loop and the lock detector
over the payload of a blind frame whose window looks like noise, coasts the
timing loop over every classification window and takes a fine phase step
after a held payload was reviewed from the requirements, the plan and the
changed classifier, frame, timing, derotator, phase, context and output
chapters. The reviewer worked the step, slip and hold-pair cases by hand and
ran floating-point checks of the decision errors under drift and of the noise
estimate's recursion.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - Any ambiguous verdict of a channel with a known constellation held its payload, so a real 64-QAM or 16-QAM carrier that the classifier could not confirm (gain one step off, 3 degrees rms) would coast for a whole frame and drift by several degrees.
     - Medium
     - A frame is held only when its window also fails the level ceiling, that is when it lies far from the gain's target. A window that fails only the winner's own ceiling tracks as before.
     - ``top_blind_ambiguous``, ``_s2`` and ``_s3`` (noise windows fail the level ceiling), ``top_blind_cycle``, ``classifier`` unit test
   * - A held word left in the union by a blind frame survived a change to an announced mode, so a later change back to blind took the fine step without a held payload.
     - Medium
     - The frame sync writes the all-zero union word at position 164 of every locked, armed frame whose mode is not blind.
     - ``frame`` unit tests
   * - After a held payload a slip with more than 11.25 degrees of drift was reported as a correction, and a drift alone as a 45-degree correction.
     - Medium
     - After a held payload the block is judged from the fine step. A step within 11.25 degrees of a multiple of the symmetry is a slip of that multiple, or nothing, and only a larger remainder is a correction.
     - ``frame`` unit tests
   * - The noise estimate learned the held payload with the kept constellation's decisions, so the next window's LLRs were scaled several dB too low.
     - Medium
     - Blind payload symbols update the noise estimate only with ``class_window`` clear.
     - ``top_blind_ambiguous`` cases bit-exact with the model, ``output`` unit test
   * - The phase detector's decision table did not say which rule wins when ``class_window`` and ``class_applied`` are both set.
     - Medium
     - A first-priority row gives E = 0 and no lock write for a blind symbol under frame lock with ``class_window`` set, whatever ``class_applied`` is.
     - ``phase_detector`` unit test, ``coast_zero`` assertion
   * - The hold pair was missing from the list of counted context and from the storage table's notes.
     - Low
     - Both name it.
     - ``ctx_budget`` unit test
   * - The lock checker still bounded the count by 16.
     - Low
     - It asserts C < 8, and C < 3 while locked.
     - ``lock`` unit test
   * - After a loss of lock at pilot 35, the plan named only symbol 36 as held, while pass 35 also holds symbol 37.
     - Low
     - The rule is unchanged and both symbols are stated.
     - ``timing`` unit test

I/Q imbalance corrector plan
----------------------------

The plan's section on the I/Q imbalance corrector was reviewed on its own,
from the requirements and that section, before its specification was
written. The section already held the fixes when the specification was
written from it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A blind update from the signs of y² hardly moves with the image, because Im(s²) is never zero on QPSK and QAM points (a mean of 0.0015 per symbol at 1 dB and 5 degrees). After 32 frames the image is still about -27 dB, which costs 64-QAM at 23 dB about 1.4 dB.
     - High
     - Sign pairs of the decision error against the decision, summed in two 13-bit sums from the class verdict to the frame end.
     - ``build/targets/iq/result`` (floating-point convergence at QPSK 10 dB, 16-QAM 17 dB and 64-QAM 23 dB), ``top_iq_converge`` (w read over the host bus against the plant's imbalance, bit-exact with the model)
   * - Adaptation while the corrector is disabled measures the whole image with y = z and walks w to its clamp in about 62 frames. Enabling then leaves an image at -6.7 dB that a forced QAM channel cannot lock through, and every later frame is dropped.
     - High
     - Adaptation only on passes with the corrector enabled, w zero while disabled, so an enabling commit starts from zero.
     - ``top_iq_enable`` (many frames disabled under imbalance, then enabled by a commit, converges), ``frame_step`` unit test (drop on a disabled pass)
   * - An apply rule written as a list of reasons to drop applies the sums of a frame after a 90-degree slip followed by a missed pilot block, or of frames held at a test offset, pulling w toward a target turned by twice the angle.
     - Medium
     - The sums are applied only when the pilot block is detected and resolved with no step and the frame was enabled, locked, not held and under neither loop hold nor adaptation hold throughout.
     - ``top_iq_slip`` (slip with w converged, and a slip followed by a silenced pilot block), ``top_iq_loop_hold`` (frames under loop hold 45 degrees off), ``frame_step`` unit test (every drop reason)
   * - Two stages after the CORDIC put the error write at the cycle of the read of symbol n+4 at the minimum spacing, and D = 4 would cost a slot and a modulo-5 pointer. Context cuts judged only against (b) and (c) could break other targets unseen.
     - Medium
     - The product w·r* is formed ahead of the CORDIC and turned in a second CORDIC beside the first, so only the final difference, inside the rounding of the last stage, joins the loop path and D stays 3. Every cut is named in the context chapter with its check.
     - the queue checker's ``producer_in_time`` on the phase loop's error queue, the ``ctx_budget`` unit test, every target run of ``make test``

I/Q imbalance corrector specification
-------------------------------------

The corrector chapter was reviewed before its RTL, from the requirements, the
plan section and the chapters it changes. A second review took the shared
update slot, the update store and the three count and fraction cuts, which
were added after the first.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A gate on the lock detector's state keeps the corrector off at 16-QAM 17 dB with full decisions, where the lock detector may never declare lock, and the image itself raises its variance (from 81 to 102 in units of 2\ :sup:`-12`).
     - Medium
     - The lock state gates only forced 16-QAM and 64-QAM channels with hierarchical decisions, whose decisions depend on it. Every other channel takes its phase lock from the zero pilot step that the decision requires.
     - ``top_iq_converge`` (16-QAM at 17 dB with full decisions), ``frame_step`` unit test, model self-test ``iq_rules``
   * - The chapter said that the verdict pass carries the field through, but on a classified frame the window's sums have overwritten its bits by position 164, so a carry-through takes ``live`` and the sums from the classifier's sums.
     - Medium
     - The verdict pass and the clear at position 164 write the field fresh, with zero sums.
     - ``frame_step`` unit test (field start on blind and announced frames), ``top_iq_blind_cycle``
   * - At the default rate the update is unstable above about 36 dB Es/N0, where λ passes 2, and w cycles at the increment clamp, leaving an image of -42 to -50 dB.
     - Low
     - No change of design. The chapter gives the bound and asks for rate code 3 above 35 dB, and the known issues list it.
     - floating-point study of the targets chapter (rate codes at high Es/N0)
   * - "Blind and without a known constellation" could be read as the ``class_applied`` flag, which is clear over the window, so every classified frame would be spoiled.
     - Low
     - The rule names ``class_known`` of the track word that the pass read.
     - ``frame_step`` unit test, model self-test ``iq_rules``
   * - The decision pass writing ``live`` = 0 on every pass would meet the frequency estimator's union write on pilot 32 of the blocks before the handoff.
     - Low
     - The decision pass writes only when it read ``live`` set, which never happens before the first armed frame.
     - ``jd_frame_sync_checker`` (one union owner per pass)
   * - The rule that a whole-word union write zeroes the bits its layout leaves unused would clear ``verdict.held`` on every field write from position 165 on.
     - Low
     - A field write puts back every bit outside bits 70 to 96 as it read them, and the zeroing rule applies to the other layouts only.
     - ``a_iq_write_back`` in ``jd_frame_sync_checker``, ``top_iq_held``
   * - The order of ``live`` and the two sums within the field was not given.
     - Low
     - ``live`` at bit 96, the real sum at 95 to 83, the imaginary sum at 82 to 70.
     - ``frame_step`` unit test (every field write compared bit for bit)
   * - "w changes only at position 36" is not true when a commit turns the corrector off within the pilot block, and an enabling commit with no symbol pass before it would keep an old w.
     - Low
     - The chapter states that w changes only at position 36 while the corrector stays enabled, and why an enabling commit always follows a pass with the corrector off.
     - ``top_iq_commits``
   * - A cut of the frequency integrator's fraction from 7 to 5 bits changes the loop for gain exponents from 20 to 31, which the registers allow and the loop gains of target (b) use (0xB4 and 0xF5), and moves the integrator's positive limit.
     - Medium
     - The cut is not taken. The integrator keeps its 7 fraction bits, and the context is paid by other cuts.
     - ``derotator`` unit test (the release arithmetic at every gain and both limits), ``test-targets``
   * - The chapter said that every store value is read at least 12 cycles after its write, while an increment is read 3 cycles after it at the minimum spacing.
     - Low
     - The chapter gives 3 cycles for an increment and 22 for a handoff value.
     - ``jd_derotator_checker``
   * - The sample-count cut rests on the commit lead, which the chapter did not name.
     - Low
     - The chapter names the 32-sample lead against the 6-bit distance of the commit record.
     - ``ingress`` unit test, ``top_restart_commit``
   * - Whether the handoff apply at position 43 obeys ``loop_hold``, whether ``armed`` can change elsewhere, and where H is rounded were open.
     - Low
     - The pass at 43 writes whatever its ``loop_hold``, ``armed`` changes only at position 0 and at detection, and the derotator rounds H when it stores it.
     - ``jd_frame_sync_checker`` (one handoff apply per lock, at position 43), ``frame_class`` unit test

Frequency handoff review
------------------------

The change of the frequency handoff and of the pilot resolution was reviewed
before its RTL, from the requirements, the changed rule and the chapters it
changes. The first form of the rule set the block count back to zero at a
missed block and trusted the resolution on the matches of pilots 1 to 31. The
review's faults against that form are fixed in the rule that was built. The
figures in the first column come from the reviewer's floating-point
estimator and loop, not from the project's models.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A block of noise is found by chance (18 or more of 35 labels match with a probability of 7e-4, and about half the blocks of a carrier at 0 to 1 dB are found), and its estimate is handed off, up to the clamp.
     - High
     - A handoff also needs a strong sum (a component of the sum read by pilot 35 at or above 2\ :sup:`14`). A block of noise passes with a probability of about 1.4 %, and a weak sum restarts the estimate like a missed block.
     - ``freq`` unit test (a found block at an eighth of the level), model self-test ``handoff_restart`` (both sides of the limit), ``a_handoff_strong``, ``top_handoff_fade``
   * - A miss in every B or fewer blocks set the block count back to zero each time, so the handoff, the first armed frame, classification and corrector adaptation never came.
     - Medium
     - The block count never falls within a lock. A missed or weak block before the handoff writes the sum as zero, and the handoff comes at the first found and strong pilot 35 with at least B blocks, over the blocks since the restart.
     - ``frame_class`` unit test (a carrier without pilots in block 2), ``freq`` unit test, ``a_blocks_count``, ``a_restart_zero_sum``, ``a_sum_restart``
   * - The resolution trusted the matches of pilots 1 to 31 while the corrector decides on those of pilots 1 to 32, so a block with 17 and 18 matches resolved no step while the corrector took the missing step as no rotation and applied an increment gathered in a turned frame.
     - Medium
     - The resolution trusts the matches of pilots 1 to 32, the count of the corrector's decision.
     - ``frame`` unit test (17 matches through pilot 31 and one at pilot 32 resolving a 90-degree turn), model self-test ``pilot_trust``, ``a_untrusted_step``, ``a_untrusted_event``
   * - A lock state that is clear does not mean an unlocked loop. At 16-QAM 17 dB with full decisions and the example image, and on a blind channel before its first winner on a QAM carrier, the lock detector may never declare lock, so the estimate is still added to a loop that had pulled in.
     - High
     - No change in this release. A second test of lock that does not depend on a constellation's variance threshold, such as the pilot phase of two blocks, needs context bits that the budget does not have. Listed in the known issues.
     - ``top_handoff_locked`` and ``_s2`` (hierarchical 16-QAM at 20 dB, where the lock state holds), ``top_handoff_image``
   * - After a handoff to an unlocked loop, the residual (one standard deviation of the estimate, 4.9e-4 cycle per symbol for one block at 20 dB) lies outside what the loop at BL·Ts = 1e-3 pulls in within a few frames, at every B and operating point.
     - High
     - No change in this release. A fine stage from the pilot phase between blocks or a wider loop for a bounded time after the apply is new design. Listed in the known issues.
     - ``top_handoff_offset`` (a known failure)
   * - Passages of the frequency, frame and classifier chapters said that the count never falls below B and that the estimate spans blocks 1 to B.
     - Low
     - With the count kept, these hold again, and the chapters give the restart.
     - review of the chapters
   * - Under ``loop_hold`` the pilots are summed with the derotator's phase frozen, so a handoff held back by it can count part of the integrator twice. A slip hidden by an untrusted block is reported one frame late.
     - Low
     - No change. ``loop_hold`` is a test mode, and the frame chapter states the late report.
     - ``frame`` unit test (the slip reported at the next trusted block)

Frequency re-estimation review
------------------------------

The change that re-estimates the frequency after the handoff, sums the pilots
1 to 34 and scales the weak test and the lock thresholds to the power target
was reviewed before its RTL, from the requirements, the changed rule and the
chapters it changes. In its first form every re-estimate was applied at
position 47, the value was zero only under phase lock, and the lock thresholds
scaled both ways. The figures in the first column come from the reviewer's own
integer lock rules, estimator and linear loop, not from the project's models.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A re-estimate applied at position 47 lands inside a blind frame's classification window, where the loop coasts. One block's noise then turns the loop by 10.7 degrees rms at position 163 at 20 dB and by 25.5 degrees at 14 dB, enough to spoil the verdict. The model run of ``top_blind_cycle`` on the first form lost two first classified frames and reported a slip.
     - High
     - A re-estimate is applied at position 166, written by the pass at position 162 of an armed frame. The first handoff keeps position 47.
     - ``top_blind_cycle``, ``frame`` and ``frame_step`` unit tests (applies only from 43 and 162), ``jd_frame_sync_checker``
   * - A loop that has pulled in but has not served its eight quiet ticks still has L clear, so a re-estimate adds one block's noise to it: a kick of 2.5e-4 cycle per symbol at 20 dB turns a 16-QAM loop at BL·Ts = 1e-3 by 21 degrees at its peak.
     - High
     - A re-estimate is zero when the pass at position 36 read L set or the lock detector judges the word it read quiet. The first handoff is zero under L alone, because on the design a 64-QAM channel with nested decisions was judged quiet at its handoff while its loop still turned, and a first handoff of zero left it with its whole offset (``top_64qam_s2``).
     - ``freq`` unit test (quiet passes), ``top_handoff_relock`` and ``_s2`` and ``_zero``, ``top_64qam_s2``, ``quiet_of_word_read``
   * - Scaled upward, the lock thresholds pass every variance that the clipped error can reach: from k = 4 a turning QPSK carrier locks and never loses the lock, and from k = 3 a locked QPSK channel can never lose it.
     - Medium
     - The thresholds scale only below unit energy (k clamped at 0), so above it they are those of the table.
     - ``lock`` unit test (targets with k from -8 to 8)
   * - A commit that lowers the power target under frame lock scales the thresholds at once while the gain follows by at most one block step per block. QPSK at 10 dB with the target lowered by 9 or 12 dB lost phase lock for the rest of the frame, and the next re-estimate steps a tracking loop.
     - Medium
     - No change. A change of the power target under lock is a reconfiguration of the carrier, and the gain control's pilot step corrects the level in the next frame. Listed in the known issues.
     - none
   * - The pass at position 36 of block 0 was not covered by the rule and could write a restart over the differential window's word.
     - Low
     - That pass takes no decision and writes nothing.
     - ``freq`` unit test, model self-test
   * - The claim that a phase-locked channel is unchanged holds only at k = 0, and a block whose 35-product sum passes the weak test while its 34-product sum does not now restarts, which delays the first armed frame by one frame.
     - Low
     - The chapters say that the unchanged output holds for a settled loop's zero handoff, and the known issues list the weak-test edge.
     - review of the chapters
   * - k must be formed in at least 9 bits, or targets 120 to 127 wrap to k = -8.
     - Low
     - The chapters and the RTL form k in 9 bits.
     - ``freq`` unit test (target +32 and the limits), ``lock`` unit test, model self-test
   * - The chapters disagreed on the store's read margin and still named the old apply lead.
     - Low
     - The chapters give the write at Y27 and 17 cycles to the read at position 47.
     - review of the chapters

Settled loop and level review
-----------------------------

The change that zeroes every frequency handoff to a settled loop, rounds the
estimator's product terms, scales the Gardner words and the 8PSK axis level
of e3 with the power target and takes the lock detector's error whole octaves
larger below unit energy was reviewed before its RTL, from the requirements
and the changed chapters. In its first form a word was settled only when it
was quiet with a count C of at least 4 on every decision set, D and the
Gardner shift followed the target only below unit energy, and the lock
detector scaled its thresholds by the whole level. The figures in the first
column come from the reviewer's own NumPy runs of the chapters' arithmetic,
not from the project's models. The last row was found while the model was
brought to the revised rule.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A 64-QAM loop at 27 dB that turns quiet at position 1300 of the frame before the handoff has at most three quiet ticks at position 36 of the next block, so it is not settled and takes the whole one-block error, about 2.2e-4 cycle per symbol, which throws it off as before.
     - High
     - A quiet word judged with a full decision set is settled at any count, because those sets' entry thresholds rule out every angle from θ\ :sub:`T` to the hang-up point. Only the hierarchical and nested sets, whose entry thresholds are wide, need four quiet ticks. A hierarchical or nested loop that pulled in less than four ticks before position 36 still takes the first handoff (known issues).
     - ``top_handoff_pulled_in``, ``top_handoff_pulled_in_image``, ``freq`` unit test (eighth trial), ``lock`` unit test (settled cases), model self-test
   * - 8PSK above unit energy: with D held at 4096 the axis term changes sign and pushes the loop away from zero. At a target of 32 the e3 S-curve has an unstable zero, and at 16 its slope is about 30 % of nominal.
     - Medium
     - D follows the target above unit energy as well, up to 16384 at k = 8, and so does the Gardner shift (up to 9). The lock thresholds stay unscaled above unit energy.
     - ``top_handoff_8psk_high``, ``phase`` unit test (axis level sweep), model self-test
   * - The Gardner word's level and gain ranges were wrong: rounding the target to half octaves spreads each step's level over 0.65 to 1.28 of unit energy, a detector gain of 0.42 to 1.65, with a factor of 3.9 between adjacent targets at a step.
     - Medium
     - The timing chapter gives the corrected ranges.
     - ``timing`` unit test (targets on both sides of every step, and acquisition at each)
   * - A commit of ``gain_target`` moves g, D and the lock thresholds at once, while the level follows by the gain control's block steps. A commit from 0 to -128 saturates the Gardner words of a QPSK symbol and raises the detector gain about elevenfold until the level has fallen.
     - Medium
     - No change. A change of the power target is a reconfiguration of the carrier, and the transient lasts until the gain control has reached the new level. The timing chapter states it, and the known issues list it.
     - none
   * - The sign pair keeps the decision magnitudes of unit energy, so below it the error of every QPSK symbol has the sign opposite to its decision, and the I/Q corrector cannot adapt.
     - Medium
     - No change in this release. The corrector of release 1.1 is meant for a target of 0, and the known issues say so.
     - none
   * - The unit-test paragraphs still described the first handoff's quiet input and floor terms, and no directed case covered C = 3 against C = 4, the D table or the Gardner steps.
     - Medium
     - The paragraphs were rewritten and the cases added.
     - ``freq``, ``frame_class``, ``frame_step``, ``lock``, ``phase`` and ``timing`` unit tests
   * - The bound 2θ\ :sub:`T` / 193 on a settled loop's frequency error does not follow, because the quiet test judges averages and the hierarchical mean lags by about 256 symbols.
     - Low
     - The derivation was removed. The chapter gives the threshold design of the full sets and the measured lock of turning loops instead.
     - ``top_handoff_turning``, the sweep in ``doc/verification.rst``
   * - A blind channel's first handoff comes before its first winner, when its lock detector judges with the QPSK thresholds, so a settled judgement says nothing about its loop.
     - Low
     - A blind channel's first handoff is zero under L alone, as before.
     - ``freq`` unit test (blind first handoff with the judgement set), ``frame_class`` unit test, ``jd_freq_est_checker``
   * - The chapters overstated the rounding (which leaves about 1/128 LSB a term) and the axis level (the level differs from D by up to 9 %).
     - Low
     - Reworded, with the measured bias table.
     - ``handoff_study.py --section terms``
   * - New figures named no command or make target.
     - Low
     - Each figure now names the run that gives it.
     - review of the chapters
   * - The classifier shares the decision logic, so D must replace 4096 only in the e3 difference and only for the 8PSK set, not in the decision or for the hierarchical 16-QAM (4096, 0) point.
     - Low
     - The phase detector chapter says so.
     - ``phase`` unit test (16-QAM and e2 rows unchanged), the blind top-level cases
   * - After a long ``loop_hold`` the pass at position 36 judges a word older than the hold.
     - Low
     - Stated in the frequency acquisition chapter. A first handoff after a hold over the end of a payload is zero if the loop was settled before it.
     - none
   * - The second moment stops about 32 above a small error, so with thresholds scaled by a whole level of -7 or -8 the 8PSK entry threshold (25, 17) lies under it and 8PSK could never lock at a target of -105 or below.
     - Medium
     - Below unit energy the lock detector takes the error 2\ :sup:`n` larger for n whole octaves of amplitude and scales the thresholds by the remaining k of -3 to 0.
     - ``lock`` unit test (8PSK held at 3 degrees at -128), ``top_handoff_8psk_edges``, model self-test

Pilot-settled handoff and history level review
----------------------------------------------

The changes that settle a hierarchical or nested loop on its pilots, defer
its first handoff when block B needs a quadrant step, and take the timing
history at a level that follows the power target were reviewed before their
RTL, each by a reviewer who had only the requirements and the changed
chapters. The first review saw the pilots' judgement and the history level,
the second the quadrant deferral, which the first design's top-level run
made necessary: frame lock comes at pilot 35 of block 0, so the first block
whose rotation is resolved is the block of a first handoff with B = 1, and a
loop that pulled in at another quadrant met it with its pilots turned. The
figures in the first column come from the reviewers' own scripts of the
chapters' arithmetic, not from the project's models.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A loop that turns by a whole number of cycles per frame (about 6.8e-4 or 1.36e-3 cycle per symbol) meets every pilot block at the phase of the one before, so once a step has aligned it its pilots read aligned at every block and it loses its re-estimates. In the reviewer's loop model such loops took 7 to 14 frames to come within 3e-5 of the carrier, against at most 6.
     - Medium
     - A bound of 2^-10 cycle per symbol was tried against it and dropped, because at 20 dB it lies two deviations out and would step pulled-in hierarchical 16-QAM loops, which lose frames to it. Handing off an eighth of the estimate instead of zero was rejected, because a step of 9e-5 cycle per symbol costs a nested 64-QAM loop at BL·Ts = 1e-3 hundreds of decisions. The bound stays at 2^-9 and the case is stated in the chapter and the known issues.
     - ``make handoff-sweep`` (median 3 frames to lock, all within 13), ``top_handoff_turning``
   * - The plan added no test for either mend, and left the unit-test text and references of the estimator, the frame sync and the timing recovery describing the old rules.
     - Medium
     - The references model both rules and the unit-test paragraphs were rewritten, with top-level cases for both defects.
     - ``freq`` unit test (ninth and tenth trials), ``frame`` unit test (both flags at r32 of 0, 1, 6 to 9, 15, 16, 23 to 25, 30 and 31, untrusted blocks, the B+2 window), ``timing`` unit test (every level, saturated samples, acquisition at 24, 87, 88 and 127), ``top_handoff_nested``, ``top_handoff_high_target``, model self-test
   * - A commit across two steps of the history level scales the older samples by 4 or 1/4, not 2.
     - Low
     - The chapter gives the factor and where the mixed interpolants fall.
     - ``timing`` unit test (a channel whose target changes with every pass)
   * - The jitter, clipping and bound figures of the first text were wrong or overstated.
     - Low
     - Reworded with the reviewer's figures, marked as reckoned.
     - review of the chapters
   * - The flag's text said it equals a zero step in every mode and that the block needs no step, which fails for an untrusted block and for QPSK and 8PSK.
     - Low
     - Reworded for the 16-QAM and 64-QAM modes, the only ones that read it.
     - ``frame`` unit test
   * - A turning loop whose handoff is deferred can pull in during block B+1 at any of four rotations, which block B+2 resolves and the frame sync reported as a slip or correction, in about 14 % of these acquisitions.
     - High
     - A hierarchical or nested 16-QAM or 64-QAM channel counts block B+2 as acquisition. A real slip in that block is corrected but not reported, which the known issues state.
     - ``frame`` unit test (steps in block B+2 and B+3 of hierarchical, nested and plain carriers), planted fault 110
   * - A pulled-in loop that slips a quadrant in a later frame reads its next block turned and takes that block's re-estimate.
     - Medium
     - No change. A later quadrant slip is a disturbance, and treating turned pilots as settled would cost loops that turn by a quarter cycle per frame every re-estimate. Stated in the chapter and the known issues.
     - none
   * - The deferral asks for ``blocks`` equal to B, so it misses a block B that is missed, weak, untrusted or under ``loop_hold``, and raising B can defer twice.
     - Medium
     - No change, because a stored deferral needs a context bit. Stated in the chapter and the known issues.
     - ``freq`` unit test (a turned block at blocks above B, B raised after a handoff)
   * - The whole-cycle loops of the first row are aligned by the deferred block's step too, which raises their share from one block in sixteen to four.
     - Medium
     - Stated in the chapter.
     - none
   * - With B = 8 a deferred sum spans nine blocks and saturates from a target of about 88, and the chapter's "one block in four" for a quadrant should read three in sixteen.
     - Low
     - Both are in the chapter.
     - review of the chapters

Context without flag bits review
--------------------------------

The change that removes the banks' valid bits and the error queues' slot
flags, so that the context meets its limit of 640 bits, was reviewed before
its RTL by a reviewer who had only the requirements and the changed plan.
The reviewer read the RTL of the release before it for the write offsets of
the banks and found the latest owner write 44 cycles after issue (the hold
buffer's bank), against a clear spacing of 49 cycles. No case lost or
corrupted a channel's state at the ports. The first column's cycle figures
come from reading the RTL and the chapters, not from runs.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - The plan let a read see a clear only once the wipe was pending, so a read of the channel in the clear's own cycle, or with its data cycle there, returned the stale word. The ingress never makes such a read, but the bank's own rule and its proof did.
     - Low
     - The bank keeps its compares against the presented clear and forwards the clear word in both cycles.
     - ``ctx_store`` unit test (random clears), ``formal/ctx_bank``
   * - The reset sweep ends in cycle 64 and the register block opens the host port in the same cycle, so only the input path's latency (first bank read in cycle 68) keeps passes out of the sweep. The plan's reason, a longer register initialization, was wrong.
     - Low
     - No change. The margin is structural and the checker assertion ``no_access_in_sweep`` watches every bank and queue. Stated in the context chapter and the known issues.
     - ``no_access_in_sweep`` in every simulation, ``top_reset_first_pass``
   * - A DRAIN write that lands in the cycle that decides a clear let the drain engine take the channel in the clear's cycle, so its first drain pass read the active configuration in the cycle in which the clear's commit copy wrote it, and got the old word. The release before had the same race.
     - Low
     - The drain engine leaves the channel of a presented clear out of its candidates for that cycle.
     - ``ingress`` unit test, ``top_restart_drain``
   * - The error queue wrote the producer straight into its RAM, so a wipe had no staging register to go through.
     - Low
     - The queue stages its writes and wipes like the bank and forwards the staged word, so a producer write is still seen by the next read.
     - ``ctx_store`` unit test, ``formal/ctx_queue``
   * - A round-robin pick over 64 channels in the cycle of the clear decision would lengthen the scheduler's path.
     - Timing risk
     - The ready vector is registered and the pick is made from it in its own cycle, and only the picked channel is checked again in the decision cycle.
     - ``make synth`` (no path of the ingress among the latest)
   * - The old constant for a hold after the clear stayed in the package, the commit record's check still expected IDLE after a clear, and the corrector's and the derotator checker's use of the valid bit were not named.
     - Low
     - The constant is gone, the record enters the FRESH state and its checks say so, and the corrector takes its word from the bank like every other owner.
     - ``ingress`` checker (``commit_record_fresh``, ``request_after_first_sample``), ``derotator`` unit test
   * - A pick dropped in its forced cycle costs a second forced cycle, and a restart of every channel takes about 4,200 cycles.
     - Low
     - Stated in the ingress chapter and the known issues.
     - ``top_restart_load``
