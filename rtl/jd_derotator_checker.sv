// Derotator checker
module jd_derotator_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                clk,
    input logic                rst_n,
    input symbol_pass_t        timing_derotator_pass_s0,
    input rotated_pass_t       derotator_symbol_pass_s10,
    input freq_integrator_t    derotator_detector_freq_s10,
    input freq_handoff_write_t freq_derotator_handoff,
    input logic                bank_read,
    input channel_t            bank_read_channel,
    input logic                queue_read,
    input logic                freq_slot_read,
    input logic                step_slot_read,
    input logic                bank_write,
    input channel_t            bank_write_channel,
    input logic                handoff_slot_write
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WARM_CYCLES = DEROTATOR_LATENCY + 1;

  logic symbol_s0;
  logic [$clog2(WARM_CYCLES+1)-1:0] warm_count;
  logic warm;

  assign symbol_s0 = timing_derotator_pass_s0.valid && timing_derotator_pass_s0.strobe
      && !timing_derotator_pass_s0.drain;

  // Count cycles since reset so that $past looks at defined values only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign warm = (warm_count == $bits(warm_count)'(WARM_CYCLES));

  // Read context only for symbol passes
  reads_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_read == symbol_s0) && (queue_read == symbol_s0) && (freq_slot_read == symbol_s0)
      && (step_slot_read == symbol_s0) && (!symbol_s0
      || bank_read_channel == timing_derotator_pass_s0.channel))
  else $error("derotator reads context on a pass that carries no symbol");

  // Write back four cycles after each read, to the same channel
  bank_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) bank_write == $past(
      bank_read, 4
  ) && (!bank_write || bank_write_channel == $past(
      bank_read_channel, 4
  )))
  else $error("derotator bank write does not follow its read by four cycles");

  // Delay every pass by ten cycles, changing only its symbol
  output_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      derotator_symbol_pass_s10.valid == $past(
      timing_derotator_pass_s0.valid, DEROTATOR_LATENCY
  ) && (!derotator_symbol_pass_s10.valid || (derotator_symbol_pass_s10.channel == $past(
      timing_derotator_pass_s0.channel, DEROTATOR_LATENCY
  ) && derotator_symbol_pass_s10.symbol_count == $past(
      timing_derotator_pass_s0.symbol_count, DEROTATOR_LATENCY
  ) && derotator_symbol_pass_s10.strobe == $past(
      timing_derotator_pass_s0.strobe, DEROTATOR_LATENCY
  ) && derotator_symbol_pass_s10.drain == $past(
      timing_derotator_pass_s0.drain, DEROTATOR_LATENCY
  ))))
  else $error("derotator output pass is not its input pass delayed by %0d", DEROTATOR_LATENCY);

  // Send passes without a symbol out with zeros
  idle_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      derotator_symbol_pass_s10.valid
      && !(derotator_symbol_pass_s10.strobe && !derotator_symbol_pass_s10.drain)
      |-> derotator_symbol_pass_s10.symbol == '0 && derotator_detector_freq_s10 == '0)
  else $error("derotator pass without a symbol leaves with a nonzero symbol or frequency");

  // Pass each handoff to its slot one cycle later
  handoff_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) handoff_slot_write == $past(
      freq_derotator_handoff.valid
  ))
  else $error("frequency handoff lost or duplicated on its way to the slot");

endmodule

bind jd_derotator jd_derotator_checker u_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .timing_derotator_pass_s0   (timing_derotator_pass_s0),
    .derotator_symbol_pass_s10  (derotator_symbol_pass_s10),
    .derotator_detector_freq_s10(derotator_detector_freq_s10),
    .freq_derotator_handoff     (freq_derotator_handoff),
    .bank_read                  (u_bank.owner_bank_read),
    .bank_read_channel          (u_bank.owner_bank_read_channel),
    .queue_read                 (u_queue.consumer_queue_read),
    .freq_slot_read             (u_freq_slot.consumer_slot_read),
    .step_slot_read             (u_step_slot.consumer_slot_read),
    .bank_write                 (u_bank.owner_bank_write),
    .bank_write_channel         (u_bank.owner_bank_write_channel),
    .handoff_slot_write         (u_freq_slot.producer_slot_write)
);
