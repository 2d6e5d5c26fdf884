Context store
=============

Every channel's loop state lives in the context store, and the pipeline units
reach it through three kinds of storage. A context bank (``jd_ctx_bank``)
holds the fields that one unit reads and writes back on every pass. An error
queue (``jd_ctx_queue``) carries per-symbol loop errors from a downstream
producer back to the upstream loop update. A pending slot (``jd_ctx_slot``)
carries a block-rate value, such as a new gain or a phase step, to the pass at
which the consumer applies it. All three keep their words in the two-port RAM
wrapper ``jd_ram_1r1w``, which places words of 16 bits or more in the PDK's
register-file macros and narrower words in flops. Only the pending flags and
words narrower than 16 bits stay in flops. Banks and queues keep no flag per
channel. They write a known word into the RAM after reset and after a channel
clear instead (see Reset and Channel clear).

The storage keeps no notion of a pass. It sees reads and writes addressed by
channel, and the rules below say exactly which value a read returns. Channel
numbers are ``jd_pkg::channel_t`` on every port, and only channels below
``NUM_CHANNELS`` may be presented. A read cycle is called t in this chapter,
and the cycle in which its data appear is t+1 (the data cycle).

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters (default)
   * - ``jd_ctx_bank``
     - ``WIDTH`` (64), ``NUM_CHANNELS`` (64), ``CLEAR_WORD`` (all zero)
   * - ``jd_ctx_queue``
     - ``WIDTH`` (``LOOP_ERROR_WIDTH``), ``NUM_CHANNELS`` (64), ``SLOTS``
       (``ERROR_SLOTS``), ``COUNT_WIDTH`` (``SYMBOL_COUNT_WIDTH``)
   * - ``jd_ctx_slot``
     - ``WIDTH`` (``GAIN_WIDTH``), ``NUM_CHANNELS`` (64), ``COUNT_WIDTH``
       (``SAMPLE_COUNT_WIDTH``)
   * - ``jd_ram_1r1w``, ``jd_ram_1rw``
     - ``WIDTH``, ``DEPTH``

Context bank
------------

One bank is instantiated per owning unit, with ``WIDTH`` set to the owner's
packed context struct. The owner reads the channel's word in its read stage
R, computes, and writes the new word back in a later stage. The bank returns
the newest word of the channel even when passes of that channel follow each
other closely, so the owner needs no forwarding of its own.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``owner_bank_read``
     - in
     - read request in cycle t
   * - ``owner_bank_read_channel``
     - in
     - channel of the read
   * - ``bank_owner_read_data[WIDTH-1:0]``
     - out
     - word of the channel in cycle t+1
   * - ``owner_bank_write``
     - in
     - write request
   * - ``owner_bank_write_channel``
     - in
     - channel of the write
   * - ``owner_bank_write_data[WIDTH-1:0]``
     - in
     - new word of the channel
   * - ``ingress_ctx_clear``
     - in
     - channel clear (``jd_pkg::channel_clear_t``)

Read semantics
~~~~~~~~~~~~~~

Take every write and every clear of the channel that was presented in cycles up
to and including the data cycle t+1, in cycle order. If the last of them is a
write, the read returns that write's data. If the last is a clear, or there is
none since reset, the read returns ``CLEAR_WORD``. A read presented while the
owner writes the same channel in the same cycle therefore sees that write, and
so does a read whose data cycle holds the write. Outside a data cycle the
output is not defined.

``CLEAR_WORD`` is the owner's default context, so the owner uses the returned
word as it is. The lock detector's bank clears to its ``DEFAULT_CONTEXT``, the
SNR bank to the word with the noise estimate at ``NOISE_DEFAULT`` and the
other fields zero, and every other bank to zero. The sweep after reset writes
every word before the first access, so the state of the arrays after power-up
never matters.

These rules hold while the ingress keeps to the rules given under Reset and
Channel clear. A write and a clear of one channel in one cycle are not
allowed, so their order within a cycle is not defined.

Owner write window
~~~~~~~~~~~~~~~~~~

