// Per-symbol error queue
module jd_ctx_queue #(
    parameter int unsigned WIDTH = jd_pkg::LOOP_ERROR_WIDTH,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter int unsigned SLOTS = jd_pkg::ERROR_SLOTS,
    parameter int unsigned COUNT_WIDTH = jd_pkg::SYMBOL_COUNT_WIDTH
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     consumer_queue_read,
    input  jd_pkg::channel_t                         consumer_queue_channel,
    // Only the low count bits select a slot, and the checker reads the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   [COUNT_WIDTH-1:0] consumer_queue_count,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [      WIDTH-1:0] queue_consumer_error,
    input  logic                                     producer_queue_write,
    input  jd_pkg::channel_t                         producer_queue_channel,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   [COUNT_WIDTH-1:0] producer_queue_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [      WIDTH-1:0] producer_queue_error,
    input  jd_pkg::channel_clear_t                   ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned SLOT_WIDTH = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned ROW_WIDTH = SLOTS * WIDTH;

  if ((SLOTS & (SLOTS - 1)) != 0 || SLOTS < 2) begin : g_slots_check
    $error("jd_ctx_queue needs a power-of-two SLOTS of at least 2");
  end

  // A wipe lands by CONTEXT_WRITE_LATEST + 1 cycles after its clear, before the next clear
  if (jd_pkg::CONTEXT_WRITE_LATEST + 1 >= jd_pkg::CLEAR_SPAN) begin : g_clear_span_check
    $error("jd_ctx_queue needs CONTEXT_WRITE_LATEST + 1 below CLEAR_SPAN");
  end

  logic [SLOT_WIDTH-1:0] read_slot;
  logic [SLOT_WIDTH-1:0] write_slot;

  logic sweep_active;
  logic [INDEX_WIDTH-1:0] sweep_index;
  logic sweep_last;

  logic wipe_pending;
  jd_pkg::channel_t wipe_channel;
  logic wipe_request;
  jd_pkg::channel_t wipe_request_channel;
  logic wipe_stage;

  logic producer_stage;
  logic stage_write;
  jd_pkg::channel_t stage_channel;
  logic ram_write_s1;
  logic ram_write_row_s1;
  jd_pkg::channel_t ram_write_channel_s1;
  logic [SLOT_WIDTH-1:0] ram_write_slot_s1;
  logic [WIDTH-1:0] ram_write_error_s1;
  logic [ROW_WIDTH-1:0] ram_write_data_s1;
  logic [SLOTS-1:0][WIDTH-1:0] ram_write_mask_s1;

  logic read_hits_wipe;
  logic read_hits_ram_write;
  logic forward_hit_s1;
  logic [WIDTH-1:0] forward_error_s1;
  logic [SLOT_WIDTH-1:0] read_slot_s1;
  logic [SLOTS-1:0][WIDTH-1:0] ram_read_row_s1;

  // Address one row per channel, one slot per symbol
  assign read_slot  = consumer_queue_count[SLOT_WIDTH-1:0];
  assign write_slot = producer_queue_count[SLOT_WIDTH-1:0];

  // Sweep zero rows into the RAM after reset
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

  // Hold a clear until a cycle without a producer write
  assign wipe_request = wipe_pending || ingress_ctx_clear.valid;
  assign wipe_request_channel = wipe_pending ? wipe_channel : ingress_ctx_clear.channel;
  assign wipe_stage = wipe_request && !producer_queue_write && !sweep_active;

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

  // Stage the sweep, the producer write or the wipe ahead of the RAM
  assign producer_stage = producer_queue_write && !sweep_active;
  assign stage_write = sweep_active || producer_queue_write || wipe_request;

  always_comb begin
    if (sweep_active) begin
      stage_channel = jd_pkg::channel_t'(sweep_index);
    end else if (producer_queue_write) begin
      stage_channel = producer_queue_channel;
    end else begin
      stage_channel = wipe_request_channel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_s1 <= 1'b0;
    end else begin
      ram_write_s1 <= stage_write;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_write) begin
      ram_write_row_s1 <= !producer_stage;
      ram_write_channel_s1 <= stage_channel;
    end
    if (producer_stage) begin
      ram_write_slot_s1  <= write_slot;
      ram_write_error_s1 <= producer_queue_error;
    end
  end

  // Write the error into its slot, or zero into the whole row
  assign ram_write_data_s1 = {SLOTS{ram_write_error_s1 & {WIDTH{!ram_write_row_s1}}}};

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      ram_write_mask_s1[k] = {WIDTH{ram_write_row_s1 || (ram_write_slot_s1 == SLOT_WIDTH'(k))}};
    end
  end

  jd_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(NUM_CHANNELS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (consumer_queue_read),
      .read_address (consumer_queue_channel[INDEX_WIDTH-1:0]),
      .read_data    (ram_read_row_s1),
      .write_enable (ram_write_s1),
      .write_address(ram_write_channel_s1[INDEX_WIDTH-1:0]),
      .write_data   (ram_write_data_s1),
      .write_mask   (ram_write_mask_s1)
  );

  // Match the read against the waiting wipe and the staged write
  assign read_hits_wipe = wipe_pending && (wipe_channel == consumer_queue_channel);
  assign read_hits_ram_write = ram_write_s1 && (ram_write_channel_s1 == consumer_queue_channel)
      && (ram_write_row_s1 || (ram_write_slot_s1 == read_slot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_s1 <= 1'b0;
    end else if (consumer_queue_read) begin
      forward_hit_s1 <= read_hits_wipe || read_hits_ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (consumer_queue_read) begin
      read_slot_s1 <= read_slot;
    end
    if (consumer_queue_read && (read_hits_wipe || read_hits_ram_write)) begin
      forward_error_s1 <= (read_hits_wipe || ram_write_row_s1) ? '0 : ram_write_error_s1;
    end
  end

  // Pick the slot of the read from the row
  assign queue_consumer_error = forward_hit_s1 ? forward_error_s1 : ram_read_row_s1[read_slot_s1];

endmodule
