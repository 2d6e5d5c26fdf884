Status RAM
==========

The status block (``jd_regs_status``) keeps the status mirror, the counters and
the S-curve sums of each channel in one row of type ``jd_pkg::status_row_t``.
The rows are held in register-file RAM in two copies. Copy A is read and
written by the status update, and copy B receives the same writes in the same
cycle and is read only by the host. The register block (``jd_regs``)
instantiates the status block, runs its initialization sweep and sets the EVENT
flags from the events that the block hands out.

The pipeline units report per pass, at different stages. The status block
delays each report by a constant so that all reports of one pass arrive
together in the cycle in which the pass retires at the egress. It then makes
one update for the pass, which reads the channel's row from copy A, applies all
the reports and writes the new row to both copies two cycles later. Passes of
one channel issue at least four cycles apart and all retire 61 cycles after
their issue, so an update never reads a row that an earlier update has yet to
write, and no forwarding is needed.

In this chapter, I is the issue cycle of a pass as defined in the ingress
chapter, and u is the cycle in which its update reads copy A.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``init_valid``, ``init_channel``
     - in
     - sweep write of a zero row to both copies in this cycle
   * - ``agc_regs_status`` to ``derotator_regs_status``
     - in
     - unit reports, see the alignment table
   * - ``egress_regs_retire_valid``, ``egress_regs_retire_channel``,
       ``egress_regs_retire_phase_lock``
     - in
     - retirement of a pass, valid for a pass with a beat
   * - ``ingress_ctx_clear``
     - in
     - channel clear, sets the channel's mirror-clear bit
   * - ``scurve_clear_valid``, ``scurve_clear_channel``
     - in
     - LOOP_HOLD written from 0 to 1 in this cycle, sets the S-curve-clear bit
   * - ``host_read_valid``, ``host_read_channel``
     - in
     - read of copy B in cycle t
   * - ``status_host_read_data``
     - out
     - row read in t, in cycle t+1, pending clears applied
   * - ``status_events_valid``, ``status_events_channel``
     - out
     - update written in this cycle, and its channel
   * - ``status_events_raised``
     - out
     - event bits raised by the update, zero while ``status_events_valid`` is 0

The parameter ``CHANNELS`` (64) sets the RAM depth and the number of clear bits.

Report alignment
----------------

Each report is presented by its unit at a fixed number of cycles after the
issue of the pass it belongs to. The table gives the cycle of each report, as
read from the RTL, and the delay that the status block adds to bring it to
I+61.

.. list-table::
   :header-rows: 1
   :widths: 32 24 10 8 26

   * - Report
     - Unit port
     - Cycle
     - Delay
     - Bits delayed
   * - ``agc_regs_status``
     - ``agc_regs_status_s6``
     - I+6
     - 55
     - gain (16)
   * - ``timing_regs_status``
     - ``timing_regs_status_s12``
     - I+18
     - 43
     - valid, strobe (2)
   * - ``derotator_regs_status``
     - ``derotator_registers_status_s10``
     - I+28
     - 33
     - coefficient, clamp (27)
   * - ``phase_regs_status``
     - ``detector_registers_status_s4``
     - I+32
     - 29
     - LOOP_HOLD, error, frequency (39)
   * - ``frame_regs_status``
     - ``frame_regs_status_s14``
     - I+32
     - 29
     - lock, rotation, acquired, lost, slip, correction (8)
   * - ``frame_regs_class_event``
     - ``frame_regs_class_event_s14``
     - I+32
     - 29
     - valid, change, ambiguous, constellation (5)
   * - ``phase_regs_lock``
     - ``detector_registers_lock_s5``
     - I+33
     - 28
     - lost (1)
   * - ``snr_regs_status``
     - ``snr_regs_status_s24``
     - I+42
     - 19
     - noise, LLR scale (31)
   * - ``output_regs_status``
     - ``hold_regs_status_s26``
     - I+44
     - 17
     - valid, constellation, hold filled (4)
   * - egress retirement
     - ``egress_regs_retire_*``
     - I+61
     - 0
     - none