Because the data cycle already includes the write of that cycle, a pass that
reads at stage R sees the write of an earlier pass of the same channel only if
that write is presented no later than the new pass's R+1. With passes of one
channel at least s cycles apart, the owner must therefore write at a stage no
later than R+1+s. At the scheduler's minimum spacing (``MIN_SPACING`` = 4)
this allows a write as late as R+5. An owner that must also handle passes in
consecutive cycles writes at R+2 at the latest. A write at R+1 is not allowed,
because the write of the data cycle reaches ``bank_owner_read_data``
combinationally, and a write computed from that data in the same cycle would
form a loop. Drive the write port from flops. The table gives an example of
two passes A and B of one channel at the minimum spacing with the write at R+5.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Pass A
     - Pass B
     - Bank
   * - t
     - read (R)
     -
     -
   * - t+1
     - data, compute
     -
     - returns the newest word
   * - t+4
     -
     - read (R)
     -
   * - t+5
     - write (R+5)
     - data
     - returns A's write in the same cycle

An owner need not write on every pass. A pass without a write leaves the word
unchanged, and the next pass reads the newest earlier write.

Merged banks
~~~~~~~~~~~~

Two parts of one unit's context share one bank when the unit reads both at the
same stage and writes both at the same stage. The word is then a packed struct
of ``jd_pkg`` with one field per part, and the bank has one clear word, one
write register and one set of forwarding paths. The bank has no write mask, so
the owner must write the whole word whenever it writes either part, putting
back the part that the pass did not change as it was read.

.. list-table::
   :header-rows: 1
   :widths: 28 20 20 32

   * - Parts
     - Read stages
     - Write stages
     - Storage
   * - frame sync track and pilot fields
     - Y8, Y8
     - Y13, Y13
     - one bank of ``frame_ctx_t`` (38 + 34 bits)
   * - derotator phase, frequency and corrector coefficient
     - s0, s0, s0
     - s4, s4, s4
     - one bank of ``derotator_ctx_t`` (24 + 28 + 26 bits)
   * - gain control gain and power
     - sample 0, Y13
     - sample 2, Y18
     - two banks
   * - timing NCO and Gardner detector
     - timing 0, timing 11
     - timing 5, timing 13
     - two banks
   * - SNR and hold buffer
     - Y17, Y24
     - Y22, Y26
     - two banks

The frame bank is written by every frame pass at Y13. A pass that neither adds
to the pilot sum nor resolves the rotation writes the pilot fields back as it
read them. This keeps the outputs bit-exact with two separate banks, because
the clear word of both parts is zero.

The other three pairs stay apart because their stages differ:

* The gain bank is read by every sample pass in the issue cycle (sample
  stage 0), while the power bank is read when the power measure of a symbol
  arrives at Y13, 31 cycles after its pass was issued. One bank would need
  two read ports and two write ports.
* The NCO bank is read by every sample pass at timing stage 0 and written at
  stage 5. The Gardner bank is read at stage 11, once the interpolant of the
  pass is known, and written at stage 13.
* The SNR bank is read at Y17 and written at Y22, and the hold buffer bank is
  read at Y24 and written at Y26.

These pairs keep two banks, because a merge would move one part's read or
write away from the stage at which the unit computes that part.

Structure
~~~~~~~~~

