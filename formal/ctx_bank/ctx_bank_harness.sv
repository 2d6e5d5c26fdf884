// Context bank proof harness
module ctx_bank_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter logic [WIDTH-1:0] CLEAR_WORD = WIDTH'(32'h5a3c_96c3),
    parameter int unsigned CLEAR_SPAN = jd_pkg::CLEAR_SPAN,
    parameter int unsigned WRITE_LATEST = jd_pkg::CONTEXT_WRITE_LATEST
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
  localparam int unsigned COUNTER_WIDTH = 8;

  logic [WIDTH-1:0] bank_owner_read_data;

  jd_ctx_bank #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLEAR_WORD  (CLEAR_WORD)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (owner_bank_read),
      .owner_bank_read_channel (owner_bank_read_channel),
      .bank_owner_read_data    (bank_owner_read_data),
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

  // Follow each wipe to the first cycle without an owner write, and into the RAM a cycle later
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
  assign wipe_free_cycle = !owner_bank_write && !in_sweep;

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
  // whose wipe waits, and a cycle without an owner write by the latest write offset
  always_comb begin
    if (rst_n && in_sweep) begin
      assume (!owner_bank_read && !owner_bank_write && !ingress_ctx_clear.valid);
    end
    if (rst_n && ingress_ctx_clear.valid && clear_seen) begin
      assume (clear_gap >= COUNTER_WIDTH'(CLEAR_SPAN));
    end
    if (rst_n && owner_bank_write) begin
      assume (!(ingress_ctx_clear.valid && ingress_ctx_clear.channel == owner_bank_write_channel));
      assume (!(wipe_waiting && wipe_waiting_channel == owner_bank_write_channel));
    end
    if (rst_n && wipe_waiting && wipe_age >= COUNTER_WIDTH'(WRITE_LATEST)) begin
      assume (!owner_bank_write);
    end
  end

  // Abstract shadow: newest write per channel since its clear
  logic [WIDTH-1:0] shadow_data[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] shadow_written;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written <= '0;
      read_s1 <= 1'b0;
    end else begin
      if (owner_bank_write) begin
        shadow_written[owner_bank_write_channel[INDEX_WIDTH-1:0]] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        shadow_written[ingress_ctx_clear.channel[INDEX_WIDTH-1:0]] <= 1'b0;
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
  logic [WIDTH-1:0] expected_data_s1;

  assign write_hit_s1 = owner_bank_write && (owner_bank_write_channel == read_channel_s1);
  assign clear_hit_s1 = ingress_ctx_clear.valid && (ingress_ctx_clear.channel == read_channel_s1);

  always_comb begin
    if (write_hit_s1) begin
      expected_data_s1 = owner_bank_write_data;
    end else if (clear_hit_s1 || !shadow_written[read_channel_s1[INDEX_WIDTH-1:0]]) begin
      expected_data_s1 = CLEAR_WORD;
    end else begin
      expected_data_s1 = shadow_data[read_channel_s1[INDEX_WIDTH-1:0]];
    end
  end

  // Newest value of the channel, and every wipe written in its first free cycle and in time
  always_comb begin
    if (rst_n && read_s1) begin
      assert (bank_owner_read_data == expected_data_s1);
    end
    if (rst_n) begin
      assert (u_bank.wipe_pending == wipe_waiting);
      assert (!wipe_waiting || u_bank.wipe_channel == wipe_waiting_channel);
      assert (!(wipe_waiting || wipe_landing) || wipe_age < COUNTER_WIDTH'(CLEAR_SPAN));
    end
    if (rst_n && wipe_landing) begin
      assert (u_bank.ram_write_s1 && u_bank.ram_write_channel_s1 == wipe_landing_channel
              && u_bank.ram_write_data_s1 == CLEAR_WORD);
    end
  end

  // Reach a read in a wipe's wait, a wipe that waited, and a written word read back
  always_comb begin
    cover (rst_n && owner_bank_read && wipe_waiting
           && owner_bank_read_channel == wipe_waiting_channel);
    cover (rst_n && wipe_landing && wipe_age >= COUNTER_WIDTH'(3));
    cover (rst_n && read_s1 && !write_hit_s1 && shadow_written[read_channel_s1[INDEX_WIDTH-1:0]]
           && bank_owner_read_data != CLEAR_WORD);
    cover (rst_n && read_s1 && clear_seen && bank_owner_read_data == CLEAR_WORD);
  end

endmodule
