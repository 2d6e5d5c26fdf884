// Context bank with forwarding
module jd_ctx_bank #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter logic [WIDTH-1:0] CLEAR_WORD = '0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               owner_bank_read,
    input  jd_pkg::channel_t                   owner_bank_read_channel,
    output logic                   [WIDTH-1:0] bank_owner_read_data,
    input  logic                               owner_bank_write,
    input  jd_pkg::channel_t                   owner_bank_write_channel,
    input  logic                   [WIDTH-1:0] owner_bank_write_data,
    input  jd_pkg::channel_clear_t             ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // A wipe lands by CONTEXT_WRITE_LATEST + 1 cycles after its clear, before the next clear
  if (jd_pkg::CONTEXT_WRITE_LATEST + 1 >= jd_pkg::CLEAR_SPAN) begin : g_clear_span_check
    $error("jd_ctx_bank needs CONTEXT_WRITE_LATEST + 1 below CLEAR_SPAN");
  end

  logic sweep_active;
  logic [INDEX_WIDTH-1:0] sweep_index;
  logic sweep_last;

  logic wipe_pending;
  jd_pkg::channel_t wipe_channel;
  logic wipe_request;
  jd_pkg::channel_t wipe_request_channel;
  logic wipe_stage;

  logic stage_write;
  jd_pkg::channel_t stage_channel;
  logic [WIDTH-1:0] stage_data;
  logic ram_write_s1;
  jd_pkg::channel_t ram_write_channel_s1;
  logic [WIDTH-1:0] ram_write_data_s1;
  logic [WIDTH-1:0] ram_read_data_s1;

  logic read_hits_owner_write;
  logic read_hits_wipe;
  logic read_hits_ram_write;
  jd_pkg::channel_t read_channel_s1;
  logic forward_hit_s1;
  logic [WIDTH-1:0] forward_data_s1;
  logic late_write_hit_s1;
  logic late_clear_hit_s1;

  // Sweep the clear word into every row after reset
  assign sweep_last = sweep_index == INDEX_WIDTH'(NUM_CHANNELS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_index  <= '0;
    end else if (sweep_active) begin
      sweep_active <= !sweep_last;
      sweep_index  <= sweep_index + 1'b1;
    end
  end

  // Hold a clear until a cycle without an owner write
  assign wipe_request = wipe_pending || ingress_ctx_clear.valid;
  assign wipe_request_channel = wipe_pending ? wipe_channel : ingress_ctx_clear.channel;
  assign wipe_stage = wipe_request && !owner_bank_write && !sweep_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_pending <= 1'b0;
    end else if (wipe_request) begin
      wipe_pending <= !wipe_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_ctx_clear.valid && !wipe_pending) begin
      wipe_channel <= ingress_ctx_clear.channel;
    end
  end

  // Stage the sweep, the owner write or the wipe ahead of the RAM
  assign stage_write = sweep_active || owner_bank_write || wipe_request;

  always_comb begin
    if (sweep_active) begin
      stage_channel = jd_pkg::channel_t'(sweep_index);
    end else if (owner_bank_write) begin
      stage_channel = owner_bank_write_channel;
    end else begin
      stage_channel = wipe_request_channel;
    end
  end

  assign stage_data = (owner_bank_write && !sweep_active) ? owner_bank_write_data : CLEAR_WORD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_s1 <= 1'b0;
    end else begin
      ram_write_s1 <= stage_write;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_write) begin
      ram_write_channel_s1 <= stage_channel;
      ram_write_data_s1 <= stage_data;
    end
  end

  jd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(NUM_CHANNELS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (owner_bank_read),
      .read_address (owner_bank_read_channel[INDEX_WIDTH-1:0]),
      .read_data    (ram_read_data_s1),
      .write_enable (ram_write_s1),
      .write_address(ram_write_channel_s1[INDEX_WIDTH-1:0]),
      .write_data   (ram_write_data_s1),
      .write_mask   ('1)
  );

  // Match the read against writes and wipes the RAM does not hold yet
  assign read_hits_owner_write = owner_bank_write
      && (owner_bank_write_channel == owner_bank_read_channel);
  assign read_hits_wipe = (ingress_ctx_clear.valid
      && (ingress_ctx_clear.channel == owner_bank_read_channel))
      || (wipe_pending && (wipe_channel == owner_bank_read_channel));
  assign read_hits_ram_write = ram_write_s1 && (ram_write_channel_s1 == owner_bank_read_channel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_s1 <= 1'b0;
    end else if (owner_bank_read) begin
      forward_hit_s1 <= read_hits_owner_write || read_hits_wipe || read_hits_ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_bank_read) begin
      read_channel_s1 <= owner_bank_read_channel;
    end
    if (owner_bank_read && (read_hits_owner_write || read_hits_wipe || read_hits_ram_write)) begin
      if (read_hits_owner_write) begin
        forward_data_s1 <= owner_bank_write_data;
      end else if (read_hits_wipe) begin
        forward_data_s1 <= CLEAR_WORD;
      end else begin
        forward_data_s1 <= ram_write_data_s1;
      end
    end
  end

  // Merge a write or clear of the data cycle, newest first
  assign late_write_hit_s1 = owner_bank_write && (owner_bank_write_channel == read_channel_s1);
  assign late_clear_hit_s1 = ingress_ctx_clear.valid
      && (ingress_ctx_clear.channel == read_channel_s1);

  always_comb begin
    if (late_write_hit_s1) begin
      bank_owner_read_data = owner_bank_write_data;
    end else if (late_clear_hit_s1) begin
      bank_owner_read_data = CLEAR_WORD;
    end else if (forward_hit_s1) begin
      bank_owner_read_data = forward_data_s1;
    end else begin
      bank_owner_read_data = ram_read_data_s1;
    end
  end

endmodule
