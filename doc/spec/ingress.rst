Ingress, scheduler and egress
=============================

The ingress (``jd_ingress``) takes samples from the channelizer, looks up each
sample's channel, holds the sample in a small queue and issues it as a pass
into the pipeline. The egress (``jd_egress``) collects the passes at the end
of the pipeline, stores their beats in the egress FIFO and sends them to the
decoder. Between the two, credits limit the passes in flight to what the FIFO
can hold, so no pass ever stalls once it is issued.

In this chapter, the *handshake cycle* of a sample is the cycle in which
``chz_dmd_tvalid`` and ``dmd_chz_tready`` are both high, and its *lookup cycle*
is the cycle after it. The *write cycle* of a register write is the first cycle
in which ``dmd_host_bvalid`` is high, as defined in the Jayapura-DEMOD
interface. The *issue cycle* of a pass is the cycle in which it is valid on the
ingress output toward gain control, and its *selection cycle* is the cycle
before, in which the scheduler picks it and reads its configuration.

Acceptance
----------

Every sample is looked up in its lookup cycle, against the registers as they
are in that cycle. A sample therefore sees every register write whose write
cycle is at or before its lookup cycle. The sample is discarded and counted in
DISCARD_COUNT if any of these holds in the lookup cycle:

* TDEST is 64 or higher,
* ENABLE of the channel is 0,
* RESTART of the channel reads 1,
* DRAIN of the channel reads 1.

Otherwise the sample is queued together with what the lookup found:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Pass field
     - Value
   * - ``sample_count``
     - number of earlier samples of the channel that were queued since reset
       or the channel's last clear, modulo 64
   * - ``loop_hold``
     - CTRL.LOOP_HOLD
   * - ``commit_pending``
     - CTRL.COMMIT, or 0 if this sample applies the commit or a sample of the
       channel that applies one is still in the queue
   * - ``copy``
     - 1 if this sample applies the commit (kept in the queue, not in the pass)
   * - ``fresh``
     - 1 if the channel's commit record is ``FRESH``, that is, for the first
       sample of the channel queued since reset or the channel's last clear
   * - ``sample``
     - TDATA

The first queued sample after reset or after a clear has ``sample_count`` 0
and ``fresh`` = 1. Drain passes carry ``fresh`` = 0 and leave the record
``FRESH``, so after a drain and a restart the first sample pass is the fresh
one.
The queue holds no configuration. The pass takes it from the register block
when it is issued (below).

Queue and issue
---------------

The queue holds eight samples in the order they were accepted. A sample is
queued at the end of its lookup cycle and can be issued from the next cycle
on, so the earliest issue cycle is three cycles after the handshake cycle.
TREADY is registered and is high in a cycle only if the queue can take every
sample accepted up to and including that cycle, so a full queue stops the
input for every channel.

At most one pass is issued per cycle. In each cycle the scheduler considers a
drain pass first and then the queue:

1. A drain pass of the channel being drained is issued if the channel was not
   issued in the previous three cycles, a credit is free, and no sample of
   the channel is in the queue.
2. Otherwise the oldest eligible queued sample is issued, provided that a
   credit is free. A sample is eligible if its channel was not issued in the
   previous three cycles and, in a cycle in which a channel clear
   (``ingress_ctx_clear``) is presented, its channel has no entry with
   ``copy`` in the queue.

In a forced free cycle of the restart engine (see `Restart`_) the scheduler
selects nothing.

Two passes of one channel are therefore issued at least four cycles apart
(``MIN_SPACING``), and samples of one channel are issued in the order they
were accepted. A sample that waits for its spacing does not block samples of
other channels behind it. A clear holds back a channel with a commit copy
queued for one cycle, together with the channel's older and younger samples,
and other channels are issued as usual. The reason is given under
`Configuration commit`_.

The rules bound the time a sample spends in the queue. For each channel,
count the cycles in which a credit is free, no drain pass is issued, the
restart engine forces no free cycle and the channel is not held back by a
clear. Counted from the cycle after its lookup
cycle, a sample is issued at the latest 32 of these cycles later
(``MIN_SPACING`` times the eight queue entries). The worst case is eight
samples of one channel queued just after a pass of that channel.

Configuration read
~~~~~~~~~~~~~~~~~~