The word is stored in a ``jd_ram_1r1w`` of ``NUM_CHANNELS`` words. Every RAM
write goes through the bank's write register, so that the macro inputs are
driven from flops. In each cycle the register takes a sweep row after reset,
else the owner's write, else the waiting wipe, and presents it to the RAM in
the next cycle. The RAM returns the old word for an address written in the
cycle of the read. These forwarding paths cover what the RAM does not hold
yet, newest first:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Source
     - Compared in
     - Returns
   * - owner's write in the data cycle t+1
     - t+1
     - the write's data
   * - clear in the data cycle t+1
     - t+1
     - ``CLEAR_WORD``
   * - owner's write in cycle t
     - t
     - the write's data
   * - clear in cycle t, or the channel's wipe waiting in the wipe register
     - t
     - ``CLEAR_WORD``
   * - write register (owner's write of cycle t-1, a wipe or a sweep row)
     - t
     - the register's word
   * - RAM
     -
     - the stored word

The sources compared in cycle t are four 6-bit compares in parallel, and the
newest hit is registered for the data cycle. The data cycle adds two compares
and a 4:1 multiplexer between the RAM output and the owner. The clears of cycles
t and t+1 never decide a read in operation, because the ingress clears only a
channel without a pass in flight. They keep the rules above exact without
that assumption.

Error queue
-----------

The error queue delays per-symbol loop errors by a fixed number of symbols, so
a channel's loop behaves the same at any spacing. The consumer reads the queue
in the loop update of symbol n, and the producer writes the error of symbol n
once it has been computed.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``consumer_queue_read``
     - in
     - read in cycle t
   * - ``consumer_queue_channel``
     - in
     - channel of the read
   * - ``consumer_queue_count[COUNT_WIDTH-1:0]``
     - in
     - symbol count n of the reading pass
   * - ``queue_consumer_error[WIDTH-1:0]``
     - out
     - error of symbol n - ``SLOTS``, in cycle t+1
   * - ``producer_queue_write``
     - in
     - write
   * - ``producer_queue_channel``
     - in
     - channel of the write
   * - ``producer_queue_count[COUNT_WIDTH-1:0]``
     - in
     - symbol count n whose error is written
   * - ``producer_queue_error[WIDTH-1:0]``
     - in
     - error of symbol n
   * - ``ingress_ctx_clear``
     - in
     - channel clear

``SLOTS`` defaults to ``ERROR_SLOTS`` (4) and must be a power of two. Symbol n
uses slot n mod ``SLOTS``. A read in cycle t returns in cycle t+1 the last
error written to that slot of the channel in cycles up to t-1, or zero if the
slot was not written since reset or the channel's last clear. A write or a
clear presented in cycle t is not seen by a read in the same cycle. As in the
bank, no access may come during the sweep, and the producer must not write a
channel in its clear's cycle or while its wipe waits.

The consumer must read once per symbol in increasing symbol order, and the
producer must write the error of every symbol that was read, writing zero for a
symbol that has no error. The producer must write the error of symbol n no
earlier than the cycle of the read of symbol n and less than
``MIN_SPACING`` × ``SLOTS`` = 16 cycles after it. The read of symbol n + 4 then
returns that error, so the error of symbol n is applied in the loop update of
symbol n + D + 1 with D = ``LOOP_DELAY`` = 3. The read of symbol n + 4 is at
least 16 cycles after the read of symbol n, because consecutive symbol passes
of a channel are at least ``MIN_SPACING`` cycles apart. The first
``SLOTS`` symbols after a clear receive zero.

The errors of one channel are stored in one row of a ``jd_ram_1r1w`` of
``NUM_CHANNELS`` rows of ``SLOTS`` × ``WIDTH`` bits, addressed by channel.
Slot k occupies bits k·``WIDTH`` to (k+1)·``WIDTH`` - 1 of the row, so the
9-bit queue word of the phase loop for symbol n lies in bits 9·(n mod 4) to
9·(n mod 4) + 8.
Writes go through a write register, as in the bank. It holds the channel,
slot and error of a producer write, or marks a sweep row or a wipe, which
writes zero into the whole row. The RAM gets the error replicated into every
slot position with a write mask that selects the slot of its symbol, so the
other slots of the row are left as they are, or zero with the full mask. The
consumer reads the whole row in cycle t, and the slot n mod ``SLOTS`` of the
read, registered in cycle t, selects the error from the row in the data cycle.
In cycle t the read is also compared with the write register (same channel,
and same slot unless the register writes the whole row) and with the waiting
wipe. A hit returns the register's error, or zero for a wipe or a sweep row,
in place of the RAM's slot. So a write presented in cycle t is seen by reads
from cycle t+1 on, as the rules above require.

Pending slot
------------

A pending slot holds one block-rate value per channel until the consumer's
pass with the chosen count arrives. The producer writes the value together
with the count at which it applies, in the consumer's own units (samples before
the timing NCO, symbols after it). The lead between the producer's pass and
the apply count is chosen per slot by its producer, as a package constant that
covers the producer's latency at the four-cycle spacing.

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, asynchronous active-low reset
   * - ``producer_slot_write``
     - in
     - write
   * - ``producer_slot_channel``
     - in
     - channel of the write
   * - ``producer_slot_value[WIDTH-1:0]``
     - in
     - value to apply
   * - ``producer_slot_apply_count[COUNT_WIDTH-1:0]``
     - in
     - consumer count at which the value applies
   * - ``consumer_slot_read``
     - in
     - read in cycle t
   * - ``consumer_slot_channel``
     - in
     - channel of the read
   * - ``consumer_slot_count[COUNT_WIDTH-1:0]``
     - in
     - count of the reading pass
   * - ``slot_consumer_due``
     - out
     - value applies to this pass, in cycle t+1
   * - ``slot_consumer_value[WIDTH-1:0]``
     - out
     - the value when due, zero otherwise
   * - ``ingress_ctx_clear``
     - in
     - channel clear

