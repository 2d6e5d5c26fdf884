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

  logic [INDEX_WIDTH-1:0] read_index;
  logic [SLOT_WIDTH-1:0] read_slot;
  logic [INDEX_WIDTH-1:0] write_index;
  logic [SLOT_WIDTH-1:0] write_slot;
  logic [INDEX_WIDTH-1:0] clear_index;
  logic [ROW_WIDTH-1:0] write_row;
  logic [SLOTS-1:0][WIDTH-1:0] write_row_mask;
  logic [NUM_CHANNELS-1:0][SLOTS-1:0] slot_valid;
  logic [NUM_CHANNELS-1:0][SLOTS-1:0] slot_valid_next;
  logic read_valid_s1;
  logic [SLOT_WIDTH-1:0] read_slot_s1;
  logic [SLOTS-1:0][WIDTH-1:0] ram_read_row_s1;

  // Address one row per channel, one slot per symbol
  assign read_index  = consumer_queue_channel[INDEX_WIDTH-1:0];
  assign read_slot   = consumer_queue_count[SLOT_WIDTH-1:0];
  assign write_index = producer_queue_channel[INDEX_WIDTH-1:0];
  assign write_slot  = producer_queue_count[SLOT_WIDTH-1:0];
  assign clear_index = ingress_ctx_clear.channel[INDEX_WIDTH-1:0];

  // Write the error into its slot of the row
  assign write_row   = {SLOTS{producer_queue_error}};

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      write_row_mask[k] = {WIDTH{write_slot == SLOT_WIDTH'(k)}};
    end
  end

  jd_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(NUM_CHANNELS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (consumer_queue_read),
      .read_address (read_index),
      .read_data    (ram_read_row_s1),
      .write_enable (producer_queue_write),
      .write_address(write_index),
      .write_data   (write_row),
      .write_mask   (write_row_mask)
  );

  // Mark written slots, then apply the clear
  always_comb begin
    slot_valid_next = slot_valid;
    if (producer_queue_write) begin
      slot_valid_next[write_index][write_slot] = 1'b1;
    end
    if (ingress_ctx_clear.valid) begin
      slot_valid_next[clear_index] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else if (producer_queue_write || ingress_ctx_clear.valid) begin
      slot_valid <= slot_valid_next;
    end
  end

  // Sample the slot state of the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= consumer_queue_read && slot_valid[read_index][read_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (consumer_queue_read) begin
      read_slot_s1 <= read_slot;
    end
  end

  // Pick the slot of the read from the row
  assign queue_consumer_error = ram_read_row_s1[read_slot_s1] & {WIDTH{read_valid_s1}};

endmodule
