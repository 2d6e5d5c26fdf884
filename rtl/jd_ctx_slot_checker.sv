// Pending slot checker
module jd_ctx_slot_checker #(
    parameter int unsigned WIDTH = jd_pkg::GAIN_WIDTH,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter int unsigned COUNT_WIDTH = jd_pkg::SAMPLE_COUNT_WIDTH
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
    input logic                                     slot_consumer_due,
    input logic                   [      WIDTH-1:0] slot_consumer_value,
    input jd_pkg::channel_clear_t                   ingress_ctx_clear
);

  // Model arrays cover every channel code, so that a channel out of range is caught
  // by its assertion and never aliases.
  localparam int unsigned CHANNEL_CODES = 1 << jd_pkg::CHANNEL_WIDTH;

  localparam logic [COUNT_WIDTH-1:0] HALF_RANGE = COUNT_WIDTH'(1) << (COUNT_WIDTH - 1);

  // A negative test sets this to count written-after-due failures instead of stopping.
  bit late_expected = 1'b0;
  int unsigned late_seen = 0;

  // Last count read per channel since the clear
  logic [CHANNEL_CODES-1:0] read_seen;
  logic [COUNT_WIDTH-1:0] last_count[CHANNEL_CODES];
  logic [COUNT_WIDTH-1:0] write_lead;
  logic [COUNT_WIDTH-1:0] read_step;
  logic write_tracked;
  logic read_tracked;

  // Pending value per channel, for the expected outcome of a read
  logic [CHANNEL_CODES-1:0] model_pending;
  logic [WIDTH-1:0] model_value[CHANNEL_CODES];
  logic [COUNT_WIDTH-1:0] model_apply_count[CHANNEL_CODES];
  logic read_hits_write;
  logic read_pending_now;
  logic [WIDTH-1:0] read_value_now;
  logic [COUNT_WIDTH-1:0] read_apply_count_now;
  logic read_s1;
  logic expected_due_s1;
  logic [WIDTH-1:0] expected_value_s1;
  jd_pkg::channel_t read_channel_s1;

  assign write_lead = producer_slot_apply_count - last_count[producer_slot_channel];
  assign read_step = consumer_slot_count - last_count[consumer_slot_channel];

  // A clear in the same cycle starts the channel afresh
  assign write_tracked = read_seen[producer_slot_channel] && !(ingress_ctx_clear.valid
      && ingress_ctx_clear.channel == producer_slot_channel);
  assign read_tracked = read_seen[consumer_slot_channel] && !(ingress_ctx_clear.valid
      && ingress_ctx_clear.channel == consumer_slot_channel);

  // Include a write of the read's own cycle
  assign read_hits_write = producer_slot_write && (producer_slot_channel == consumer_slot_channel);
  assign read_pending_now = (read_hits_write || (model_pending[consumer_slot_channel]
      && !(expected_due_s1 && read_channel_s1 == consumer_slot_channel)))
      && !(ingress_ctx_clear.valid && ingress_ctx_clear.channel == consumer_slot_channel);
  assign read_value_now = read_hits_write ? producer_slot_value
      : model_value[consumer_slot_channel];
  assign read_apply_count_now = read_hits_write ? producer_slot_apply_count
      : model_apply_count[consumer_slot_channel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen <= '0;
      model_pending <= '0;
      read_s1 <= 1'b0;
      expected_due_s1 <= 1'b0;
    end else begin
      read_s1 <= consumer_slot_read;
      expected_due_s1 <= consumer_slot_read && read_pending_now
          && read_apply_count_now == consumer_slot_count;
      read_channel_s1 <= consumer_slot_channel;
      expected_value_s1 <= read_value_now;
      if (consumer_slot_read) begin
        read_seen[consumer_slot_channel]  <= 1'b1;
        last_count[consumer_slot_channel] <= consumer_slot_count;
      end
      if (expected_due_s1) begin
        model_pending[read_channel_s1] <= 1'b0;
      end
      if (producer_slot_write) begin
        model_pending[producer_slot_channel] <= 1'b1;
        model_value[producer_slot_channel] <= producer_slot_value;
        model_apply_count[producer_slot_channel] <= producer_slot_apply_count;
      end
      if (ingress_ctx_clear.valid) begin
        read_seen[ingress_ctx_clear.channel] <= 1'b0;
        model_pending[ingress_ctx_clear.channel] <= 1'b0;
      end
    end
  end

  // Channels in range
  read_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      consumer_slot_read |-> int'(consumer_slot_channel) < NUM_CHANNELS)
  else $error("pending slot read of channel %0d", $sampled(consumer_slot_channel));

  write_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      producer_slot_write |-> int'(producer_slot_channel) < NUM_CHANNELS)
  else $error("pending slot write of channel %0d", $sampled(producer_slot_channel));

  // Written after due
  write_ahead_of_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      producer_slot_write && write_tracked |-> write_lead != '0 && write_lead <= HALF_RANGE)
  else begin
    if (late_expected) begin
      late_seen++;
      $display("%t: expected failure: pending slot channel %0d written after due", $time,
               $sampled(producer_slot_channel));
    end else begin
      $error("pending slot channel %0d written for count %0d after count %0d was read",
             $sampled(producer_slot_channel), $sampled(producer_slot_apply_count),
             $sampled(last_count[producer_slot_channel]));
    end
  end

  // Every count value visited
  count_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      consumer_slot_read && read_tracked |-> read_step <= 1)
  else begin
    $error("pending slot channel %0d count jumped from %0d to %0d", $sampled(consumer_slot_channel),
           $sampled(last_count[consumer_slot_channel]), $sampled(consumer_slot_count));
  end

  // Due flag and value
  due_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> slot_consumer_due == expected_due_s1)
  else begin
    $error("pending slot channel %0d due %0b, expected %0b", $sampled(read_channel_s1),
           $sampled(slot_consumer_due), $sampled(expected_due_s1));
  end

  value_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_consumer_due |-> slot_consumer_value == expected_value_s1)
  else begin
    $error("pending slot channel %0d value %h, expected %h", $sampled(read_channel_s1),
           $sampled(slot_consumer_value), $sampled(expected_value_s1));
  end

  idle_not_due :
  assert property (@(posedge clk) disable iff (!rst_n) !read_s1 |-> !slot_consumer_due)
  else $error("pending slot due without a read");

  // Traffic seen
  write_seen_by_same_cycle_read :
  cover property (@(posedge clk) disable iff (!rst_n) consumer_slot_read && read_hits_write);

endmodule

bind jd_ctx_slot jd_ctx_slot_checker #(
    .WIDTH       (WIDTH),
    .NUM_CHANNELS(NUM_CHANNELS),
    .COUNT_WIDTH (COUNT_WIDTH)
) u_checker (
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
