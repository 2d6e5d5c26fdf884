Context store
=============

Every channel's loop state lives in the context store, and the pipeline units
reach it through three kinds of storage. A context bank (``jd_ctx_bank``)
holds the fields that one unit reads and writes back on every pass. An error
queue (``jd_ctx_queue``) carries per-symbol loop errors from a downstream
producer back to the upstream loop update. A pending slot (``jd_ctx_slot``)
carries a block-rate value, such as a new gain or a phase step, to the pass at
which the consumer applies it. All three keep their words in RAM wrappers
(``jd_ram_1r1w``, ``jd_ram_1rw``), which place arrays above 4,096 bits in the
PDK's SRAM macros and smaller arrays in flops.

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
     - ``WIDTH`` (64), ``NUM_CHANNELS`` (64)
   * - ``jd_ctx_queue``
     - ``WIDTH`` (``PHASE_ERROR_WIDTH``), ``NUM_CHANNELS`` (64), ``SLOTS``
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
     - word of the channel in cycle t+1, zero when not valid
   * - ``bank_owner_read_valid``
     - out
     - the channel holds a written word, in cycle t+1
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
to and including the data cycle t+1, in cycle order, and within one cycle the
write before the clear. If the last of them is a write, the read returns that
write's data with ``bank_owner_read_valid`` asserted. If the last is a clear,
or there is none since reset, valid is 0 and the data are zero. In the
following cycles ``bank_owner_read_valid`` is 0 unless another read was
presented. A read presented while the owner writes the same channel in the same
cycle therefore sees that write, and so does a read whose data cycle holds the
write.

When valid is 0 the owner uses its own default context. Nothing else about the
RAM contents is visible, so the state of the arrays after power-up never
matters.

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

Structure
~~~~~~~~~

The word is stored in a ``jd_ram_1r1w`` of ``NUM_CHANNELS`` words. Every write
is first registered for one cycle and presented to the RAM in the next cycle,
so that the macro inputs are driven from flops. The RAM returns the old word
for an address written in the cycle of the read. Three forwarding paths cover
the writes that the RAM does not hold yet:

* the write in the bank's register (presented by the owner in cycle t-1),
* the owner's write in cycle t,
* the owner's write in the data cycle t+1.

The first two are compared with the read channel in cycle t and registered with
the newer one taking priority. The third is compared in cycle t+1 and takes
priority over both and over the RAM. Each path is one 6-bit compare and one
2:1 multiplexer, and the data cycle adds one compare, two multiplexers and the
zero gating between the RAM output and the owner.

The valid bits are ``NUM_CHANNELS`` flops, reset to 0, set by a write in the
cycle it is presented and cleared by the clear, the clear winning within one
cycle. A read samples its channel's bit in cycle t, merges the write and the
clear of cycle t, and merges those of cycle t+1 again in the data cycle.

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
clear presented in cycle t is not seen by a read in the same cycle. A clear
presented with a write of the same channel in one cycle wins.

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

The errors are stored in a ``jd_ram_1r1w`` of ``NUM_CHANNELS`` × ``SLOTS``
words addressed by channel and slot, and a valid flop per slot marks the
written ones.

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
channel is in flight. In every bank, queue and slot it clears the channel's
valid bits, queue slots and pending flag in the cycle it is presented. The RAM
words are left as they are and are never returned, because every read of
unwritten state returns zero or not valid.

A pass stays in flight until its entry reaches the egress at Y42, 60 cycles
after its issue cycle, and the clear follows at the earliest three cycles
later. Every unit writes the context of a pass before that point, so the clear
comes after the last write of the channel's passes. The table gives the latest
writes and their margin to the earliest clear.

.. list-table::
   :header-rows: 1

   * - Write
     - Stage
     - Cycles after issue
     - Margin (cycles)
   * - Hold buffer data RAM
     - Y27
     - 45
     - 18
   * - Hold buffer bank, frequency handoff slot
     - Y26
     - 44
     - 19
   * - SNR bank
     - Y22
     - 40
     - 23
   * - Gain slot, from the gain control power side
     - Y18
     - 36
     - 27
   * - Lock detector bank
     - Y15
     - 33
     - 30

