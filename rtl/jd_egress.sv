// Egress FIFO and output stream
module jd_egress
  import jd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Retiring passes from the demapper
    input egress_entry_t demapper_egress_entry,

    // Symbol stream
    output logic     [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata,
    output logic     [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser,
    output channel_t                       dmd_dec_tdest,
    output logic                           dmd_dec_tvalid,
    input  logic                           dec_dmd_tready,

    // Retirements and credits to the ingress
    output logic           egress_ingress_retire_valid,
    output channel_t       egress_ingress_retire_channel,
    output logic     [1:0] egress_ingress_credit_return,

    // Phase lock of each retired beat and the output count to the registers
    output logic     egress_regs_retire_valid,
    output channel_t egress_regs_retire_channel,
    output logic     egress_regs_retire_phase_lock,
    output logic     egress_regs_beat_sent
);

  localparam int unsigned BEAT_WIDTH = $bits(egress_beat_t);
  localparam int unsigned ADDRESS_WIDTH = $clog2(EGRESS_DEPTH);
  localparam int unsigned COUNT_WIDTH = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned OUTPUT_SLOTS = 2;

  typedef logic [ADDRESS_WIDTH-1:0] fifo_address_t;
  typedef logic [COUNT_WIDTH-1:0] fifo_count_t;

  // Input stage
  logic                             retire_s1;
  logic                             beat_valid_s1;
  egress_beat_t                     beat_s1;

  // RAM side
  fifo_address_t                    write_pointer;
  fifo_address_t                    read_pointer;
  fifo_count_t                      ram_count;
  logic                             ram_read;
  logic                             read_pending;
  logic          [  BEAT_WIDTH-1:0] ram_read_data;

  // Output register
  logic          [OUTPUT_SLOTS-1:0] output_valid;
  egress_beat_t                     output_beat      [OUTPUT_SLOTS];
  logic                             output_pop;
  logic                             land_slot;
  logic          [             1:0] output_after_pop;

  // Register the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_s1 <= 1'b0;
      beat_valid_s1 <= 1'b0;
    end else begin
      retire_s1 <= demapper_egress_entry.retire;
      beat_valid_s1 <= demapper_egress_entry.retire && demapper_egress_entry.beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (demapper_egress_entry.retire) begin
      beat_s1 <= demapper_egress_entry.beat;
    end
  end

  // Report the retirement
  assign egress_ingress_retire_valid = retire_s1;
  assign egress_ingress_retire_channel = beat_s1.tdest;
  assign egress_regs_retire_valid = beat_valid_s1;
  assign egress_regs_retire_channel = beat_s1.tdest;
  assign egress_regs_retire_phase_lock = beat_s1.tuser.phase_lock;

  // Store the beat
  jd_ram_1r1w #(
      .WIDTH(BEAT_WIDTH),
      .DEPTH(EGRESS_DEPTH)
  ) u_fifo_ram (
      .clk          (clk),
      .read_enable  (ram_read),
      .read_address (read_pointer),
      .read_data    (ram_read_data),
      .write_enable (beat_valid_s1),
      .write_address(write_pointer),
      .write_data   (beat_s1),
      .write_mask   ('1)
  );

  // Read when the output register has room for the word
  assign output_pop = dmd_dec_tvalid && dec_dmd_tready;
  assign output_after_pop = 2'(output_valid[0]) + 2'(output_valid[1]) - 2'(output_pop);
  assign ram_read = ram_count != '0 && 2'(output_after_pop) + 2'(read_pending) < 2'(OUTPUT_SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
    end else begin
      if (beat_valid_s1) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= read_pointer + 1'b1;
      end
      ram_count <= ram_count + fifo_count_t'(beat_valid_s1) - fifo_count_t'(ram_read);
      read_pending <= ram_read;
    end
  end

  // Shift out the head and land the word read last cycle
  assign land_slot = output_after_pop != 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid <= '0;
    end else begin
      output_valid[0] <= (output_pop ? output_valid[1] : output_valid[0])
          || (read_pending && !land_slot);
      output_valid[1] <= (output_pop ? 1'b0 : output_valid[1]) || (read_pending && land_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending && !land_slot) begin
      output_beat[0] <= ram_read_data;
    end else if (output_pop) begin
      output_beat[0] <= output_beat[1];
    end
    if (read_pending && land_slot) begin
      output_beat[1] <= ram_read_data;
    end
  end

  // Drive the stream from the head flop
  assign dmd_dec_tvalid = output_valid[0];
  assign dmd_dec_tdata  = output_beat[0].tdata;
  assign dmd_dec_tuser  = output_beat[0].tuser;
  assign dmd_dec_tdest  = output_beat[0].tdest;

  // Return credits and count beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_ingress_credit_return <= '0;
      egress_regs_beat_sent <= 1'b0;
    end else begin
      egress_ingress_credit_return <= 2'(retire_s1 && !beat_valid_s1) + 2'(output_pop);
      egress_regs_beat_sent <= output_pop;
    end
  end

endmodule
