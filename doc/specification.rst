Jayapura-DEMOD microarchitecture
================================

Jayapura-DEMOD demodulates up to 64 carriers in one time-shared pipeline that
runs at 400 MHz. Every accepted input sample makes exactly one pass through the
pipeline. The pass carries its channel number, the configuration fields that
its remaining units read and the channel's sample count, and every unit on the
way reads the channel's loop
state from its context bank, updates it and writes it back. No datapath is
duplicated per channel.

Each unit has its own chapter, which gives its arithmetic exactly enough for
a bit-accurate model.

Pipeline
--------

A pass never stalls once it is issued. Flow control is applied only at issue,
so the datapath has valid bits and flop enables but no backpressure between
stages.

.. list-table::
   :header-rows: 1

   * - Section
     - Units
     - Rate
   * - Issue
     - ingress queue and scheduler (``jd_ingress``)
     - at most one pass per cycle
   * - Sample section
     - gain control (``jd_agc``), timing recovery (``jd_timing``)
     - every pass
   * - Symbol section
     - derotator and phase loop (``jd_derotator``), frame sync
       (``jd_frame_sync``), phase detector and lock detector
       (``jd_phase_detector``), frequency acquisition (``jd_freq_est``), SNR
       (``jd_snr``)
     - passes that carry a symbol strobe
   * - Output section
     - symbol hold buffer (``jd_hold_buffer``), demapper (``jd_demapper``),
       egress FIFO (``jd_egress``)
     - passes that carry a symbol or a drain request

Timing recovery produces at most one symbol per pass. A pass whose ``strobe``
bit is clear carries no symbol and changes no symbol-rate state. A drain pass
carries no sample, changes no loop state and only reads the hold buffer.

Pass configuration
~~~~~~~~~~~~~~~~~~

The ingress reads the channel's configuration from the register block when it
issues a pass, and the word becomes the issued pass's ``configuration``. Each
section hands on only the fields that the units after it read, so the field
narrows along the pipeline. The types are packed structs of ``jd_pkg``, and
the functions ``gained_config``, ``symbol_config`` and ``rotated_config``
form each from the one before. Dropping a field changes no value that a unit
reads.

.. list-table::
   :header-rows: 1
   :widths: 18 30 22 30

   * - Pass
     - From and to
     - Configuration type
     - Fields
   * - ``issue_pass_t``
     - ingress to gain control
     - ``chan_config_t``, 72 bits
     - every field
   * - ``gained_pass_t``
     - gain control to timing recovery
     - ``gained_config_t``, 56 bits
     - every field but ``gain_initial``
   * - ``symbol_pass_t``
     - timing recovery to the derotator and frame sync (Y0)
     - ``symbol_config_t``, 40 bits
     - as above, without ``timing_alpha`` and ``timing_beta``
   * - ``rotated_pass_t``
     - derotator to the phase detector, frequency estimator, SNR unit and
       frame sync (Y10)
     - ``rotated_config_t``, 19 bits
     - ``constellation_mode``, ``detector``, ``hierarchical``,
       ``gain_freeze``, ``gain_target``, ``gain_block_code``

The gain target, block code and freeze travel past gain control because the
SNR unit returns them to it with its power measurement (``power_measure_t``).
The phase loop gains end at the derotator, and the frame miss limit and the
frequency block count end at frame sync, which takes them from the symbol
pass at Y0.

Symbol section timing
~~~~~~~~~~~~~~~~~~~~~

The symbol pass from timing recovery enters the derotator and the frame sync in
the same cycle, called Y0. The derotator delivers the derotated symbol at Y10
(``DEROTATOR_LATENCY``), and the frame sync delivers the frame position of the
same symbol in the same cycle. The phase detector, the frequency estimator and
the SNR unit take both at Y10 in parallel. The phase detector writes its error
into the derotator's queue at Y14.

Scheduling rules
----------------

A sample is issued only if its channel was not issued in the previous three
cycles (``MIN_SPACING`` = 4). This is the 100 Msample/s limit of the fastest
carrier, and it bounds how soon a channel's next pass can read state that the
previous pass writes. The ingress queue lets another channel's sample issue
past one that waits for its spacing, so a carrier whose samples arrive at
uneven gaps does not hold up the stream. The detailed issue, credit, restart
and drain rules are given in the ingress, scheduler and egress chapter.