If you add a unit that writes context after its pass reaches the egress, the
clear no longer covers that write and would let it land in the restarted
channel.

Reset
-----

``rst_n`` clears every valid bit, queue slot flag, pending flag and pipeline
control flop. The RAM arrays and the data flops are not reset. The first read
after reset returns not valid, zero or not due, including a read presented in
the first cycle after reset is released.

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
reset, and the contents after power-up are unknown.

An array of ``WIDTH`` × ``DEPTH`` bits up to 4,096 bits is built from flops.
A larger one is tiled from one macro type of the PDK, as many columns as the
width needs and as many rows as the depth needs. The macro type is the one
with the smallest total footprint, counted with the 2 um placement halo around
each macro. Rows are selected by the upper address bits, and the read row is
registered to select the read data in cycle t+1.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro types
   * - ``jd_ram_1r1w``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
       (one read and one write port, write mask tied high)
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

Context budgets
---------------

The table gives the storage that a bank of each owner's budget width would
get at 64 channels, counted from the rules above. The flop count includes the
bank's write register, forwarding registers, valid bits and, for flop arrays,
the array and its read register. The ingress has no bank. Its sample count
and commit record are 16 flops per channel, read and written in the lookup
stage, and its row gives those flops.

.. list-table::
   :header-rows: 1

   * - Owner
     - Bits
     - Array bits
     - Macros
     - Flops
   * - Ingress
     - 16
     - 1,024
     - none
     - 1,024
   * - Gain control
     - 56
     - 3,584
     - none
     - 3,832
   * - Timing recovery
     - 190
     - 12,160
     - 3 × ``fakeregfile_64x64``
     - 460
   * - Derotator and phase loop
     - 118
     - 7,552
     - 2 × ``fakeregfile_64x64``
     - 316
   * - Lock detector
     - 27
     - 1,728
     - none
     - 1,889
   * - Frame and slip
     - 74
     - 4,736
     - 2 × ``fakeregfile_64x64``
     - 228
   * - SNR and output
     - 39
     - 2,496
     - none
     - 2,693
   * - Shared union
     - 120
     - 7,680
     - 2 × ``fakeregfile_64x64``
     - 320

A bank of ``WIDTH`` bits at 64 channels has 80 + 67 × ``WIDTH`` flops when
its array stays in flops and 80 + 2 × ``WIDTH`` flops beside its macros
otherwise. An error queue at 64 channels and four slots keeps its array in
flops up to 16-bit errors and has 257 × (``WIDTH`` + 1) flops (2,827 for the
10-bit phase error). A pending slot of a ``WIDTH``-bit value and a
``COUNT_WIDTH``-bit count at 64 channels has 66 × (``WIDTH`` +
``COUNT_WIDTH``) + ``COUNT_WIDTH`` + 73 flops while its array stays in flops
(1,665 for the 16-bit gain with an 8-bit count). Every bank figure in this
section was confirmed by counting the flops and macros of each configuration
after elaboration in Yosys. The ingress row is counted from the widths of
``sample_count_t`` and ``commit_record_t``.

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
     - ``newest_valid``, ``newest_data``
     - the read returns the newest word as defined above, against a shadow
       register per channel
   * -
     - ``invalid_data_zero``, ``idle_not_valid``
     - data are zero when not valid, valid only in a data cycle
   * -
     - ``*_channel_range``
     - every channel presented is below ``NUM_CHANNELS``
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
     - the read returns the error of symbol n - ``SLOTS`` or zero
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

The unit testbench ``dv/unit/ctx_store`` drives banks, queues and slots at 4
and 64 channels against a sequential per-channel reference kept in the
testbench, and the RAM wrappers at flop and macro sizes against an array
model. The formal proof in ``formal/ctx_bank`` shows at four channels that the
bank returns the newest written word (see *Formal proofs*).