A write makes the channel's slot pending with the new value and apply count,
replacing any value still pending. A read in cycle t sees the writes and
clears presented in cycles up to and including t, the clear winning within a
cycle. It reports due in cycle t+1 if the slot is pending and the read's count
equals the apply count, and then the slot is no longer pending from cycle t+2
on. A write presented in the data cycle t+1 is not consumed by that read and
stays pending. A second read of the channel in cycle t+1 already sees the slot
consumed.

The consumer's count must advance by at most one between two reads of a
channel, so every count value is visited and a pending value is never skipped.
The producer must write before the consumer has read the apply count, in the
cycle of that read at the latest. A value whose apply count was already passed
would otherwise wait a whole count period. The apply count must lie between 1
and 2\ :sup:`COUNT_WIDTH-1` counts ahead of the last count read.

The value and apply count are stored in a ``jd_ram_1r1w`` of ``NUM_CHANNELS``
words, and the pending flags are flops. The write of cycle t is forwarded to
the read of cycle t past the RAM.

Channel clear
-------------

The ingress sends ``ingress_ctx_clear`` for a channel once no pass of that
channel is in flight. A pending slot clears its pending flag in the cycle the
clear is presented. A bank writes ``CLEAR_WORD`` into the channel's row, and a
queue writes zero into every slot of the row. The derotator's update store is
not cleared and keeps its words. A store word is used only by a due update,
which the clear empties, and the derotator checker requires that the word a
due update reads was written after the channel's last clear.

Wipe
~~~~

The clear loads the bank's or queue's wipe register, which holds one channel.
The wipe goes into the write register in the first cycle, from the clear's
cycle on, in which the owner (the producer, for a queue) presents no write, and
the RAM takes it one cycle later. Until then a read of the channel is
forwarded the clear word (zero in a queue). With the clear in cycle k and the
first cycle without an owner write in cycle k + w, the wipe is written into the
RAM in cycle k + w + 1, so the latency from clear to landing is w + 1 cycles.
It is 1 cycle when the clear's own cycle has no owner write.

The store relies on these rules of the ingress, which the checkers assert:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``clear_after_wipe``
     - no clear while a wipe waits
   * - ``write_not_wiped_channel``
     - no owner write of the channel in the clear's cycle or while its wipe
       waits
   * - ``wipe_lands_in_time``
     - the wipe is written into the RAM less than ``CLEAR_SPAN`` (48) cycles
       after its clear

The ingress presents a clear only in a cycle that issues no pass. Every owner
writes a pass's word at a fixed offset d after the pass's issue cycle, and no
offset exceeds ``CONTEXT_WRITE_LATEST`` (45). So cycle k + d has no owner
write at that bank or queue, w is at most d, and the wipe lands by cycle
k + d + 1, at the latest k + 46. The ingress spaces clears by more than
``CLEAR_SPAN`` cycles, so every wipe has landed when the next clear comes. A
pass of the restarted channel may be issued while the wipe waits. Its reads
are forwarded the clear word, and its writes come after the wipe, because its
issue cycle is after k.

The table gives the latest context writes after a pass's issue cycle, which
set ``CONTEXT_WRITE_LATEST``. Every write also comes before the pass reaches
the egress at Y42, 60 cycles after issue, so the clear comes after the last
write of the channel's passes.