Context and deferred updates
----------------------------

Each unit owns one or more context banks of 64 words, each a 1R1W memory behind
the RAM wrapper with a forwarding network. A bank returns the newest value of
the channel, so an owner that writes within five stages of its read is always
correct at the four-cycle spacing. Each bank has a clear word, the owner's
default context. The bank writes it into every row after reset and into a
channel's row after a channel clear, so the first pass of a channel reads
it without a valid bit. The gain control's default depends on the
configuration, so it takes the configured initial gain on the pass that the
ingress marks as the channel's first (fresh).

Values produced downstream and consumed upstream never use a latest-value path,
because that would make a channel's output depend on its spacing from its own
previous sample. They cross through deferred-update storage instead.

Loop delay
~~~~~~~~~~

Per-symbol loop errors (the carrier phase error and the Gardner timing error)
go through a per-channel queue of ``ERROR_SLOTS`` = 4 slots indexed by the
channel's symbol count. The error of symbol *n* is applied in the loop update
of symbol *n* + 4, whatever the spacing, so the loop delay is D = 3 symbols
(``LOOP_DELAY``). Four symbol passes of one channel span at least 16 cycles,
and every producer writes its error less than 16 cycles after its consumer
read the same slot.

Pending slots
~~~~~~~~~~~~~

Block-rate updates go through a per-channel pending slot that holds the new
value and the count at which the consumer applies it. The count is in the
consumer's own units, samples before the timing NCO and symbols after it. The
producer sets the apply count to its own pass's count plus the slot's lead.

.. list-table::
   :header-rows: 1

   * - Slot
     - Producer
     - Consumer
     - Lead
   * - Gain
     - gain control, power side
     - gain control, sample side
     - ``GAIN_LEAD_SAMPLES`` samples
   * - Frequency handoff
     - frequency estimator
     - derotator
     - ``FREQ_LEAD_SYMBOLS`` symbols
   * - Phase step
     - frame sync
     - derotator
     - ``STEP_LEAD_SYMBOLS`` symbols

The values of the leads are constants of ``jd_pkg`` and are given in the
units' chapters. An assertion checks that no slot is written after the pass
that was due to apply it has read it.

The configuration commit is not a pending slot, although frame sync also
schedules it by a count. A slot write replaces the pending value, while the
ingress takes only the first request of each commit and ignores the rest,
and requests from passes queued before an apply can still arrive after it.
The ingress therefore keeps its own per-channel commit record, with its own
assertions, and the slot assertion does not apply to it. The record is
specified in the ingress, scheduler and egress chapter.

Register block
--------------

The register block keeps every channel's host state in register-file RAMs:
the shadow and active configuration (``jd_regs_config``) and the status
mirror, counters and S-curve sums (``jd_regs_status``). The ingress reads the
active configuration once per pass, at issue. Every status report of a pass
is applied in one read-modify-write of the channel's status row when the pass
retires, so the status RAM takes one update per cycle and two channels that
report in the same cycle never compete for it. A second copy of the status
RAM serves host reads. Only the controls that the ingress scans every cycle
(CTRL), the events with their masks and interrupt flags, and two pending-clear
bits per channel stay in flops. The RAMs are initialized by a sweep after
reset, before any port opens. The register block chapter
(``doc/spec/registers.rst``) and the status chapter (``doc/spec/status.rst``)
give the details.

Context budget
--------------

The context of one channel is at most 640 bits. It is the state that a
channel carries from one of its passes to the next and that no other channel
can use meanwhile:

* every context bank of the units,
* the error queues of timing recovery and the phase loop (``ERROR_SLOTS``
  errors each),
