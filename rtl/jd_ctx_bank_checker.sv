// Context bank checker
module jd_ctx_bank_checker #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter logic [WIDTH-1:0] CLEAR_WORD = '0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               owner_bank_read,
    input jd_pkg::channel_t                   owner_bank_read_channel,
    input logic                   [WIDTH-1:0] bank_owner_read_data,
    input logic                               bank_owner_read_valid,
    input logic                               owner_bank_write,
    input jd_pkg::channel_t                   owner_bank_write_channel,
    input logic                   [WIDTH-1:0] owner_bank_write_data,
    input jd_pkg::channel_clear_t             ingress_ctx_clear
);

  // Model arrays cover every channel code, so that a channel out of range is caught
  // by its assertion and never aliases.
  localparam int unsigned CHANNEL_CODES = 1 << jd_pkg::CHANNEL_WIDTH;

  logic [WIDTH-1:0] shadow_data[CHANNEL_CODES];
  logic [CHANNEL_CODES-1:0] shadow_valid;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;
  logic write_hit_s1;
  logic clear_hit_s1;
  logic expected_valid_s1;
  logic [WIDTH-1:0] expected_data_s1;

  // Track the newest write of every channel, then the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      if (owner_bank_write) begin
        shadow_valid[owner_bank_write_channel] <= 1'b1;
        shadow_data[owner_bank_write_channel]  <= owner_bank_write_data;
      end
      if (ingress_ctx_clear.valid) begin
        shadow_valid[ingress_ctx_clear.channel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_channel_s1 <= '0;
    end else begin
      read_s1 <= owner_bank_read;
      read_channel_s1 <= owner_bank_read_channel;
    end
  end

  // Expect the shadow merged with the data cycle's write and clear
  assign write_hit_s1 = owner_bank_write && (owner_bank_write_channel == read_channel_s1);
  assign clear_hit_s1 = ingress_ctx_clear.valid && (ingress_ctx_clear.channel == read_channel_s1);
  assign expected_valid_s1 = !clear_hit_s1 && (write_hit_s1 || shadow_valid[read_channel_s1]);
  assign expected_data_s1 = write_hit_s1 ? owner_bank_write_data : shadow_data[read_channel_s1];

  // Channels in range
  read_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_bank_read |-> int'(owner_bank_read_channel) < NUM_CHANNELS)
  else $error("context bank read of channel %0d", $sampled(owner_bank_read_channel));

  write_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_bank_write |-> int'(owner_bank_write_channel) < NUM_CHANNELS)
  else $error("context bank write of channel %0d", $sampled(owner_bank_write_channel));

  clear_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> int'(ingress_ctx_clear.channel) < NUM_CHANNELS)
  else $error("context clear of channel %0d", $sampled(ingress_ctx_clear.channel));

  // Newest value of the channel
  newest_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> bank_owner_read_valid == expected_valid_s1)
  else begin
    $error("context bank channel %0d valid %0b, expected %0b", $sampled(read_channel_s1),
           $sampled(bank_owner_read_valid), $sampled(expected_valid_s1));
  end

  newest_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 && expected_valid_s1 |-> bank_owner_read_data == expected_data_s1)
  else begin
    $error("context bank channel %0d returned %h, newest write %h", $sampled(read_channel_s1),
           $sampled(bank_owner_read_data), $sampled(expected_data_s1));
  end

  invalid_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bank_owner_read_valid |-> bank_owner_read_data == CLEAR_WORD)
  else $error("context bank returned data without valid");

  idle_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !read_s1 |-> !bank_owner_read_valid)
  else $error("context bank valid without a read");

  // Traffic seen
  same_cycle_forward :
  cover property (@(posedge clk) disable iff (!rst_n) read_s1 && write_hit_s1);

  back_to_back_same_channel :
  cover property (@(posedge clk) disable iff (!rst_n)
      owner_bank_read ##1 owner_bank_read && owner_bank_read_channel == read_channel_s1);

endmodule

bind jd_ctx_bank jd_ctx_bank_checker #(
    .WIDTH       (WIDTH),
    .NUM_CHANNELS(NUM_CHANNELS),
    .CLEAR_WORD  (CLEAR_WORD)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .owner_bank_read         (owner_bank_read),
    .owner_bank_read_channel (owner_bank_read_channel),
    .bank_owner_read_data    (bank_owner_read_data),
    .bank_owner_read_valid   (read_word_valid_s1),
    .owner_bank_write        (owner_bank_write),
    .owner_bank_write_channel(owner_bank_write_channel),
    .owner_bank_write_data   (owner_bank_write_data),
    .ingress_ctx_clear       (ingress_ctx_clear)
);