In the selection cycle of every pass, drain passes included, the ingress
presents ``ingress_regs_config_read`` with the pass's channel. The register
block reads the channel's row of the active configuration RAM, or of the
shadow if ``copy`` is set, and the word arrives on ``regs_ingress_config`` in
the issue cycle from the RAM's output register. The ingress passes it on as
the pass's ``configuration`` without a flop of its own, so the read adds no
cycle to the issue path, and the other pass fields are registered at the end
of the selection cycle to line up with it. A pass therefore carries the active
configuration as it is in its selection cycle.

A channel's active configuration changes only by a commit copy, and every
copy is made while no pass of the channel can be selected (see below), so
every pass between two copies of a channel reads the same word.

A carrier whose samples arrive at least four transfers apart on average, for
example with gaps alternating between 3 and 5 transfers, runs at its input
rate with at most one or two of its samples in the queue. With other carriers
filling the remaining transfers, the input runs at one sample per cycle and no
backlog builds up. If many samples of one channel arrive closer together than
four transfers, they fill the queue and TREADY drops until they have been
issued.

Credits
-------

The credit count starts at ``EGRESS_DEPTH`` (128) after reset. Every pass,
drain passes included, takes one credit in its issue cycle. The credit comes
back when the pass retires at the egress without a beat, or when its beat
leaves on the output stream. A credit returned by a beat can be used by the
scheduler from the second cycle after the output handshake, and one returned
by a retirement without a beat from the third cycle after the entry reaches
the egress. The passes in flight
plus the beats waiting in the egress never exceed 128, so the egress FIFO never
overflows.

A pass reaches the egress 60 cycles after its issue cycle (stage Y42). With an
always-ready sink, a credit is therefore held for about 66 cycles, which is
fewer than 128 passes at one issue per cycle, so credits never limit the issue
rate. With
a stalled sink, the FIFO fills, the scheduler stops when the last credit is
taken, the queue fills and TREADY drops. No sample is lost.

The ingress also counts the passes in flight per channel. The count rises at
issue and falls when the pass's entry reaches the egress input with the
channel in ``beat.tdest``.

Configuration commit
--------------------

Writing CTRL.COMMIT sets the channel's commit-pending flag, and the shadow
configuration is copied to the active configuration once per request. While
ENABLE is 1, the request travels with the channel's samples to frame sync,
which knows the frame lock of each symbol, and comes back to the ingress as a
scheduled apply:

1. Every sample queued while COMMIT reads 1 in its lookup cycle carries
   ``commit_pending`` = 1, except the sample that applies the commit.
2. Frame sync sends a commit request for every frame pass (a pass with a
   strobe) that carries ``commit_pending`` and either has no frame lock or is
   at frame position 0. The request holds ``apply_count``, the pass's
   ``sample_count`` plus ``COMMIT_LEAD_SAMPLES`` (32), modulo 64.
3. The ingress takes a request if the channel's COMMIT reads 1, its commit
   record (below) is not in state ``SCHEDULED``, no sample of the channel
   applies a commit in that cycle, and the request is not stale. Other
   requests are ignored. The first request taken therefore comes from the
   first frame pass that carries the flag and has no frame lock or starts a
   frame.
4. The queued sample of the channel whose ``sample_count`` equals
   ``apply_count`` applies the commit, and its queue entry carries ``copy``.
   COMMIT stays set meanwhile.
5. In the applying sample's selection cycle the ingress reads the shadow
   instead of the active configuration. The pass carries the shadow word,
   the register block writes it to the active configuration in the next cycle
   and clears COMMIT at the edge that ends the selection cycle. A COMMIT
   write performed at that edge wins, and COMMIT stays set for a new commit.

Every later sample of the channel carries the new active configuration, and
every earlier one the old, because the channel's samples are issued in
order. Shadow writes whose write cycle is at or before the applying sample's
selection cycle are included, and later ones stay in the shadow for the next
commit. Which sample applies the commit depends only on the write cycle of
COMMIT, the channel's lookup cycles and the frame flags of its symbols, as
stated in the Jayapura-DEMOD interface.

