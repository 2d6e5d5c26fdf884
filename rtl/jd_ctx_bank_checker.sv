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
    input logic                               owner_bank_write,
    input jd_pkg::channel_t                   owner_bank_write_channel,
    input logic                   [WIDTH-1:0] owner_bank_write_data,
    input jd_pkg::channel_clear_t             ingress_ctx_clear,
    input logic                               bank_ram_write,
    input jd_pkg::channel_t                   bank_ram_write_channel,
    input logic                   [WIDTH-1:0] bank_ram_write_data
);

  // Model arrays cover every channel code, so that a channel out of range is caught
  // by its assertion and never aliases.
  localparam int unsigned CHANNEL_CODES = 1 << jd_pkg::CHANNEL_WIDTH;

  logic [WIDTH-1:0] shadow_data[CHANNEL_CODES];
  logic [CHANNEL_CODES-1:0] shadow_written;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;
  logic write_hit_s1;
  logic clear_hit_s1;
  logic [WIDTH-1:0] expected_data_s1;

  int unsigned reset_cycles;
  logic in_sweep;
  logic sweep_row_due;

  logic wipe_waiting;
  jd_pkg::channel_t wipe_waiting_channel;
  logic wipe_landing;
  jd_pkg::channel_t wipe_landing_channel;
  int unsigned wipe_age;
  logic wipe_request;
  jd_pkg::channel_t wipe_request_channel;
  logic wipe_free_cycle;

  // Count the sweep cycles after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles <= 0;
    end else if (reset_cycles <= NUM_CHANNELS) begin
      reset_cycles <= reset_cycles + 1;
    end
  end

  assign in_sweep = reset_cycles < NUM_CHANNELS;
  assign sweep_row_due = reset_cycles >= 1 && reset_cycles <= NUM_CHANNELS;

  // Track the newest write of every channel since its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else begin
      if (owner_bank_write) begin
        shadow_written[owner_bank_write_channel] <= 1'b1;
        shadow_data[owner_bank_write_channel] <= owner_bank_write_data;
      end
      if (ingress_ctx_clear.valid) begin
        shadow_written[ingress_ctx_clear.channel] <= 1'b0;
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

  always_comb begin
    if (write_hit_s1) begin
      expected_data_s1 = owner_bank_write_data;
    end else if (clear_hit_s1 || !shadow_written[read_channel_s1]) begin
      expected_data_s1 = CLEAR_WORD;
    end else begin
      expected_data_s1 = shadow_data[read_channel_s1];
    end
  end

  // Follow each wipe to the first cycle without an owner write, and into the RAM a cycle later
  assign wipe_request = wipe_waiting || ingress_ctx_clear.valid;
  assign wipe_request_channel = wipe_waiting ? wipe_waiting_channel : ingress_ctx_clear.channel;
  assign wipe_free_cycle = !owner_bank_write && !in_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_waiting <= 1'b0;
      wipe_waiting_channel <= '0;
      wipe_landing <= 1'b0;
      wipe_landing_channel <= '0;
      wipe_age <= 0;
    end else begin
      wipe_landing <= wipe_request && wipe_free_cycle;
      wipe_landing_channel <= wipe_request_channel;
      wipe_waiting <= wipe_request && !wipe_free_cycle;
      wipe_waiting_channel <= wipe_request_channel;
      wipe_age <= wipe_waiting ? wipe_age + 1 : 1;
    end
  end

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
  newest_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> bank_owner_read_data == expected_data_s1)
  else begin
    $error("context bank channel %0d returned %h, expected %h", $sampled(read_channel_s1),
           $sampled(bank_owner_read_data), $sampled(expected_data_s1));
  end

  // Sweep after reset
  no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sweep |-> !owner_bank_read && !owner_bank_write && !ingress_ctx_clear.valid)
  else
    $error(
        "context bank accessed %0d cycles after reset, during its sweep", $sampled(reset_cycles)
    );

  sweep_clears_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_row_due |-> bank_ram_write && bank_ram_write_data == CLEAR_WORD
      && int'(bank_ram_write_channel) == reset_cycles - 1)
  else $error("context bank sweep missed row %0d", $sampled(reset_cycles) - 1);

  // Wipe after a clear
  clear_after_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_ctx_clear.valid |-> !wipe_waiting)
  else begin
    $error("context clear of channel %0d while the wipe of channel %0d waits",
           $sampled(ingress_ctx_clear.channel), $sampled(wipe_waiting_channel));
  end

  write_not_wiped_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_bank_write |-> !(ingress_ctx_clear.valid
      && ingress_ctx_clear.channel == owner_bank_write_channel)
      && !(wipe_waiting && wipe_waiting_channel == owner_bank_write_channel))
  else
    $error("context bank write of channel %0d before its wipe", $sampled(owner_bank_write_channel));

  wipe_takes_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_landing |-> bank_ram_write && bank_ram_write_channel == wipe_landing_channel
      && bank_ram_write_data == CLEAR_WORD)
  else begin
    $error("context bank wipe of channel %0d not written in its first free cycle",
           $sampled(wipe_landing_channel));
  end

  wipe_lands_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_waiting || wipe_landing |-> wipe_age < jd_pkg::CLEAR_SPAN)
  else begin
    $error("context bank wipe of channel %0d still out %0d cycles after its clear",
           $sampled(wipe_waiting ? wipe_waiting_channel : wipe_landing_channel), $sampled(
                                                                                     wipe_age));
  end

  // Traffic seen
  same_cycle_forward :
  cover property (@(posedge clk) disable iff (!rst_n) read_s1 && write_hit_s1);

  back_to_back_same_channel :
  cover property (@(posedge clk) disable iff (!rst_n)
      owner_bank_read ##1 owner_bank_read && owner_bank_read_channel == read_channel_s1);

  read_while_wipe_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      owner_bank_read && wipe_waiting && owner_bank_read_channel == wipe_waiting_channel);

  wipe_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) wipe_landing && wipe_age > 1);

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
    .owner_bank_write        (owner_bank_write),
    .owner_bank_write_channel(owner_bank_write_channel),
    .owner_bank_write_data   (owner_bank_write_data),
    .ingress_ctx_clear       (ingress_ctx_clear),
    .bank_ram_write          (ram_write_s1),
    .bank_ram_write_channel  (ram_write_channel_s1),
    .bank_ram_write_data     (ram_write_data_s1)
);
