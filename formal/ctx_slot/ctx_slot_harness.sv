// Pending slot proof harness
module ctx_slot_harness #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned COUNT_WIDTH = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     producer_slot_write,
    input jd_pkg::channel_t                         producer_slot_channel,
    input logic                   [      WIDTH-1:0] producer_slot_value,
    input logic                   [COUNT_WIDTH-1:0] producer_slot_apply_count,
    input logic                                     consumer_slot_read,
    input jd_pkg::channel_t                         consumer_slot_channel,
    input logic                   [COUNT_WIDTH-1:0] consumer_slot_count,
    input jd_pkg::channel_clear_t                   ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = $clog2(NUM_CHANNELS);

  logic slot_consumer_due;
  logic [WIDTH-1:0] slot_consumer_value;

  jd_ctx_slot #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .producer_slot_write      (producer_slot_write),
      .producer_slot_channel    (producer_slot_channel),
      .producer_slot_value      (producer_slot_value),
      .producer_slot_apply_count(producer_slot_apply_count),
      .consumer_slot_read       (consumer_slot_read),
      .consumer_slot_channel    (consumer_slot_channel),
      .consumer_slot_count      (consumer_slot_count),
      .slot_consumer_due        (slot_consumer_due),
      .slot_consumer_value      (slot_consumer_value),
      .ingress_ctx_clear        (ingress_ctx_clear)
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

  // Only channels the slot holds
  always_comb begin
    assume (int'(producer_slot_channel) < NUM_CHANNELS);
    assume (int'(consumer_slot_channel) < NUM_CHANNELS);
    assume (int'(ingress_ctx_clear.channel) < NUM_CHANNELS);
  end

  logic [INDEX_WIDTH-1:0] read_channel;
  logic [INDEX_WIDTH-1:0] write_channel;
  logic [INDEX_WIDTH-1:0] clear_channel;

  assign read_channel  = consumer_slot_channel[INDEX_WIDTH-1:0];
  assign write_channel = producer_slot_channel[INDEX_WIDTH-1:0];
  assign clear_channel = ingress_ctx_clear.channel[INDEX_WIDTH-1:0];

  // Abstract slot: newest write per channel until its apply count is read
  logic [NUM_CHANNELS-1:0] model_pending;
  logic [WIDTH-1:0] model_value[NUM_CHANNELS];
  logic [COUNT_WIDTH-1:0] model_apply_count[NUM_CHANNELS];
  logic read_hits_write;
  logic read_pending_now;
  logic [WIDTH-1:0] read_value_now;
  logic [COUNT_WIDTH-1:0] read_apply_count_now;
  logic read_s1;
  logic expected_due_s1;
  logic [WIDTH-1:0] expected_value_s1;
  logic [INDEX_WIDTH-1:0] read_channel_s1;

  assign read_hits_write = producer_slot_write && write_channel == read_channel;
  assign read_pending_now = (read_hits_write || (model_pending[read_channel]
      && !(expected_due_s1 && read_channel_s1 == read_channel)))
      && !(ingress_ctx_clear.valid && clear_channel == read_channel);
  assign read_value_now = read_hits_write ? producer_slot_value : model_value[read_channel];
  assign read_apply_count_now = read_hits_write ? producer_slot_apply_count
      : model_apply_count[read_channel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending <= '0;
      read_s1 <= 1'b0;
      expected_due_s1 <= 1'b0;
    end else begin
      read_s1 <= consumer_slot_read;
      expected_due_s1 <= consumer_slot_read && read_pending_now
          && read_apply_count_now == consumer_slot_count;
      if (expected_due_s1) begin
        model_pending[read_channel_s1] <= 1'b0;
      end
      if (producer_slot_write) begin
        model_pending[write_channel] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        model_pending[clear_channel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_channel_s1   <= read_channel;
    expected_value_s1 <= read_value_now;
    if (producer_slot_write) begin
      model_value[write_channel] <= producer_slot_value;
      model_apply_count[write_channel] <= producer_slot_apply_count;
    end
  end

  // Due exactly at the apply count, once, with the written value
  always_comb begin
    if (rst_n && read_s1) begin
      assert (slot_consumer_due == expected_due_s1);
    end
    if (rst_n && slot_consumer_due) begin
      assert (slot_consumer_value == expected_value_s1);
    end
    if (rst_n && !read_s1) begin
      assert (!slot_consumer_due);
    end
  end

  // Reach a due value
  always_comb begin
    cover (rst_n && slot_consumer_due && slot_consumer_value != '0);
  end

endmodule