Samples of the channel looked up while the applying sample is in the queue,
including its selection cycle, carry ``commit_pending`` = 0, so frame sync
sends no request for a commit that is already being applied. A sample does
not apply a commit while an entry of its channel with ``copy`` is in the
queue, so one channel never has two copies queued.

In a cycle in which the ingress presents a channel clear, the register block
uses the shadow read for the clear's own commit copy. This is why the
scheduler does not select a channel with an entry with ``copy`` in that
cycle (see `Queue and issue`_).

Commit record
~~~~~~~~~~~~~

The ingress keeps one commit record per channel in flops
(``commit_record_t``, 8 bits):

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``state``
     - 2
     - ``IDLE``, ``SCHEDULED`` (a request was taken and its apply is
       scheduled), ``WINDOW`` (the channel applied a commit and stale
       requests may still arrive) or ``FRESH`` (no sample of the channel
       queued since reset or its last clear)
   * - ``count``
     - 6
     - in ``SCHEDULED``, the taken request's ``apply_count``, and in
       ``WINDOW``, the ``sample_count`` of the last applying sample

The distances below are taken modulo 64 and are negative when bit 5 is set.
The record changes at the end of a cycle as follows, the first matching row
winning:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event in the cycle
     - New record
   * - reset, or the channel's clear (``ingress_ctx_clear``)
     - ``FRESH``
   * - a sample of the channel is queued in state ``FRESH``
     - ``IDLE``
   * - a queued sample of the channel applies the commit
     - ``WINDOW``, ``count`` = the sample's ``sample_count``
   * - COMMIT reads 0 in state ``SCHEDULED``
     - ``IDLE``
   * - a request for the channel is taken
     - ``SCHEDULED``, ``count`` = ``apply_count``
   * - a sample of the channel is queued in state ``WINDOW`` with bit 5 of
       ``sample_count`` - ``count`` set (the 32nd sample after the apply)
     - ``IDLE``

A sample applies the commit if it is queued while COMMIT reads 1, the record
is in state ``SCHEDULED``, ``sample_count`` - ``count`` is not negative and no
entry of the channel with ``copy`` is in the queue. A
request is stale if the record is in state ``WINDOW`` and its pass count
(``apply_count`` - 32) - ``count`` is negative. No request is taken in state
``FRESH``. None can arrive there, because the channel has no pass in flight
after reset or its clear until its first sample is queued. The window is left with the
32nd sample queued after the applying sample, and a request is never taken in
the cycle of an apply.

Passes queued before an applying sample may still carry ``commit_pending`` =
1 and reach frame sync after the apply, and the window keeps their requests
from scheduling a second commit. Such a pass precedes the applying sample by
at most 31 samples, and its request reaches the ingress before the lookup of
the 32nd sample after the pass, so it always arrives inside the window and
its distance is negative. A fresh request comes from a pass after the
applying sample, and inside the window its distance is 1 to 31, so it is
taken. Outside the window the record is ``IDLE`` and every request is taken.
The window and the modulo-64 count are invisible at the ports as long as
every request is in time.

Reset and the channel clear put the record in ``FRESH``, so a commit written
after a restart is decided by the restarted channel's samples alone, whatever
the sample count of the last apply before the restart. The clear is sent only
once no pass of the channel is in flight, so no stale request can follow it.

A commit request must reach the ingress before the lookup cycle of the
sample with ``apply_count``. The lead of 32 samples covers the latency from
issue to frame sync at the four-cycle spacing plus the nine samples of one
channel that can wait between the input and the issue. A late request is
reported by an assertion. If it is late by fewer than 32 samples, the commit
is applied by the next sample of the channel.

``jd_ingress_checker`` checks the record with its own assertions, against its
own count of the channel's samples since its last apply, which saturates at
63, and the commit copies at issue:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Rule
   * - ``commit_request_in_time``
     - a request that arrives while COMMIT reads 1 arrives before the lookup
       of the sample with its ``apply_count``
   * - ``commit_apply_scheduled``
     - a sample applies a commit only in state ``SCHEDULED``, and its
       ``sample_count`` equals the ``apply_count`` of the request taken last
   * - ``commit_stale_ignored``
     - a request whose pass precedes the channel's last applying sample is
       never taken
   * - ``commit_record_fresh``
     - the record is ``FRESH`` in the cycle after the channel's clear
   * - ``request_after_first_sample``
     - no request for a channel arrives while its record is ``FRESH``
   * - ``copy_applied_once``
     - a sample applies a commit only if the channel's last applying sample
       has been selected
   * - ``copy_issue_applied``
     - a read with ``copy`` belongs to an applying sample and is made while
       COMMIT reads 1
   * - ``copy_not_in_clear_cycle``
     - no read with ``copy`` in a cycle in which a clear is presented
   * - ``drain_start_after_copy``
     - no drain starts for a channel whose COMMIT read 1 and ENABLE read 0 in
       the cycle before
   * - ``busy_while_copy_queued``
     - a channel with an applying sample in the queue is busy

