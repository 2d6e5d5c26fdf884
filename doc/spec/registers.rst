Register block
==============

The register block (``jd_regs``) serves the AXI4-Lite slave, holds the
channel controls, events and global counters in flops, and keeps every
channel's configuration and status in register-file RAMs. It is built from
four modules:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``jd_regs``
     - CTRL, EVENT, EVENT_MASK and interrupt flops, global registers and
       counters, address decode, read multiplexer, initialization sweep
   * - ``jd_regs_axil``
     - AXI4-Lite handshakes, one write and one read in progress
   * - ``jd_regs_config``
     - shadow and active configuration RAMs, configuration read at issue,
       the three configuration copies
   * - ``jd_regs_status``
     - status RAM in two copies and the status update, described in the
       status chapter

Cycle numbers in this chapter follow the Jayapura-DEMOD interface. A
write is *performed* in the cycle before its write cycle, and a read is
performed in its read cycle.

RAMs
----

Both configuration RAMs are ``jd_ram_1r1w`` instances of 64 rows of
``chan_config_t`` (76 bits), so each is placed in two 64x64 register-file
macros, and their width follows the type. A host CFG write is turned into the
fields of its register by ``field_row``, and its byte strobes into a write
mask of the same fields, so the reserved bits of a register have no place in
the row. ``field_word`` turns the fields of a register back into its image
for a host CFG read, with the reserved bits zero. The ingress takes the row as
it is.

A read presented in cycle t returns its row in cycle t+1, and a read of a row
that is written in cycle t returns the row as it was before the write. The
RAMs have no reset, so the sweep below writes every row before any port
opens.

Ports and their users
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Users
   * - shadow write
     - the sweep, and host CFG writes after the sweep
   * - shadow read
     - in this priority: copy at issue, copy at a channel clear, copy of a
       disabled channel, host CFG read
   * - active write
     - the sweep, and every copy in the cycle after its copy cycle
   * - active read
     - configuration read at issue without the copy flag

A host CFG write is one masked write of the shadow row, without a read. The
mask has the bits of the written register's image whose byte strobe is set,
less the bits that the register does not define. Host CFG writes never wait.

The ingress presents ``ingress_regs_config_read`` {valid, channel, copy} in
the selection cycle t of every pass and takes ``regs_ingress_config`` in t+1,
the pass's issue cycle. Without the copy flag, t reads the active row. With
it, t reads the shadow row, the pass takes the shadow word, and the active row
is written with it in t+1. The channel's next issue is at least four cycles
later, so it reads the new active row.

Copies
------

Every copy reads the shadow in its copy cycle and writes the active row in
the next cycle. ``jd_regs`` clears the channel's COMMIT at the edge that ends
the copy cycle, unless a COMMIT write is performed in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Copy
     - Copy cycle
   * - at issue
     - the selection cycle of a copy-flagged queue entry
   * - at a clear
     - the cycle of ``ingress_ctx_clear`` when COMMIT of that channel is set
   * - engine
     - a cycle with neither of the above in which some channel has COMMIT
       set, ENABLE clear and ``ingress_regs_busy`` clear, for the lowest such
       channel

The ingress never selects a copy-flagged entry in a cycle in which it sends a
channel clear, so the copy at a clear always gets the port. It also holds
``ingress_regs_busy`` for a channel with a queued sample or a drain in
progress, and it does not start a drain of a channel whose engine copy is
pending. No engine copy therefore lands between two passes of a drain or
before a queued sample of the channel.

A host CFG read is performed in the first cycle, from the cycle after its AR
handshake, in which no copy takes the shadow read port. Each copy clears a set
COMMIT bit, which bounds the delay as the interface states.

Sweep
-----

``jd_regs`` starts the sweep when the internal reset ends. In cycle k (0 to
63) it writes row k of both configuration RAMs with ``CONFIG_RESET`` and
presents ``init_valid`` with channel k to ``jd_regs_status``, which writes
zero rows to both status copies. At the edge that ends cycle 63 it sets
``regs_ingress_ready`` and opens the AXI4-Lite ports, which therefore accept
transfers from cycle 64. The top ANDs ``regs_ingress_ready`` into the
ingress's ready input, and the ingress registers TREADY, so samples are
accepted from cycle 65. An asynchronous reset during the sweep returns the
sweep counter to channel 0.

Address decode
--------------

Address bits [13:12] select the block: 0 the global registers, 1 the channel
registers (channel in bits [11:6], offset in bits [5:2]) and 2 the coefficient
registers. Block 3 and every word of block 2 from 0x2100 on are unmapped.
The low bits of a coefficient address look like an offset of channel 0, so
only an address of block 1 reaches the CTRL, EVENT and EVENT_MASK flops and
the CFG RAM. A write into the coefficient block is answered OKAY and changes
nothing.

Host reads
----------

A read of a flop register (the global registers other than CORRECTION_COUNT,
CTRL, EVENT, EVENT_MASK) is performed in the cycle after the AR handshake. The
flop word is registered in that cycle. A status word is read from copy B of
the status RAM in the same cycle, with ``host_read_valid``, and a CFG word
from the shadow RAM in the cycle the port grants it. CORRECTION_COUNT at
global offset 0x100 + 4 × c is a status word of channel c (address bits
[7:2]). It is read from copy B like the channel status registers and returns
the row's ``corrections`` field in bits 15:0, with bits 31:16 zero. IQ_COEFF
at 0x2000 + 4 × c is a status word of channel c in the same way (address bits
[13:12] equal to 2, bits [11:8] zero, channel in bits [7:2]), and returns the
row's ``iq_coeff`` with each part sign-extended to its half of the word. In the
next cycle the word is selected from the registered flop word, the status row
or the configuration field, and it is registered into RDATA, so RVALID rises
two cycles after the read cycle.
STATUS combines the CTRL flops of the read cycle (bits 0 and 8 to 10) with
the status row. A new AR handshake is accepted once the response has been
taken.

