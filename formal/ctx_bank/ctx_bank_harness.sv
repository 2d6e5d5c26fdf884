// Context bank proof harness
module ctx_bank_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               owner_bank_read,
    input jd_pkg::channel_t                   owner_bank_read_channel,
    input logic                               owner_bank_write,
    input jd_pkg::channel_t                   owner_bank_write_channel,
    input logic                   [WIDTH-1:0] owner_bank_write_data,
    input jd_pkg::channel_clear_t             ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = $clog2(NUM_CHANNELS);

  logic [WIDTH-1:0] bank_owner_read_data;
  logic bank_owner_read_valid;

  jd_ctx_bank #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (owner_bank_read),
      .owner_bank_read_channel (owner_bank_read_channel),
      .bank_owner_read_data    (bank_owner_read_data),
      .bank_owner_read_valid   (bank_owner_read_valid),
      .owner_bank_write        (owner_bank_write),
      .owner_bank_write_channel(owner_bank_write_channel),
      .owner_bank_write_data   (owner_bank_write_data),
      .ingress_ctx_clear       (ingress_ctx_clear)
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

  // Only channels the bank holds
  always_comb begin
    assume (int'(owner_bank_read_channel) < NUM_CHANNELS);
    assume (int'(owner_bank_write_channel) < NUM_CHANNELS);
    assume (int'(ingress_ctx_clear.channel) < NUM_CHANNELS);
  end

  // Abstract shadow: newest write per channel, then the clear
  logic [WIDTH-1:0] shadow_data[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] shadow_valid;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      read_s1 <= 1'b0;
    end else begin
      if (owner_bank_write) begin
        shadow_valid[owner_bank_write_channel[INDEX_WIDTH-1:0]] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        shadow_valid[ingress_ctx_clear.channel[INDEX_WIDTH-1:0]] <= 1'b0;
      end
      read_s1 <= owner_bank_read;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_bank_write) begin
      shadow_data[owner_bank_write_channel[INDEX_WIDTH-1:0]] <= owner_bank_write_data;
    end
    if (owner_bank_read) begin
      read_channel_s1 <= owner_bank_read_channel;
    end
  end

  // Expected word in the data cycle, with that cycle's write and clear
  logic write_hit_s1;
  logic clear_hit_s1;
  logic expected_valid_s1;
  logic [WIDTH-1:0] expected_data_s1;

  assign write_hit_s1 = owner_bank_write && (owner_bank_write_channel == read_channel_s1);
  assign clear_hit_s1 = ingress_ctx_clear.valid && (ingress_ctx_clear.channel == read_channel_s1);
  assign expected_valid_s1 = !clear_hit_s1
      && (write_hit_s1 || shadow_valid[read_channel_s1[INDEX_WIDTH-1:0]]);
  assign expected_data_s1 = write_hit_s1 ? owner_bank_write_data
      : shadow_data[read_channel_s1[INDEX_WIDTH-1:0]];

  // Newest value of the channel
  always_comb begin
    if (rst_n && read_s1) begin
      assert (bank_owner_read_valid == expected_valid_s1);
      assert (!expected_valid_s1 || bank_owner_read_data == expected_data_s1);
    end
    if (rst_n && !read_s1) begin
      assert (!bank_owner_read_valid);
    end
    if (rst_n && !bank_owner_read_valid) begin
      assert (bank_owner_read_data == '0);
    end
  end

endmodule