The register block copies a pending commit on its own in two cases. While
ENABLE reads 0 and COMMIT reads 1, its copy engine copies the channel once
``ingress_regs_busy`` is low for it, because a disabled channel has no samples
to carry the commit. When the channel's clear is sent, it copies in the
clear's cycle, and the ingress puts the record in ``FRESH``. The bounds of
both are given in the Jayapura-DEMOD interface.

Busy channels
~~~~~~~~~~~~~

``ingress_regs_busy`` has one bit per channel, high while a sample of the
channel is in the queue or the drain engine serves the channel. It is decoded
in the same cycle from the queue and drain flops, is not registered and has no
combinational path from an ingress input. The copy engine must not copy a
busy channel, so that no copy lands between a channel's queued samples or
within its drain. In turn, the drain engine does not take a channel whose
COMMIT reads 1 while its ENABLE reads 0, and waits for the engine's copy to
clear COMMIT.

Restart
-------

Writing CTRL.RESTART sets the channel's restart flag. Samples whose lookup
cycle is at or after the write cycle are discarded, and samples queued before
it are issued normally. The restart completes with the channel clear
(``ingress_ctx_clear``), which the ingress presents for one cycle, the
*clear's cycle* k. The clear goes to every context bank and error queue,
which write the channel's clear word, to the hold buffer, and to the
registers, which clear RESTART, the channel's status mirror and frame lock,
and copy a pending commit in cycle k. The ingress resets the channel's sample
count and puts its commit record in ``FRESH``. RESTART and COMMIT read 0 from
k + 1. Samples whose lookup cycle is k + 1 or later are processed again from
sample count 0 with the new configuration, and the first of them carries
``fresh``.

A channel is *ready* in a cycle in which all of the following hold:

* RESTART reads 1 and DRAIN reads 0,
* no sample of the channel is in the queue,
* no pass of the channel is in flight or selected in that cycle, and the
  drain engine does not serve it.

Restart engine
~~~~~~~~~~~~~~

The ingress handles one restart at a time. Its restart engine has three
states:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Action
   * - ``IDLE``
     - picks a channel from the ready vector registered at the end of the
       cycle before, if any channel is in it, and moves to ``WAIT``
   * - ``WAIT``
     - sends the clear once a selection cycle selects no pass while the
       picked channel is ready. If the channel is not ready, the engine drops
       it and returns to ``IDLE``. After ``CLEAR_WAIT_LIMIT`` (16) waiting
       cycles, each with a pass selected, the next cycle is a forced free
       cycle, in which the scheduler selects nothing.
   * - ``SPAN``
     - holds off the next clear for ``CLEAR_SPAN`` (48) cycles, from the
       clear's cycle on, and picks the next channel in the last of them

The pick is round robin. The engine takes the first ready channel at or after
the channel that follows the last cleared one, wrapping from 63 to 0, and
starts at channel 0 after reset. No channel is therefore passed over by
another more than once.

The clear is presented in the cycle after the selection cycle without a pass,
so the clear's cycle issues no pass. A bank's owner writes a pass's context at
a fixed offset of at most ``CONTEXT_WRITE_LATEST`` (45) cycles after the
pass's issue cycle, so every bank has a cycle without an owner write by
k + 45, in which it writes the clear word. The wipe is in the RAM by k + 46,
before the next clear can come.

In the clear's cycle the drain engine does not take the cleared channel, even
if its DRAIN reads 1. The register block writes the clear's commit copy to the
active configuration in k + 1, and a drain pass selected in k + 1 would read
the old word. The engine can take the channel from k + 1, so its first drain
pass reads the copied word.