.. list-table::
   :header-rows: 1

   * - Write
     - Stage
     - Cycles after issue
   * - Hold buffer data RAM
     - Y27
     - 45
   * - Derotator update store, from the frequency handoff
     - Y27
     - 45
   * - Hold buffer bank
     - Y26
     - 44
   * - SNR bank
     - Y22
     - 40
   * - Gain slot and power bank, from the gain control power side
     - Y18
     - 36
   * - Lock detector bank
     - Y15
     - 33

If you add a unit that writes context later than ``CONTEXT_WRITE_LATEST``
cycles after issue, or at more than one offset into one bank or queue, a wipe
can find no free cycle in time. Raise ``CONTEXT_WRITE_LATEST`` with it. The
bank and the queue refuse to elaborate unless ``CONTEXT_WRITE_LATEST`` + 1 is
below ``CLEAR_SPAN``.

Reset
-----

``rst_n`` clears the pending flags, the wipe registers and every pipeline
control flop. The RAM arrays and the data flops are not reset. After reset is
released, every bank and queue sweeps its clear word (zero in a queue) into
rows 0 to ``NUM_CHANNELS`` - 1 through its write register, one row per cycle.
With the first cycle after reset counted as cycle 0, row i enters the write
register in cycle i and the RAM in cycle i + 1. A wipe that was waiting at
reset is dropped, because the sweep covers it.

No read, write or clear may be presented to a bank or queue in cycles 0 to
``NUM_CHANNELS`` - 1 (0 to 63). From cycle ``NUM_CHANNELS`` on, a read
returns the clear word until the channel is written. A read of the last row in
cycle ``NUM_CHANNELS`` is forwarded from the write register. At the top level
the register block's own initialization keeps the input closed for the same
64 cycles, TREADY follows one cycle later and ENABLE is 0 after reset, so no
pass reaches a bank or queue during the sweep. Only the checkers'
``no_access_in_sweep`` assertion checks this.

A pending slot has no sweep. Its first read after reset returns not due, even
in the first cycle after reset is released.

RAM wrappers
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``jd_ram_1r1w`` port
     - Meaning
   * - ``read_enable``, ``read_address``
     - read in cycle t, ``read_data`` valid in cycle t+1
   * - ``read_data[WIDTH-1:0]``
     - registered word, held until the next read
   * - ``write_enable``, ``write_address``, ``write_data``
     - write in cycle t
   * - ``write_mask[WIDTH-1:0]``
     - bits of the word that the write changes, the others keep their value

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``jd_ram_1rw`` port
     - Meaning
   * - ``enable``, ``write_enable``, ``address``
     - one access in cycle t, a read when ``write_enable`` is 0
   * - ``write_data[WIDTH-1:0]``
     - word of a write
   * - ``read_data[WIDTH-1:0]``
     - word of a read in cycle t+1, held until the next read

A ``jd_ram_1r1w`` read of an address that is written in the same cycle
returns the old word. Addresses must be below ``DEPTH``. Neither wrapper has a
reset, and the contents after power-up are unknown. A ``jd_ram_1r1w`` user
that always writes whole words ties ``write_mask`` to all ones.

A ``jd_ram_1r1w`` of a ``WIDTH`` below 16 bits is built from flops, whatever
its depth. A ``WIDTH`` of 16 bits or more is tiled from register-file macros.
A ``jd_ram_1rw`` array of ``WIDTH`` × ``DEPTH`` bits up to 4,096 bits is
built from flops and a larger one is tiled from SRAM macros. A tiling uses
one macro type of the PDK, as many columns as the width needs and as many
rows as the depth needs. The macro type is the one with the smallest total
footprint, counted with the 2 um placement halo around each macro. Rows are
selected by the upper address bits, and the read row is registered to select
the read data in cycle t+1. The write mask of a ``jd_ram_1r1w`` goes to the
macros' ``wmask_in`` column by column, and the padding bits of the last
column are never written.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro types
   * - ``jd_ram_1r1w``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
       (one read and one write port, per-bit write mask)
   * - ``jd_ram_1rw``
     - ``fakeram7_64x21``, ``_64x25``, ``_64x28``, ``_64x256``, ``_128x64``,
       ``_256x32``, ``_256x34``, ``_256x256``, ``_2048x39`` (one port)

