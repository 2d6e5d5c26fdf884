// Hold buffer checker
module jd_hold_buffer_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                 clk,
    input logic                                 rst_n,
    input output_pass_t                         snr_hold_pass_s24,
    input held_pass_t                           hold_demapper_pass_s29,
    input output_status_t                       hold_regs_status_s26,
    input hold_ctx_t                            context_s26,
    input logic                                 access_s26,
    input logic                                 write_s26,
    input logic                                 read_s26,
    input logic           [HOLD_FILL_WIDTH-1:0] write_slot_s26,
    input logic           [HOLD_FILL_WIDTH-1:0] read_slot_s26,
    input logic                                 ram_enable_0,
    input logic                                 ram_enable_1,
    input logic                                 ram_write_0,
    input logic                                 ram_write_1
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned READ_TO_OUTPUT = 3;
  localparam int unsigned STATUS_DELAY = 2;

  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     accessed;
  } trace_t;

  logic access_s24;
  trace_t trace_s24;
  trace_t [HOLD_LATENCY:1] trace;
  logic [READ_TO_OUTPUT:1] read_trace;

  assign access_s24 = snr_hold_pass_s24.valid
      && (snr_hold_pass_s24.drain || snr_hold_pass_s24.strobe);

  // Delay the input passes and the reads to their outputs
  assign trace_s24 = '{
          valid: snr_hold_pass_s24.valid,
          channel: snr_hold_pass_s24.channel,
          accessed: access_s24
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace <= '0;
      read_trace <= '0;
    end else begin
      trace <= {trace[HOLD_LATENCY-1:1], trace_s24};
      read_trace <= {read_trace[READ_TO_OUTPUT-1:1], read_s26};
    end
  end

  // Deliver every pass after the unit's latency
  output_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_demapper_pass_s29.valid == trace[HOLD_LATENCY].valid
      && (!hold_demapper_pass_s29.valid
      || hold_demapper_pass_s29.channel == trace[HOLD_LATENCY].channel))
  else $error("hold buffer output pass is not its input pass delayed by %0d", HOLD_LATENCY);

  // Keep the fill count and the write slot inside the ring
  fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_s26 |-> context_s26.fill <= HOLD_FILL_WIDTH'(HOLD_DEPTH)
      && context_s26.write_slot <= HOLD_FILL_WIDTH'(HOLD_DEPTH))
  else $error("hold buffer fill count or write slot outside the ring");

  // Touch each bank once per cycle, the write and the read in different banks
  banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(write_s26 && read_s26) || write_slot_s26[0] != read_slot_s26[0])
      && !(ram_write_0 && ram_write_1) && !(write_s26 && !access_s26)
      && !(read_s26 && !access_s26))
  else $error("hold buffer read and write of one pass share a bank");

  // Emit a beat only for a read, and a read only when symbols are held
  beat_from_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_demapper_pass_s29.beat_valid
      == (read_trace[READ_TO_OUTPUT] && hold_demapper_pass_s29.valid))
  else $error("hold buffer beat without a read or a read without a beat");

  // Report the hold state for symbol and drain passes only
  status_on_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_regs_status_s26.valid == trace[STATUS_DELAY].accessed)
  else $error("hold status without a symbol or drain pass");

endmodule

bind jd_hold_buffer jd_hold_buffer_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .snr_hold_pass_s24     (snr_hold_pass_s24),
    .hold_demapper_pass_s29(hold_demapper_pass_s29),
    .hold_regs_status_s26  (hold_regs_status_s26),
    .context_s26           (context_s26),
    .access_s26            (access_s26),
    .write_s26             (write_s26),
    .read_s26              (read_s26),
    .write_slot_s26        (write_slot_s26),
    .read_slot_s26         (read_slot_s26),
    .ram_enable_0          (ram_enable_s27[0]),
    .ram_enable_1          (ram_enable_s27[1]),
    .ram_write_0           (ram_write_s27[0]),
    .ram_write_1           (ram_write_s27[1])
);