Restart timing
~~~~~~~~~~~~~~

Counted from R, the first cycle in which the channel is ready, or from the
clear's cycle k, the restart takes these cycles. Each bound holds while the
channel stays ready.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Event
     - Cycle
   * - clear, engine in ``IDLE`` in R, earliest (the next selection selects
       no pass)
     - R + 3
   * - clear, engine in ``IDLE`` in R, latest (after a forced free cycle)
     - R + 19
   * - clear, another channel cleared in R and no other channel ready
     - R + 65 at the latest
   * - clear with n channels ready, this one included, and no other channel
       becoming ready, engine in ``IDLE`` in R
     - R + 19 + 65 (n − 1) at the latest
   * - the same, with a restart of another channel in progress in R
     - R + 65 n at the latest
   * - next clear of any channel
     - k + 49 to k + 65
   * - RESTART and COMMIT read 0, first lookup of a processed sample
     - k + 1
   * - first selection of a drain pass of the channel
     - k + 2
   * - first selection of a sample pass of the channel (sample looked up in
       k + 1)
     - k + 2

A restart of every channel from an idle engine therefore ends by
R + 4,114 (R + 19 + 65 × 63). A pass selected in k + 2 is issued in k + 3.

A restart costs the other channels at most one issue slot per pick, the
forced free cycle, and none if a selection cycle selects no pass on its own
within the wait. A pick that is dropped, for example because DRAIN is written
while the channel waits, can still cost its forced free cycle, and the next
pick waits again. Each such drop delays the clears that follow by up to 18
cycles.

Which samples of a restarted channel are processed depends on its last
pass's retirement and on the other restarts. If your test must know which
samples are processed after a restart, stop the channel's samples until
RESTART reads 0.

``jd_ingress_checker`` checks the restart rules:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Rule
   * - ``clear_in_free_cycle``
     - no pass is issued in the clear's cycle
   * - ``clear_of_candidate``
     - the cleared channel was ready in the cycle before
   * - ``clear_span``
     - two clears are at least ``CLEAR_SPAN`` + 1 cycles apart
   * - ``restart_force_free``
     - nothing is selected in a forced free cycle
   * - ``restart_cleared_in_bound``, ``restart_not_starved``
     - a channel is cleared within 4,115 cycles of becoming ready
   * - ``pass_fresh_first``, ``drain_not_fresh``
     - a sample pass carries ``fresh`` exactly when it is the channel's
       first since reset or its last clear, and a drain pass never does

Drain and disable
-----------------

Writing CTRL.DRAIN sets the channel's drain flag. Samples whose lookup cycle is
at or after the write cycle are discarded, because a drain pass between two
samples would break the hold buffer's order. Samples queued earlier are issued
before the first drain pass. The drain engine serves one channel at a time,
the lowest channel number with DRAIN set first, leaving out channels with a
commit copy pending (COMMIT reads 1 and ENABLE reads 0). The engine takes it
in a cycle in which it serves no channel, the channel's DRAIN reads 1 and no
clear of the channel is presented, and can select its first drain pass from
the next cycle. It serves a channel until
the issue cycle of the K-th drain pass, in which it can take another one. It
issues ``HOLD_DEPTH`` (143) drain passes for the channel under the spacing and credit rules, with
priority over the queue. DRAIN reads 0 from the cycle after the issue cycle
of the K-th drain pass. A drain pass carries ``drain`` = 1, no sample (zero),
``commit_pending`` = 0, the channel's next ``sample_count`` (which it does not
advance), LOOP_HOLD as it was when the engine took the channel, and the active
configuration read in its selection cycle. No copy of the channel is made
during the drain, so all its drain passes carry the same word.

A drain issues at most one pass every four cycles, so it takes at least 572
cycles. The channel's own samples are discarded meanwhile and leave their issue
slots free, but these cover the drain passes only for a channel at 100
Msample/s. A drain of a channel at r Msample/s needs about 1.43 × (100 − r)
issue slots beyond the freed ones. With the input at 400 Msample/s, TREADY is
therefore low for up to that many cycles during the drain, and no sample is
lost.

