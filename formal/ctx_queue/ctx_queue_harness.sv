// Error queue proof harness
module ctx_queue_harness #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned COUNT_WIDTH = 4,
    parameter int unsigned CLEAR_SPAN = jd_pkg::CLEAR_SPAN,
    parameter int unsigned WRITE_LATEST = jd_pkg::CONTEXT_WRITE_LATEST
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     consumer_queue_read,
    input jd_pkg::channel_t                         consumer_queue_channel,
    input logic                   [COUNT_WIDTH-1:0] consumer_queue_count,
    input logic                                     producer_queue_write,
    input jd_pkg::channel_t                         producer_queue_channel,
    input logic                   [COUNT_WIDTH-1:0] producer_queue_count,
    input logic                   [      WIDTH-1:0] producer_queue_error,
    input jd_pkg::channel_clear_t                   ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);
  localparam int unsigned ENTRIES = NUM_CHANNELS * SLOTS;
  localparam int unsigned COUNTER_WIDTH = 8;

  logic [WIDTH-1:0] queue_consumer_error;

  jd_ctx_queue #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (SLOTS),
      .COUNT_WIDTH (COUNT_WIDTH)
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

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Only channels the queue holds
  always_comb begin
    assume (int'(consumer_queue_channel) < NUM_CHANNELS);
    assume (int'(producer_queue_channel) < NUM_CHANNELS);
    assume (int'(ingress_ctx_clear.channel) < NUM_CHANNELS);
  end

  // Count the sweep cycles and the cycles since the last clear
  logic [COUNTER_WIDTH-1:0] reset_cycles;
  logic [COUNTER_WIDTH-1:0] clear_gap;
  logic clear_seen;
  logic in_sweep;

  assign in_sweep = reset_cycles < COUNTER_WIDTH'(NUM_CHANNELS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles <= '0;
      clear_gap <= '0;
      clear_seen <= 1'b0;
    end else begin
      if (reset_cycles <= COUNTER_WIDTH'(NUM_CHANNELS)) begin
        reset_cycles <= reset_cycles + 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        clear_gap  <= '0;
        clear_seen <= 1'b1;
      end else if (clear_gap <= COUNTER_WIDTH'(CLEAR_SPAN)) begin
        clear_gap <= clear_gap + 1'b1;
      end
    end
  end

  // Follow each wipe to the first cycle without a producer write, and into the RAM a cycle later
  logic wipe_waiting;
  jd_pkg::channel_t wipe_waiting_channel;
  logic wipe_landing;
  jd_pkg::channel_t wipe_landing_channel;
  logic [COUNTER_WIDTH-1:0] wipe_age;
  logic wipe_request;
  jd_pkg::channel_t wipe_request_channel;
  logic wipe_free_cycle;

  assign wipe_request = wipe_waiting || ingress_ctx_clear.valid;
  assign wipe_request_channel = wipe_waiting ? wipe_waiting_channel : ingress_ctx_clear.channel;
  assign wipe_free_cycle = !producer_queue_write && !in_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_waiting <= 1'b0;
      wipe_waiting_channel <= '0;
      wipe_landing <= 1'b0;
      wipe_landing_channel <= '0;
      wipe_age <= '0;
    end else begin
      wipe_landing <= wipe_request && wipe_free_cycle;
      wipe_landing_channel <= wipe_request_channel;
      wipe_waiting <= wipe_request && !wipe_free_cycle;
      wipe_waiting_channel <= wipe_request_channel;
      wipe_age <= wipe_waiting ? wipe_age + 1'b1 : COUNTER_WIDTH'(1);
    end
  end

  // Keep to the ingress rules: nothing in the sweep, clears spaced, no write of a channel
  // whose wipe waits, and a cycle without a producer write by the latest write offset
  always_comb begin
    if (rst_n && in_sweep) begin
      assume (!consumer_queue_read && !producer_queue_write && !ingress_ctx_clear.valid);
    end
    if (rst_n && ingress_ctx_clear.valid && clear_seen) begin
      assume (clear_gap >= COUNTER_WIDTH'(CLEAR_SPAN));
    end
    if (rst_n && producer_queue_write) begin
      assume (!(wipe_waiting && wipe_waiting_channel == producer_queue_channel));
    end
    if (rst_n && wipe_waiting && wipe_age >= COUNTER_WIDTH'(WRITE_LATEST)) begin
      assume (!producer_queue_write);
    end
  end

  logic [INDEX_WIDTH-1:0] read_channel;
  logic [INDEX_WIDTH-1:0] write_channel;
  logic [INDEX_WIDTH-1:0] clear_channel;
  logic [INDEX_WIDTH+SLOT_WIDTH-1:0] read_entry;
  logic [INDEX_WIDTH+SLOT_WIDTH-1:0] write_entry;

  assign read_channel = consumer_queue_channel[INDEX_WIDTH-1:0];
  assign write_channel = producer_queue_channel[INDEX_WIDTH-1:0];
  assign clear_channel = ingress_ctx_clear.channel[INDEX_WIDTH-1:0];
  assign read_entry = {read_channel, consumer_queue_count[SLOT_WIDTH-1:0]};
  assign write_entry = {write_channel, producer_queue_count[SLOT_WIDTH-1:0]};

  // Consumer and producer protocol state
  logic [NUM_CHANNELS-1:0] read_seen;
  logic [COUNT_WIDTH-1:0] last_count[NUM_CHANNELS];
  logic [ENTRIES-1:0] outstanding;
  logic [COUNT_WIDTH-1:0] outstanding_count[ENTRIES];
  logic write_answers_read_now;

  // Abstract queue: newest write per entry, with its count
  logic [ENTRIES-1:0] stored_written;
  logic [WIDTH-1:0] stored_error[ENTRIES];
  logic [COUNT_WIDTH-1:0] stored_count[ENTRIES];
  logic read_s1;
  logic expected_written_s1;
  logic [WIDTH-1:0] expected_error_s1;
  logic [COUNT_WIDTH-1:0] expected_count_s1;
  logic [COUNT_WIDTH-1:0] read_count_s1;

  assign write_answers_read_now = consumer_queue_read && read_entry == write_entry
      && consumer_queue_count == producer_queue_count;

  // Clear a channel only while none of its symbols is in flight
  always_comb begin
    if (ingress_ctx_clear.valid) begin
      assume (!(consumer_queue_read && read_channel == clear_channel));
      assume (!(producer_queue_write && write_channel == clear_channel));
    end
  end

  // Read each symbol once, in count order, after the error of symbol n - SLOTS
  // was written. The timing window and the spacing give that order in the
  // pipeline, so the harness assumes the order and not the cycle counts.
  always_comb begin
    if (rst_n && consumer_queue_read && read_seen[read_channel]) begin
      assume (consumer_queue_count == last_count[read_channel] + 1'b1);
    end
    if (rst_n && consumer_queue_read) begin
      assume (!outstanding[read_entry]);
    end
  end

  // Write only the error of a symbol that was read
  always_comb begin
    if (rst_n && producer_queue_write) begin
      assume (outstanding[write_entry] ? outstanding_count[write_entry] == producer_queue_count
          : write_answers_read_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen <= '0;
      outstanding <= '0;
      stored_written <= '0;
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= consumer_queue_read;
      if (consumer_queue_read) begin
        read_seen[read_channel] <= 1'b1;
        outstanding[read_entry] <= 1'b1;
      end
      if (producer_queue_write) begin
        outstanding[write_entry] <= 1'b0;
        stored_written[write_entry] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        read_seen[clear_channel] <= 1'b0;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          outstanding[{clear_channel, SLOT_WIDTH'(slot)}] <= 1'b0;
          stored_written[{clear_channel, SLOT_WIDTH'(slot)}] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consumer_queue_read) begin
      last_count[read_channel] <= consumer_queue_count;
      outstanding_count[read_entry] <= consumer_queue_count;
      expected_written_s1 <= stored_written[read_entry];
      expected_error_s1 <= stored_error[read_entry];
      expected_count_s1 <= stored_count[read_entry];
      read_count_s1 <= consumer_queue_count;
    end
    if (producer_queue_write) begin
      stored_error[write_entry] <= producer_queue_error;
      stored_count[write_entry] <= producer_queue_count;
    end
  end

  // Error of symbol n returned at symbol n + SLOTS, zero when none is stored
  always_comb begin
    if (rst_n && read_s1) begin
      assert (queue_consumer_error == (expected_written_s1 ? expected_error_s1 : '0));
      assert (!expected_written_s1 || expected_count_s1 == read_count_s1 - COUNT_WIDTH'(SLOTS));
    end
  end

  // Every wipe written in its first free cycle and in time
  always_comb begin
    if (rst_n) begin
      assert (u_queue.wipe_pending == wipe_waiting);
      assert (!wipe_waiting || u_queue.wipe_channel == wipe_waiting_channel);
      assert (!(wipe_waiting || wipe_landing) || wipe_age < COUNTER_WIDTH'(CLEAR_SPAN));
    end
    if (rst_n && wipe_landing) begin
      assert (u_queue.ram_write_s1 && u_queue.ram_write_channel_s1 == wipe_landing_channel
              && u_queue.ram_write_data_s1 == '0 && u_queue.ram_write_mask_s1 == '1);
    end
  end

  // Reach a stored error, a read in a wipe's wait and a wipe that waited
  always_comb begin
    cover (rst_n && read_s1 && expected_written_s1 && queue_consumer_error != '0);
    cover (rst_n && consumer_queue_read && wipe_waiting
           && consumer_queue_channel == wipe_waiting_channel);
    cover (rst_n && wipe_landing && wipe_age >= COUNTER_WIDTH'(3));
  end

endmodule