The same cycles were measured in simulation on top-level runs, with the probe
``dv/unit/regs_status/report_offsets.sv`` bound into the top. For each report
kind, the probe keeps the issue cycles of each channel and prints the offsets
that all reports of the kind have to an issue of its channel. The file list
``dv/unit/regs_status/offsets_files.f`` adds the probe to the top-level list,
and the offsets appear at the end of the case's simulation log::

   make build/top/top_mix/result TOP_FILES=dv/unit/regs_status/offsets_files.f JOBS=1

The mixed-rate case (``top_mix``) and the isolation case with 63 reconfigured
channels and their drains (``top_isolation_shared``) both gave the cycles of
the table for the gain, timing, phase, frame, SNR, hold buffer and retirement
reports, each over 20,000 reports or more. The derotator report has not been
measured yet. Its cycle is the derotator's Y10, ten cycles after the symbol
section takes the pass at I+18, and the probe prints it with the others.
Verdicts and lock events are rare, so several offsets fitted them. Over ``top_mix`` and ``top_blind_cycle`` (210
verdicts and 16 lock events), the offsets left are I+32 and I+112 for verdicts
and I+33 and I+113 for lock events, and only the cycle of the table lies before
the retirement. Once ``jd_regs`` instantiates the block, the checker below
tests the whole alignment on every top-level run.

The retirement's phase lock is that of the beat leaving the hold buffer, which
the hold buffer reads at I+46. It reaches the status block only with the
retirement, so I+61 is the earliest cycle at which all reports of a pass are
known.

Only the fields that the update uses are delayed. Where a unit guarantees that
a report comes with another, the flag of one stands for both. The timing strobe
at I+18 marks the symbol passes, which are the passes with a derotator, phase,
frame and SNR report, and the gain is taken on each pass with a timing report.
The frequency is delayed at the 28 bits of the phase loop's integrator and
sign-extended again, and the noise at its 15 bits. The delay lines hold 4,050
flops in all, counted from the widths above.

The update takes its channel from ``egress_regs_retire_channel``, which the
egress drives with the channel of each retiring pass, with or without a beat. A
pass has an update when any of its aligned reports is valid. All passes have
one, because a sample pass always has a gain report and a drain pass a hold
buffer report.

Update pipeline
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Action
   * - u = I+61
     - Reports aligned. Copy A is read at the retiring channel. The channel's
       mirror-clear and S-curve-clear bits are sampled.
   * - u+1
     - Copy A's row arrives. The fields of each sampled clear bit are taken as
       zero, the reports are applied and the events are formed.
   * - u+2 = I+63
     - Copies A and B are written with the same row at the same address.
       ``status_events_valid``, ``status_events_channel`` and
       ``status_events_raised`` are presented. Clear bits are released.

Copy A is read only by updates, and the next update of the same channel reads
at u+4 or later, after the write at u+2 has landed. A sweep write and an update
write never fall into the same cycle, because no pass is in flight during the
sweep.

Update rules
------------

An update starts from the stored row with the pending clears applied and
changes these fields.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - New value
   * - ``symbol_count``
     - plus 1 on a symbol pass (timing strobe), wraps at 32 bits
   * - ``slips``
     - plus 1 on a frame report with slip, stops at 0xFFFF
   * - ``corrections``
     - plus 1 on a frame report with correction, stops at 0xFFFF
   * - ``lock_losses``
     - plus 1 on a frame report with lock lost, stops at 0xFFFF
   * - ``class_changes``
     - plus 1 on a verdict with change, stops at 0xFFFF
   * - ``ambiguous_frames``
     - plus 1 on an ambiguous verdict, stops at 0xFFFF
   * - ``scurve_sum``
     - plus the signed phase error of a phase report whose pass had LOOP_HOLD
       set, wraps at 32 bits
   * - ``scurve_count``
     - plus 1 with each error added to ``scurve_sum``, wraps at 32 bits
   * - ``gain``
     - gain report
   * - ``freq``, ``frame_lock``, ``rotation``, ``noise``, ``llr_scale``,
       ``iq_coeff``
     - derotator, phase, frame and SNR reports of a symbol pass
   * - ``winner_found``
     - set by a verdict that is not ambiguous, kept otherwise
   * - ``class_constellation``
     - constellation of a verdict
   * - ``constellation``, ``hold_filled``
     - hold buffer report
   * - ``phase_lock``
     - phase lock of a retired beat