The simulation models in ``dv/macros/`` define the macro timing that the
wrappers rely on. A register-file macro captures the read address on the
rising clock edge when ``ren_in`` is high and drives the word on
``rdata_out`` after that edge, holding it otherwise. It writes the bits set in
``wmask_in`` on the same edge, after the read, so a read of the written
address returns the old word. A one-port macro reads into ``rd_out`` on an
edge with ``ce_in`` high and ``we_in`` low, writes on an edge with both high,
and leaves ``rd_out`` unchanged on a write.

Storage and flops
-----------------

The table gives the storage of every bank, queue and slot of the design at 64
channels. The word of a queue is its row of four errors, and that of a slot
is its value and apply count. The flop count includes the write register,
the wipe register, the sweep counter, the forwarding registers, the pending
flags of a slot and the read control, and for a word in flops also the array
and its read register. ``make
ctx-storage`` measures the table. It elaborates each instance's configuration
in Yosys with the widths of ``jd_pkg``, maps the flop arrays to flops and
counts the flop cells and the macros (``proc; flatten; memory; opt; techmap;
stat``).

.. list-table::
   :header-rows: 1

   * - Storage
     - Word bits
     - Array bits
     - Macros
     - Flops
   * - Gain control, gain bank
     - 10
     - 640
     - none
     - 698
   * - Gain control, power bank
     - 33
     - 2,112
     - 1 × ``fakeregfile_64x64``
     - 94
   * - Gain control, gain slot
     - 12
     - 768
     - none
     - 870
   * - Timing recovery, NCO bank
     - 113
     - 7,232
     - 2 × ``fakeregfile_64x64``
     - 254
   * - Timing recovery, Gardner bank
     - 29
     - 1,856
     - 1 × ``fakeregfile_64x64``
     - 86
   * - Timing recovery, error queue
     - 28
     - 1,792
     - 1 × ``fakeregfile_64x64``
     - 41
   * - Derotator bank
     - 78
     - 4,992
     - 2 × ``fakeregfile_64x64``
     - 184
   * - Phase loop, error queue
     - 36
     - 2,304
     - 1 × ``fakeregfile_64x64``
     - 45
   * - Derotator, update slot
     - 13
     - 832
     - none
     - 934
   * - Lock detector bank
     - 26
     - 1,664
     - 1 × ``fakeregfile_64x64``
     - 80
   * - Frame sync, frame bank
     - 72
     - 4,608
     - 2 × ``fakeregfile_64x64``
     - 172
   * - Frame sync, union bank
     - 120
     - 7,680
     - 2 × ``fakeregfile_64x64``
     - 268
   * - SNR bank
     - 16
     - 1,024
     - 1 × ``fakeregfile_64x64``
     - 60
   * - Hold buffer bank
     - 24
     - 1,536
     - 1 × ``fakeregfile_64x64``
     - 76
   * - Total
     -
     - 39,040
     - 15 × ``fakeregfile_64x64``
     - 3,862

The derotator's update store is not
a context store module and is not in the table. It holds 768 flops (64 words
of 12 bits) and a 12-bit read register, as counted in the netlist of
``jd_derotator`` synthesized on its own. The ingress's sample count and
commit record are not in the table, and neither is the timing recovery's hold
pair (two flops per channel, 128 in all, listed with the flop arrays below).
The ingress's fields are 14 flops per channel (896 in all) inside
``jd_ingress``, counted from the widths of ``sample_count_t`` and
``commit_record_t``.

A bank of ``WIDTH`` bits at 64 channels has 28 + 67 × ``WIDTH`` flops when
its word is narrower than 16 bits and 28 + 2 × ``WIDTH`` flops beside its
macros otherwise. An error queue of four slots with its rows in macros has
27 + 2 × ``WIDTH`` flops. A pending slot of a
``WIDTH``-bit value and a ``COUNT_WIDTH``-bit count has 66 × (``WIDTH`` +
``COUNT_WIDTH``) + ``COUNT_WIDTH`` + 73 flops when the two are narrower than
16 bits together and ``WIDTH`` + 2 × ``COUNT_WIDTH`` + 73 flops otherwise.