* the pending slots (gain and the derotator's update slot) with their value,
  apply count and pending flag, and the derotator's update store,
* the ingress's per-channel flops: the sample count and the commit record,
* the timing recovery's hold pair (two flops per channel).

The register file (shadow and active configuration, CTRL, status mirror,
counters and events) is host state and is not counted, and neither is the
hold buffer's symbol RAM, which delays the output by ``HOLD_DEPTH`` symbols
and holds no loop state. The ingress's count of passes in flight is not
counted either, because it only tracks the shared pipeline and returns to
zero whenever the channel's passes have retired.

The budget is split by owner as below, each owner's share equal to the bits
of its fields with the sample and symbol counts at 6 bits. The shares use the
whole limit, and the banks and queues keep no flags beside the fields. The
context chapter lists the cuts that brought the fields back within the limit
after the I/Q imbalance corrector. The ``ctx_budget`` unit test sums the
packed struct widths of the package for exactly the items above and reports
the total beside the limit.

.. list-table::
   :header-rows: 1

   * - Owner
     - Budget (bits)
   * - Ingress (sample count 6, commit record 8)
     - 14
   * - Gain control (bank and gain slot)
     - 56
   * - Timing recovery (banks, error queue and hold pair)
     - 172
   * - Derotator and phase loop (bank with the corrector's coefficient, error
       queue, update slot and update store)
     - 140
   * - Lock detector (``lock_ctx_t``: mean 10, second moment 12, lock
       state 1, count 3)
     - 26
   * - Frame sync and classifier (track 38, pilot 34, of which the
       classifier's winner 2, known flag 1 and window arming 1)
     - 72
   * - SNR and hold buffer (banks, the SNR word with a spare bit that places it in a macro)
     - 40
   * - Shared union
     - 120
   * - Total
     - 640

Three groups of fields are never live at the same time and share one 120-bit
union: the differential pilot history (only before frame lock), the lag-one
frequency fields (from frame lock until the frequency handoff) and the
classifier's sums and verdict (from the first frame that starts after the
handoff). The classifier keeps its winner and the bit that opens its window in
four bits of the frame sync's frame bank and has no bank of its own, so the
frame sync row includes it.

Constellation classification
----------------------------

The classifier (``jd_classifier``, in the frame sync) identifies a blind
channel's payload constellation once per frame. Its arithmetic, timing and
flags are given in the constellation classifier chapter
(``doc/spec/classifier.rst``). The rules below fix how it fits the other
units.

* A blind channel's pilot rotation is resolved in steps of 22.5 degrees
  (in the frame sync), because the blind QPSK decision can hold an 8PSK
  carrier 22.5 degrees off, where the 8PSK candidate would score negative.
* The classification window is payload positions 36 to 163 (W = 128) of every
  frame that starts after the frequency handoff of the lock. The frame sync
  marks such a frame with the ``armed`` bit of its frame bank, set by the
  frame-start pass, because the window's sums share the union with the
  lag-one frequency sum, which must survive until the handoff even when it
  spans several pilot blocks. The handoff comes at the first payload symbol
  (position 36) after a pilot block whose block count is at least B, with
  ``loop_hold`` clear, whose block is found and whose sum is strong against a
  threshold that follows the power target, so a change of B, a held handoff or
  a missed block delays classification but never prevents it while pilot
  blocks are found. The estimator then re-estimates every later block, and
  hands a falling fraction of each estimate to the loop while the loop is not
  phase locked.
* The four candidates are scored with the signed ratio of the parameter
  chapter, at an offset of 6 degrees, with a margin of 0.25 (log2) per order
  step for a higher order and ties to the lower order. Without a clear winner
  the previous constellation is kept and the ambiguity event is raised.
* The verdict is stored in the frame sync's frame bank by the pass at
  position 165, and ``frame_flags_t`` carries it in ``class_constellation``
  from position 166 to the end of the frame. A winner is kept through a loss
  of frame lock and forgotten only by a channel clear or a reset.
* The phase loop coasts on its frequency integrator (error words of 0) over
  the window, from position 36 until the verdict applies at 166, which
  ``frame_flags_t`` marks with ``class_window``. Every other blind payload
  symbol under frame lock is tracked with the known winner
  (``class_applied`` set) or, before the first winner, with the QPSK
  decision, so the residual left by the frequency handoff is pulled out
  before the next window.
* The timing loop coasts over the window too, through a hold pair that the
  frame sync writes two symbols ahead.
* A frame whose verdict is ambiguous while a constellation is known is held.
  The phase and timing loops and the lock detector coast over the rest of its
  payload, which ``frame_flags_t`` marks with ``coast``, and the next pilot
  block resolves the rotation at 11.25 degrees and
  applies the whole residual. A payload of noise or a faded carrier therefore
  leaves the loops where the last good payload left them.
* The output section demaps every payload symbol of the frame with
  ``class_constellation`` through the hold buffer's current and previous
  frame constellation, and blind payload symbols update the noise estimate
  only while ``class_applied`` is set, that is with a known winner and outside
  the window.