Fields without a report in the pass keep their stored value. The events of an
update are raised from its reports alone.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Event bit
     - Raised by
   * - 0, frame lock acquired
     - frame report with lock acquired
   * - 1, frame lock lost
     - frame report with lock lost
   * - 2, phase lock lost
     - lock event with lost
   * - 3, slip
     - frame report with slip
   * - 4, constellation change
     - verdict with change
   * - 5, classifier ambiguity
     - ambiguous verdict
   * - 6, false-lock correction
     - frame report with correction
   * - 7, I/Q coefficient clamp
     - derotator report with clamp

Pending clears
--------------

A channel clear and a write of LOOP_HOLD from 0 to 1 do not write the RAM. Each
sets a bit of the channel at the end of its cycle, the mirror-clear bit and the
S-curve-clear bit. The mirror fields are ``frame_lock``, ``phase_lock``,
``constellation``, ``rotation``, ``hold_filled``, ``winner_found``,
``class_constellation``, ``noise``, ``llr_scale``, ``freq``, ``gain`` and
``iq_coeff``. The S-curve fields are ``scurve_sum`` and ``scurve_count``. The other counters are
cleared only by the sweep after reset.

While a bit is set, the fields it covers read zero to the host and are taken as
zero by the next update of the channel. An update that sees a bit set at its
read in u releases it at the end of u+2, unless the bit was set again in u, u+1
or u+2. A set in u+2 therefore wins over the release, and a set in u or u+1
keeps the bit for the following update, which takes the fields as zero again.

The clear thus falls between two updates. An update that reads in the clear's
cycle or earlier counts as before the clear, and its write is hidden by the bit
until the next update. An update that reads after the clear's cycle starts from
zero fields and applies its own reports. For the S-curve this means that a
phase report whose update reads in the cycle of the LOOP_HOLD write or earlier
is dropped from the new sums.

Host reads
----------

A read of copy B presented in cycle t returns its row in cycle t+1. The row
holds all writes up to and including cycle t-1. A write in cycle t itself is
not seen, because the register file returns the old word when the same address
is written in the read's cycle. The clear bits that mask the row are those of
cycle t, carried with the read. A host read in an update's write cycle u+2
therefore returns the row before the update, with the clears that the update is
about to release still applied. A read in u+3 or later returns the updated row.

Updates and the output stream
-----------------------------

A pass with a beat writes its update at I+63. When the egress FIFO is empty and
the sink is ready, the beat is valid on the symbol output from I+64 and is
taken in that cycle, so the update's write cycle is the cycle before the beat's
handshake. In the ``top_mix`` run above, all 108,862 beats left three cycles
after their retirement. A beat that waits in the FIFO leaves later, while its
update stays at I+63. A copy B read in the cycle of a beat's handshake or later
therefore always returns the update of the pass that retired the beat. To aim a
host access at an update from the ports, take the handshake cycle of the beat
as u+3 and the write cycle as u+2. How an AXI4-Lite read maps onto a copy B
read is given in the register block chapter.

Passes for which the hold buffer releases no symbol, such as passes without a
strobe, have no beat, and their updates are written at I+63 all the same.

Initialization sweep
--------------------