Writing ENABLE from 1 to 0 sets DRAIN and RESTART in the same write. The
channel's queued samples are issued, then its K drain passes, then the clear
once they have retired. A commit written while ENABLE reads 0 is copied by
the register block's copy engine once the channel has no sample in the queue
and no drain in progress, and before its drain starts. If you write ENABLE
back to 1 before that copy, the commit stays pending. Samples are still
discarded until DRAIN and RESTART read 0, and a commit pending across the
whole sequence is copied at the latest at the clear.

Egress
------

The egress takes one entry per cycle from the demapper. Every pass retires
there with ``retire`` = 1 and its channel in ``beat.tdest``. An entry with
``beat_valid`` = 1 is written into the egress FIFO (``EGRESS_DEPTH`` entries
of 63 bits in a two-port RAM) and leaves on the output stream in entry order.
Behind the RAM, a two-entry output register feeds the port, so the beat on the
port is always held in a flop and a ready sink receives one beat per cycle.
The earliest and the latest cycle in which a beat is valid on the port are
given in the output chapter (Output latency).

Unit ports
----------

The stream and AXI4-Lite ports carry the top-level names of the
Jayapura-DEMOD interface. The units share ``clk`` and the synchronized ``rst_n``
from ``jd_reset_sync`` (ports ``clk``, ``rst_n`` and ``rst_sync_n``). The
ports between the units are listed below, with the types of ``rtl/jd_pkg.sv``.
A vector with one bit per channel is written as [64].

.. list-table:: jd_ingress
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Type and meaning
   * - ``ctx_ingress_ready``
     - in
     - the register block's initialization sweep done
       (``regs_ingress_ready``, ANDed at the top with a context share that is
       tied to 1), TREADY stays low until it is set
   * - ``regs_ingress_enable``, ``_loop_hold``, ``_commit_pending``,
       ``_restart_busy``, ``_drain_busy``
     - in
     - [64], CTRL bits
   * - ``ingress_regs_config_read``
     - out
     - ``config_read_t`` {``valid``, ``channel``, ``copy``}, in the selection
       cycle, not registered
   * - ``regs_ingress_config``
     - in
     - ``chan_config_t``, the word read in the previous cycle
   * - ``ingress_regs_busy``
     - out
     - [64], channel has a queued sample or a drain in progress, not
       registered
   * - ``ingress_regs_drain_done_valid``, ``_channel``
     - out
     - clear DRAIN of the channel
   * - ``ingress_regs_sample_accepted``, ``ingress_regs_sample_discarded``
     - out
     - one pulse per looked-up sample
   * - ``frame_ingress_commit_request``
     - in
     - ``commit_request_t``
   * - ``egress_ingress_retire_valid``, ``_channel``
     - in
     - one pass retired
   * - ``egress_ingress_credit_return``
     - in
     - 2 bits, credits returned (0 to 2)
   * - ``ingress_agc_pass``
     - out
     - ``issue_pass_t``, registered
   * - ``ingress_ctx_clear``
     - out
     - ``channel_clear_t``, registered

.. list-table:: jd_egress
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Type and meaning
   * - ``demapper_egress_entry``
     - in
     - ``egress_entry_t``, one per pass
   * - ``egress_ingress_retire_valid``, ``_channel``
     - out
     - the entry registered at the egress input
   * - ``egress_ingress_credit_return``
     - out
     - 2 bits, registered
   * - ``egress_regs_retire_valid``, ``_channel``, ``_phase_lock``
     - out
     - a retiring entry with a beat and the beat's phase lock
   * - ``egress_regs_beat_sent``
     - out
     - one pulse per output handshake, registered

.. list-table:: jd_regs
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Type and meaning
   * - ``ctx_regs_ready``
     - in
     - tied to 1 at the top, the AXI4-Lite ready signals stay low until it
       is set
   * - ``regs_ingress_ready``
     - out
     - initialization sweep done
   * - ``agc_regs_status``, ``timing_regs_status``, ``phase_regs_status``,
       ``frame_regs_status``, ``snr_regs_status``, ``output_regs_status``
     - in
     - the status structs of the package
   * - ``ingress_ctx_clear``
     - in
     - clears RESTART and the status mirror, copies a pending commit
   * - other ``regs_ingress_*``, ``ingress_regs_*`` and ``egress_regs_*``
     - 
     - counterparts of the ports above