Per-channel flop arrays
~~~~~~~~~~~~~~~~~~~~~~~

These arrays indexed by channel stay in flops outside the macros, 4,160 bits
in all. A pending flag is cleared by reset, and the channel clear changes it
in the same cycle as a producer's write, which a RAM with one write port and
no reset cannot do. Words narrower than 16 bits stay in flops by the wrapper's
rule.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Array
     - Bits per channel
     - Bits
     - Reason
   * - Pending flags of the gain slot and the derotator's update slot
     - 2
     - 128
     - pending flag
   * - Gain bank word (``agc_gain_ctx_t``)
     - 10
     - 640
     - word narrower than 16 bits
   * - Gain slot value and apply count
     - 12
     - 768
     - word narrower than 16 bits
   * - Update slot value and apply count
     - 13
     - 832
     - word narrower than 16 bits
   * - Derotator update store
     - 12
     - 768
     - written through two ports (frequency handoff and coefficient
       increment), which a RAM with one write port cannot take
   * - Timing hold pair
     - 2
     - 128
     - written by the frame sync at its Y10 and read by the timing recovery
       from the next cycle, cleared with the channel
   * - Ingress sample count and commit record
     - 14
     - 896
     - read and written in the lookup cycle of every sample by ``jd_ingress``

Context cuts
------------

The owners' fields of release 1.0 used the whole budget of 640 bits per
channel. The I/Q imbalance corrector adds 25 bits to the derotator's state,
and the cuts below take 26 bits out again, which leaves 639 bits. The SNR
bank's word takes the last bit as a spare, so that it is 16 bits wide and the
RAM wrapper places it in a register-file macro instead of 960 flops, and the
fields are 640 bits. The accuracy targets (b) and (c) are measured from the
derotator on, so the cuts of timing recovery do not enter them, and their
cost is given in symbol MER at the operating points.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Cut
     - Bits
     - Why the targets hold
   * - Timing history samples, 10 to 9 bits (three words, I and Q)
     - 6
     - The interpolator works on 2X on the grid of release 1.0, so only the
       rounding of the stored samples changes, 45.6 dB below the signal.
   * - Timing Gardner words, 8 to 7 bits (strobe and mid-symbol words, I
       and Q)
     - 4
     - The words feed only the detector.
   * - Timing error, 9 to 7 bits (four queue slots)
     - 8
     - The loop update takes two more bits of gain, so the loop is that of
       release 1.0 fed with four times the error. With the two cuts above
       it costs on average 0.006 dB of symbol MER for QPSK at 10 dB and
       8PSK at 14 dB, 0.011 dB for 16-QAM at 17 dB, 0.043 dB for 64-QAM at
       23 dB and 0.085 dB at 26 dB, at most 0.138 dB in one run, as
       measured by ``python3 dv/model/cut_study.py`` (see the timing
       recovery chapter). Targets (b) and (c) and the corrector's targets
       are measured without timing recovery, and at every operating point
       their margins exceed this cost (the smallest is 0.098 dB at QPSK
       10 dB, where the cost is 0.006 dB).
   * - Phase loop queue word, 10 to 9 bits (four slots)
     - 4
     - The phase detector clamps its error word to [-255, 255] for the queue.
       The loop testbench of ``make test-targets`` counts the words that the
       clamp changes and finds none on the runs of targets (b) and (c), so
       the loop outputs there are those of a 10-bit queue.
   * - Symbol count, 8 to 6 bits (``SYMBOL_COUNT_WIDTH``)
     - 2
     - The lock detector's ticks use it modulo 64, and no other consumer
       uses it beyond modulo 8 (the error queues modulo 4, the update slot
       modulo 8 with a lead of 4, the timing hold by its bit 0), so no output
       changes.
   * - Sample count, 8 to 6 bits (``SAMPLE_COUNT_WIDTH``)
     - 2
     - The gain slot uses it modulo 32 with a lead of 16, and the commit
       request and record (``COMMIT_COUNT_WIDTH`` = 6) modulo 64 with a lead
       of 32 samples (``COMMIT_LEAD_SAMPLES``), so no output changes.