The RAMs have no reset. After reset, ``jd_regs`` presents ``init_valid`` with
channels 0 to 63, one per cycle, and each writes a zero row to both copies. The
ports are closed during the sweep, so no report, clear or host read arrives.
The clear bits and the pipeline flags are reset by ``rst_n``.

Row layout
----------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Field
     - Bits
     - Register
   * - ``corrections``
     - 292:277
     - CORRECTION_COUNT[15:0]
   * - ``symbol_count``
     - 276:245
     - SYMBOL_COUNT
   * - ``slips``
     - 244:229
     - LOCK_COUNT[15:0]
   * - ``lock_losses``
     - 228:213
     - LOCK_COUNT[31:16]
   * - ``class_changes``
     - 212:197
     - CLASS_COUNT[15:0]
   * - ``ambiguous_frames``
     - 196:181
     - CLASS_COUNT[31:16]
   * - ``scurve_sum``
     - 180:149
     - SCURVE_SUM
   * - ``scurve_count``
     - 148:117
     - SCURVE_COUNT
   * - ``frame_lock``
     - 116
     - STATUS[1]
   * - ``phase_lock``
     - 115
     - STATUS[2]
   * - ``constellation``
     - 114:113
     - STATUS[4:3]
   * - ``rotation``
     - 112:110
     - STATUS[7:5]
   * - ``hold_filled``
     - 109
     - STATUS[11]
   * - ``winner_found``
     - 108
     - STATUS[14]
   * - ``class_constellation``
     - 107:106
     - STATUS[13:12]
   * - ``noise``
     - 105:90
     - SNR[15:0]
   * - ``llr_scale``
     - 89:74
     - SNR[31:16]
   * - ``freq``
     - 73:42
     - FREQ
   * - ``gain``
     - 41:26
     - GAIN[15:0]
   * - ``iq_coeff``
     - 25:0
     - IQ_COEFF, imaginary part in 25:13, real part in 12:0

Each copy is one ``jd_ram_1r1w`` of 64 rows of 293 bits, which the wrapper
tiles into five 64 by 64 register-file macros. Whole rows are written, so the
write mask is not used. The only per-channel flops of the block are the 64
mirror-clear and 64 S-curve-clear bits.

The correction count and the coefficient are kept in the row because each
changes only with a report of its pass and is read by the host like the other
status words, so the update and the host read already serve them. The count
needs a fifth macro in each copy, ten status macros in all instead of eight,
and the coefficient fits into the same fifth macro, which leaves 27 bits of
each row unused. Held in flops instead, the 64 counts would add 1,024
per-channel flops and the 64 coefficients 1,664, each with two 64-way
multiplexers (one for the update, one for host reads), which the limit of
8,192 per-channel flops has no room for.

Checks
------

The bound checker ``jd_regs_status_checker`` asserts that

* a valid report aligned at I+61 names the retiring channel,
* the reports that a pass always carries together arrive together (gain and
  timing, timing strobe with derotator, phase, frame and SNR, verdict with
  frame, lock
  event with phase, SNR with hold buffer, beat with hold buffer), and a hold
  buffer report without a symbol has no timing report,
* the phase report's frequency is sign-extended from 28 bits and the noise has
  its top bit clear,
* no update reads a channel that another update read in the three cycles
  before,
* no update, report, clear or host read arrives during the sweep, and each
  update writes its row.

The unit test ``dv/unit/regs_status`` drives the reports at the cycles of the
alignment table and checks the events of each update and each host read against
its own model of the rules above, each host read over the whole row with the
coefficient. It runs 64 channels in consecutive cycles, four channels at the
four-cycle spacing with every event (the correction and the coefficient clamp
included), rows preloaded one step below saturation and wrap, random traffic
with drain passes, clears in the cycles around an update and host reads in
the write cycle of their row,
and a reset in traffic followed by a new sweep. Run it with
``make build/test/unit/regs_status/1/result``.
