// Consumer and producer of one error queue
module tb_ctx_queue_agent #(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned SPACING = jd_pkg::MIN_SPACING,
    parameter string NAME = "queue"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        run,
    input  int unsigned producer_latency,
    output int unsigned errors,
    output int unsigned reads,
    output int unsigned row_checks,
    output int unsigned clears,
    output int unsigned wipe_reads,
    output logic        busy
);

  localparam int unsigned SLOTS = jd_pkg::ERROR_SLOTS;
  localparam int unsigned COUNT_WIDTH = jd_pkg::SYMBOL_COUNT_WIDTH;
  localparam int unsigned COUNTS = 1 << COUNT_WIDTH;

  typedef struct {
    int unsigned channel;
    logic [COUNT_WIDTH-1:0] count;
    logic [WIDTH-1:0] error;
    longint unsigned read_cycle;
    longint unsigned write_cycle;
    logic [WIDTH-1:0] expected;
    logic [SLOTS-1:0][WIDTH-1:0] row;
    logic [SLOTS-1:0] row_known;
  } symbol_t;

  logic consumer_queue_read;
  jd_pkg::channel_t consumer_queue_channel;
  logic [COUNT_WIDTH-1:0] consumer_queue_count;
  logic [WIDTH-1:0] queue_consumer_error;
  logic producer_queue_write;
  jd_pkg::channel_t producer_queue_channel;
  logic [COUNT_WIDTH-1:0] producer_queue_count;
  logic [WIDTH-1:0] producer_queue_error;
  jd_pkg::channel_clear_t ingress_ctx_clear;

  jd_ctx_queue #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .consumer_queue_read   (consumer_queue_read),
      .consumer_queue_channel(consumer_queue_channel),
      .consumer_queue_count  (consumer_queue_count),
      .queue_consumer_error  (queue_consumer_error),
      .producer_queue_write  (producer_queue_write),
      .producer_queue_channel(producer_queue_channel),
      .producer_queue_count  (producer_queue_count),
      .producer_queue_error  (producer_queue_error),
      .ingress_ctx_clear     (ingress_ctx_clear)
  );

  // Sequential reference of the errors of every channel by symbol count
  logic [WIDTH-1:0] history[NUM_CHANNELS][COUNTS];
  int unsigned symbols_since_clear[NUM_CHANNELS];
  logic [COUNT_WIDTH-1:0] next_count[NUM_CHANNELS];
  longint signed last_read[NUM_CHANNELS];
  symbol_t in_flight[$];
  longint unsigned cycle;
  longint unsigned cycles_since_reset;
  longint signed last_clear[NUM_CHANNELS];
  longint signed last_clear_any;
  int unsigned nonzero_reads;
  int unsigned clears_beside_write;

  // RAM row of every channel, written a cycle after the write register takes it
  logic [SLOTS-1:0][WIDTH-1:0] ram_rows[NUM_CHANNELS];
  logic [SLOTS-1:0] ram_known[NUM_CHANNELS];
  bit staged;
  bit staged_row;
  int unsigned staged_channel;
  int unsigned staged_slot;
  logic [WIDTH-1:0] staged_error;
  bit wipe_waiting;
  int unsigned wipe_channel;

  function automatic logic [WIDTH-1:0] random_error();
    logic [63:0] wide = {$urandom, $urandom};
    return wide[WIDTH-1:0];
  endfunction

  task automatic drive_idle();
    consumer_queue_read = 1'b0;
    consumer_queue_channel = '0;
    consumer_queue_count = '0;
    producer_queue_write = 1'b0;
    producer_queue_channel = '0;
    producer_queue_count = '0;
    producer_queue_error = '0;
    ingress_ctx_clear = '0;
  endtask

  task automatic restart_channel(input int unsigned channel);
    symbols_since_clear[channel] = 0;
    next_count[channel] = COUNT_WIDTH'($urandom);
  endtask

  task automatic forget_everything();
    in_flight.delete();
    last_clear_any = -1;
    staged = 1'b0;
    wipe_waiting = 1'b0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      restart_channel(channel);
      last_read[channel]  = -1;
      last_clear[channel] = -1;
      ram_known[channel]  = '0;
    end
  endtask

  function automatic bit channel_idle(input int unsigned channel);
    foreach (in_flight[index]) begin
      if (in_flight[index].channel == channel) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Clear as the ingress does: spaced by CLEAR_SPAN, with no symbol of the channel in flight
  function automatic bit clear_allowed(input int unsigned channel);
    if (last_clear_any >= 0 && longint'(cycle) - last_clear_any <= longint'(jd_pkg::CLEAR_SPAN)) begin
      return 1'b0;
    end
    return channel_idle(
        channel
    ) && !(producer_queue_write && producer_queue_channel == jd_pkg::channel_t'(channel));
  endfunction

  function automatic bit spacing_met(input int unsigned channel);
    return last_read[channel] < 0 || longint'(cycle) - last_read[channel] >= longint'(SPACING);
  endfunction

  task automatic drive_cycle();
    int unsigned channel;
    bit issue;
    drive_idle();

    // Producer writes the error of the symbol read producer_latency cycles ago
    foreach (in_flight[index]) begin
      if (in_flight[index].write_cycle == cycle) begin
        producer_queue_write   = 1'b1;
        producer_queue_channel = jd_pkg::channel_t'(in_flight[index].channel);
        producer_queue_count   = in_flight[index].count;
        producer_queue_error   = in_flight[index].error;
      end
    end

    // Keep off the queue during its sweep
    if (!run || cycles_since_reset < longint'(NUM_CHANNELS)) begin
      return;
    end

    // Clear an idle channel now and then, in a cycle without a read
    if (cycles_since_reset > longint'(NUM_CHANNELS) && $urandom_range(99) < 30) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
      if (clear_allowed(channel)) begin
        if (producer_queue_write) begin
          clears_beside_write++;
        end
        ingress_ctx_clear.valid   = 1'b1;
        ingress_ctx_clear.channel = jd_pkg::channel_t'(channel);
        restart_channel(channel);
        last_clear[channel] = longint'(cycle);
        last_clear_any = longint'(cycle);
        clears++;
        return;
      end
    end

    // Consumer reads the slot of the channel's next symbol, first on the row the sweep wrote last
    channel = $urandom_range(NUM_CHANNELS - 1);
    issue   = cycles_since_reset == longint'(NUM_CHANNELS) || $urandom_range(99) < 85;
    if (cycles_since_reset == longint'(NUM_CHANNELS)) begin
      channel = NUM_CHANNELS - 1;
    end
    if (issue && spacing_met(channel)) begin
      symbol_t symbol;
      logic [COUNT_WIDTH-1:0] count = next_count[channel];
      symbol.channel = channel;
      symbol.count = count;
      symbol.error = random_error();
      symbol.read_cycle = cycle;
      symbol.write_cycle = cycle + longint'(producer_latency);
      symbol.expected = (symbols_since_clear[channel] >= SLOTS)
          ? history[channel][COUNT_WIDTH'(count - SLOTS)] : '0;
      symbol.row = ram_rows[channel];
      symbol.row_known = ram_known[channel];
      history[channel][count] = symbol.error;
      symbols_since_clear[channel]++;
      next_count[channel] = count + 1'b1;
      last_read[channel]  = longint'(cycle);
      in_flight.push_back(symbol);
      consumer_queue_read = 1'b1;
      consumer_queue_channel = jd_pkg::channel_t'(channel);
      consumer_queue_count = count;
      reads++;

      // Count reads that can meet the wipe before it reaches the RAM
      if (last_clear[channel] >= 0
          && longint'(cycle) - last_clear[channel] <= longint'(producer_latency) + 1) begin
        wipe_reads++;
      end

      // A zero-latency producer writes in the read's own cycle
      if (producer_latency == 0) begin
        producer_queue_write   = 1'b1;
        producer_queue_channel = jd_pkg::channel_t'(channel);
        producer_queue_count   = count;
        producer_queue_error   = symbol.error;
      end
    end
  endtask

  // Write last cycle's staged write into the row model after the read took its copy, then
  // stage the sweep row, this cycle's write or the wipe, which takes the first cycle without a write
  task automatic record_write();
    bit wipe_request;
    int unsigned wipe_request_channel;
    if (staged && staged_row) begin
      ram_rows[staged_channel]  = '0;
      ram_known[staged_channel] = '1;
    end else if (staged) begin
      ram_rows[staged_channel][staged_slot]  = staged_error;
      ram_known[staged_channel][staged_slot] = 1'b1;
    end

    wipe_request = wipe_waiting || ingress_ctx_clear.valid;
    wipe_request_channel = wipe_waiting ? wipe_channel : int'(ingress_ctx_clear.channel);
    staged = 1'b1;
    staged_row = 1'b1;
    if (cycles_since_reset < longint'(NUM_CHANNELS)) begin
      staged_channel = int'(cycles_since_reset);
      wipe_waiting   = wipe_request;
      wipe_channel   = wipe_request_channel;
    end else if (producer_queue_write) begin
      staged_row = 1'b0;
      staged_channel = int'(producer_queue_channel);
      staged_slot = int'(producer_queue_count) % SLOTS;
      staged_error = producer_queue_error;
      wipe_waiting = wipe_request;
      wipe_channel = wipe_request_channel;
    end else if (wipe_request) begin
      staged_channel = wipe_request_channel;
      wipe_waiting   = 1'b0;
    end else begin
      staged = 1'b0;
    end
  endtask

  // Check that the RAM row holds every slot of the channel in its place
  task automatic check_row(input symbol_t symbol);
    logic [SLOTS-1:0][WIDTH-1:0] row;
    row = u_queue.u_ram.read_data;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (symbol.row_known[slot]) begin
        row_checks++;
        if (row[slot] !== symbol.row[slot]) begin
          errors++;
          $error("%s cycle %0d channel %0d: RAM row slot %0d holds %h, expected %h", NAME, cycle,
                 symbol.channel, slot, row[slot], symbol.row[slot]);
        end
      end
    end
  endtask

  task automatic check_cycle();
    foreach (in_flight[index]) begin
      if (in_flight[index].read_cycle + 1 == cycle) begin
        if (queue_consumer_error !== in_flight[index].expected) begin
          errors++;
          $error("%s cycle %0d channel %0d symbol %0d: error %h, expected %h", NAME, cycle,
                 in_flight[index].channel, in_flight[index].count, queue_consumer_error,
                 in_flight[index].expected);
        end
        if (in_flight[index].expected != '0) begin
          nonzero_reads++;
        end
        check_row(in_flight[index]);
      end
    end
    while (in_flight.size() > 0 && in_flight[0].write_cycle <= cycle
           && in_flight[0].read_cycle + 1 <= cycle) begin
      void'(in_flight.pop_front());
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    cycle = 0;
    nonzero_reads = 0;
    clears = 0;
    clears_beside_write = 0;
    wipe_reads = 0;
    row_checks = 0;
    cycles_since_reset = 0;
    busy = 1'b0;
    forget_everything();
    drive_idle();
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) begin
        forget_everything();
        drive_idle();
        cycles_since_reset = 0;
      end else begin
        drive_cycle();
        record_write();
        #1;
        check_cycle();
        cycles_since_reset++;
      end
      busy = in_flight.size() != 0;
    end
  end

  final begin
    $display("%s: %0d reads, %0d with a stored error, %0d RAM row slots checked,", NAME, reads,
             nonzero_reads, row_checks);
    $display("%s: %0d clears, %0d beside a producer write, %0d reads within the wipe's landing,",
             NAME, clears, clears_beside_write, wipe_reads);
    $display("%s: %0d errors", NAME, errors);
  end

endmodule
