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
  int unsigned nonzero_reads;
  int unsigned clears;
  bit first_cycle;

  // RAM row of every channel, kept through clears and resets like the RAM
  logic [SLOTS-1:0][WIDTH-1:0] ram_rows[NUM_CHANNELS];
  logic [SLOTS-1:0] ram_known[NUM_CHANNELS];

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
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      restart_channel(channel);
      last_read[channel] = -1;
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

    if (!run) begin
      return;
    end

    // Clear an idle channel now and then
    if ($urandom_range(99) < 2) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
      if (channel_idle(
              channel
          ) && !(producer_queue_write &&
                 producer_queue_channel == jd_pkg::channel_t'(channel))) begin
        ingress_ctx_clear.valid   = 1'b1;
        ingress_ctx_clear.channel = jd_pkg::channel_t'(channel);
        restart_channel(channel);
        clears++;
        return;
      end
    end

    // Consumer reads the slot of the channel's next symbol
    channel = $urandom_range(NUM_CHANNELS - 1);
    issue   = first_cycle || $urandom_range(99) < 85;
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

      // A zero-latency producer writes in the read's own cycle
      if (producer_latency == 0) begin
        producer_queue_write   = 1'b1;
        producer_queue_channel = jd_pkg::channel_t'(channel);
        producer_queue_count   = count;
        producer_queue_error   = symbol.error;
      end
    end
  endtask

  // Store this cycle's write in the row model after the read took its copy
  task automatic record_write();
    int unsigned channel;
    int unsigned slot;
    if (producer_queue_write) begin
      channel = int'(producer_queue_channel);
      slot = int'(producer_queue_count) % SLOTS;
      ram_rows[channel][slot] = producer_queue_error;
      ram_known[channel][slot] = 1'b1;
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
    row_checks = 0;
    foreach (ram_known[channel]) ram_known[channel] = '0;
    first_cycle = 1'b1;
    busy = 1'b0;
    forget_everything();
    drive_idle();
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) begin
        forget_everything();
        drive_idle();
        first_cycle = 1'b1;
      end else begin
        drive_cycle();
        record_write();
        #1;
        check_cycle();
        first_cycle = 1'b0;
      end
      busy = in_flight.size() != 0;
    end
  end

  final begin
    $display(
        "%s: %0d reads, %0d with a stored error, %0d clears, %0d RAM row slots checked, %0d errors",
        NAME, reads, nonzero_reads, clears, row_checks, errors);
  end

endmodule