Flops per channel
-----------------

The per-channel state that is left in flops is read or changed for every
channel in one cycle, which a RAM with one read port cannot serve:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Array
     - Bits
     - Reason
   * - CTRL ENABLE, LOOP_HOLD, COMMIT, RESTART, DRAIN
     - 320
     - read by the ingress for the channel of every looked-up sample and
       searched for the drain, the clear and the engine copy in the same
       cycle
   * - EVENT
     - 512
     - raised by an update and cleared by a W1C write in the same cycle,
       for any two channels
   * - EVENT_MASK
     - 512
     - ANDed with EVENT of every channel in every cycle for the interrupt
   * - interrupt flags
     - 64
     - IRQ_CHANNEL_LO and IRQ_CHANNEL_HI, one bit per channel
   * - pending clears in ``jd_regs_status``
     - 128
     - mirror clear and S-curve clear, set by a clear or a LOOP_HOLD write
       without a RAM write

The block holds 1,536 bits of per-channel flops in all, eight EVENT and eight
EVENT_MASK bits per channel among them. Every one of these fields is also
narrower than 16 bits, the width below which the RAM wrapper keeps a word in
flops anyway. The false-lock correction count is kept in the status row
rather than in flops, for the reasons given in the status chapter.

Unit ports
----------

The AXI4-Lite ports carry the top-level names of the interface. The ports
toward the ingress and the units are these, with the types of
``rtl/jd_pkg.sv`` (a vector with one bit per channel is written as [64]):

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Type and meaning
   * - ``ctx_regs_ready``
     - in
     - context store ready, the AXI4-Lite ports stay closed until it is set
   * - ``regs_ingress_ready``
     - out
     - sweep done
   * - ``regs_ingress_enable``, ``_loop_hold``, ``_commit_pending``,
       ``_restart_busy``, ``_drain_busy``
     - out
     - [64], CTRL bits
   * - ``ingress_regs_config_read``
     - in
     - ``config_read_t``, configuration read in the selection cycle t
   * - ``regs_ingress_config``
     - out
     - ``chan_config_t``, the word read in t, valid in t+1
   * - ``ingress_regs_busy``
     - in
     - [64], the channel has a queued sample or a drain in progress
   * - ``ingress_regs_drain_done_valid``, ``_channel``
     - in
     - clear DRAIN of the channel
   * - ``ingress_regs_sample_accepted``, ``ingress_regs_sample_discarded``
     - in
     - one pulse per looked-up sample
   * - ``ingress_ctx_clear``
     - in
     - ``channel_clear_t``, clears RESTART, sets the mirror clear, copies a
       pending commit
   * - ``agc_regs_status``, ``timing_regs_status``, ``phase_regs_status``,
       ``frame_regs_status``, ``snr_regs_status``, ``output_regs_status``,
       ``frame_regs_class_event``, ``phase_regs_lock``
     - in
     - the status structs of the package, passed to ``jd_regs_status``
   * - ``derotator_regs_status``
     - in
     - ``derotator_status_t``, coefficient and clamp event of every symbol
       pass, passed to ``jd_regs_status``
   * - ``egress_regs_retire_valid``, ``_channel``, ``_phase_lock``
     - in
     - a retiring entry with a beat, passed to ``jd_regs_status``
   * - ``egress_regs_beat_sent``
     - in
     - one pulse per output handshake

Checks
------

``jd_regs_checker`` and ``jd_regs_config_checker`` are bound to the two
modules:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Assertion
     - Rule
   * - ``sweep_in_order``, ``sweep_ends``, ``sweep_once``
     - the sweep writes channels 0 to 63 in consecutive cycles, once
   * - ``ports_closed_in_sweep``
     - no AXI4-Lite ready before the sweep is done
   * - ``no_config_read_in_sweep``, ``no_issue_read_in_sweep``
     - no configuration read before the sweep is done
   * - ``copy_when_pending``, ``issue_copy_pending``
     - a copy is made only for a channel with COMMIT set
   * - ``commit_cleared_by_copy``, ``commit_kept_by_request``,
       ``commit_cleared_only_by_copy``
     - COMMIT clears at the edge that ends the copy cycle and at no other
       edge, and a COMMIT write at that edge wins
   * - ``shadow_read_one_user``, ``shadow_write_one_user``,
       ``active_write_one_user``
     - one user per RAM port and cycle
   * - ``active_read_not_written``
     - the active row read at issue is not written in the same cycle
   * - ``no_issue_copy_in_clear``
     - no copy-flagged configuration read in a cycle with a channel clear
   * - ``engine_copy_idle``, ``engine_copy_lowest``
     - the engine copies the lowest channel with COMMIT set, ENABLE clear
       and no queued sample or drain
   * - ``copy_onehot_matches``
     - the one-hot copy vector that clears COMMIT names the copied channel
   * - ``active_written_after_copy``
     - the active row of the copied channel is written in the cycle after
       the copy cycle
   * - ``host_read_served``
     - a waiting CFG read is performed in the first cycle without a copy
   * - ``events_kept``
     - every raised event bit is set after the update's write cycle,
       whatever the host clears in that cycle
   * - ``correction_read_from_status``,
       ``coefficient_read_from_status``
     - CORRECTION_COUNT and IQ_COEFF are read from the status row, the upper
       half of CORRECTION_COUNT zero and each half of IQ_COEFF sign-extended
