// Error queue proof harness
module ctx_queue_harness #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned COUNT_WIDTH = 4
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
  logic [ENTRIES-1:0] stored_valid;
  logic [WIDTH-1:0] stored_error[ENTRIES];
  logic [COUNT_WIDTH-1:0] stored_count[ENTRIES];
  logic read_s1;
  logic expected_valid_s1;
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
      stored_valid <= '0;
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= consumer_queue_read;
      if (consumer_queue_read) begin
        read_seen[read_channel] <= 1'b1;
        outstanding[read_entry] <= 1'b1;
      end
      if (producer_queue_write) begin
        outstanding[write_entry]  <= 1'b0;
        stored_valid[write_entry] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        read_seen[clear_channel] <= 1'b0;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          outstanding[{clear_channel, SLOT_WIDTH'(slot)}]  <= 1'b0;
          stored_valid[{clear_channel, SLOT_WIDTH'(slot)}] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consumer_queue_read) begin
      last_count[read_channel] <= consumer_queue_count;
      outstanding_count[read_entry] <= consumer_queue_count;
      expected_valid_s1 <= stored_valid[read_entry];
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
      assert (queue_consumer_error == (expected_valid_s1 ? expected_error_s1 : '0));
      assert (!expected_valid_s1 || expected_count_s1 == read_count_s1 - COUNT_WIDTH'(SLOTS));
    end
  end

  // Reach a stored error
  always_comb begin
    cover (rst_n && read_s1 && expected_valid_s1 && queue_consumer_error != '0);
  end

endmodule