The owners' budgets in ``jd_pkg`` are split again to the bits of their
fields after these cuts (see the budget table of the specification).

Banks and error queues keep no flag per channel, so the owners' fields (banks,
error-queue words, pending slots, update store, ingress count and commit
record, timing hold pair) are the whole context, 640 bits per channel against
the specification's limit of 640. The context total that ``make synth``
evaluates from ``jd_pkg`` gives the same figure.

Assertions
----------

The checkers are bound into every instance and run in simulation. The
queue and slot checkers have a bit ``late_expected``, which a negative test
sets to have the producer-late and written-after-due failures counted in
``late_seen`` and printed instead of stopping the run.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Checker
     - Assertion
     - Rule
   * - ``jd_ctx_bank_checker``
     - ``newest_data``
     - the read returns the newest word as defined above, against a shadow
       register per channel that returns to ``CLEAR_WORD`` at reset and at
       every clear
   * -
     - ``*_channel_range``
     - every channel presented is below ``NUM_CHANNELS``
   * - ``jd_ctx_bank_checker``, ``jd_ctx_queue_checker``
     - ``no_access_in_sweep``
     - no read, write or clear in the first ``NUM_CHANNELS`` cycles after
       reset
   * -
     - ``sweep_clears_rows``
     - the RAM takes row i with the clear word in cycle i + 1 after reset
   * -
     - ``clear_after_wipe``, ``write_not_wiped_channel``
     - the ingress rules of Channel clear
   * -
     - ``wipe_takes_free_cycle``
     - the RAM takes the wipe in the cycle after the first cycle without an
       owner write, from the clear's cycle on
   * -
     - ``wipe_lands_in_time``
     - the wipe is in the RAM less than ``CLEAR_SPAN`` cycles after its clear
   * - ``jd_ctx_queue_checker``
     - ``producer_in_time``
     - a write matches an earlier or same-cycle read of the same channel and
       symbol and comes less than 16 cycles after it (producer late)
   * -
     - ``read_not_overtaking``
     - no read of a slot while the previous read of that slot still waits for
       its write
   * -
     - ``read_error_value``
     - the read returns the error of symbol n - ``SLOTS``, or zero after reset
       or a clear
   * - ``jd_ctx_slot_checker``
     - ``write_ahead_of_due``
     - a write's apply count lies ahead of the last count read (written after
       due)
   * -
     - ``count_no_skip``
     - the consumer's count advances by at most one
   * -
     - ``due_expected``, ``value_expected``, ``idle_not_due``
     - due and value as defined above

Verification
------------

The unit testbench ``dv/unit/ctx_store`` drives banks, queues and slots at 4,
8 and 64 channels against a sequential per-channel reference kept in the
testbench, with words in flops and in register files, and the RAM wrappers at
flop and macro sizes against an array model. The two-port wrapper is driven
with random write masks (all ones, random bits and single fields) and checked
on both sides of the 16-bit limit. In the data cycle of every queue read the
testbench also compares the whole RAM row with its own row model, which
follows the write register, the sweep and each wipe's first free cycle, so
each slot must sit at its place in the row. The testbench fails to build if a
wrapper picks flops or macros against the rule.

Two of the four banks have a clear word other than zero. The owners and
queue agents keep off the stores during the sweep and make their first access
in the first cycle after it, a read of the last row swept. They clear as the
ingress does, at most once per ``CLEAR_SPAN`` cycles, for a channel with
nothing in flight, in a cycle without a read. A bank or queue that sees no
clear or no read within a wipe's latest landing fails the test. The test
resets once in mid-traffic. ``dv/unit/ctx_store_late`` waits out the sweep and
then shows that the queue and slot checkers catch late producers.

The formal proofs in ``formal/ctx_bank``, ``formal/ctx_queue`` and
``formal/ctx_slot`` show at four channels that the bank returns the newest
written word or its clear word, that the queue returns the error of symbol
n - ``SLOTS`` or zero, and that the slot is due exactly once (see *Formal
proofs*). The bank and queue proofs also show that every wipe is written in
its first free cycle and lands within ``CLEAR_SPAN`` cycles, under the
ingress's rules as assumptions. They run once with the words in flops and
once in a register-file macro.
