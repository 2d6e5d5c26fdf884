// Derotator checker
module jd_derotator_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input symbol_pass_t                              timing_derotator_pass_s0,
    input rotated_pass_t                             derotator_symbol_pass_s10,
    input freq_integrator_t                          derotator_detector_freq_s10,
    input derotator_status_t                         derotator_registers_status_s10,
    input freq_handoff_write_t                       freq_derotator_handoff,
    input update_write_t                             frame_derotator_update,
    input channel_clear_t                            ingress_ctx_clear,
    input logic                                      bank_read,
    input channel_t                                  bank_read_channel,
    input derotator_ctx_t                            bank_read_data,
    input logic                                      queue_read,
    input logic                                      update_slot_read,
    input logic                                      update_slot_due,
    input update_value_t                             update_slot_value,
    input logic                                      bank_write,
    input channel_t                                  bank_write_channel,
    input derotator_ctx_t                            bank_write_data,
    input logic                                      handoff_store_write,
    input channel_t                                  handoff_store_channel,
    input logic                                      increment_store_write,
    input logic signed         [IQ_CORDIC_WIDTH-1:0] image_x_s9,
    input logic signed         [IQ_CORDIC_WIDTH-1:0] image_y_s9
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WARM_CYCLES = DEROTATOR_LATENCY + 1;
  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned READ_TO_WRITE = WRITE_DELAY - 1;
  // The frame sync writes the update slot and the store at its Y13
  localparam int unsigned FRAME_UPDATE_STAGE = 13;
  localparam int unsigned STORE_MIN_AGE = UPDATE_LEAD_SYMBOLS * MIN_SPACING - FRAME_UPDATE_STAGE;
  localparam int unsigned CYCLE_WIDTH = 32;

  typedef logic [CYCLE_WIDTH-1:0] cycle_t;

  logic symbol_s0;
  logic disabled_s0;
  logic [$clog2(WARM_CYCLES+1)-1:0] warm_count;
  logic warm;

  logic enable_s1;
  channel_t channel_s1;
  iq_coeff_t read_coeff_s1;
  logic increment_due_s1;
  logic store_due_s1;

  cycle_t now;
  logic store_written[NUM_CHANNELS];
  logic store_from_increment[NUM_CHANNELS];
  cycle_t store_cycle[NUM_CHANNELS];
  cycle_t slot_cycle[NUM_CHANNELS];
  logic store_age_kept;
  logic increment_store_kept;
  logic handoff_store_kept;
  logic store_writer_kept;

  assign symbol_s0 = timing_derotator_pass_s0.valid && timing_derotator_pass_s0.strobe
      && !timing_derotator_pass_s0.drain;
  assign disabled_s0 = symbol_s0 && !timing_derotator_pass_s0.configuration.iq_enable;

  // Count cycles since reset so that $past looks at defined values only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign warm = (warm_count == $bits(warm_count)'(WARM_CYCLES));

  // Keep the read side of each symbol pass for its data cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_s1  <= 1'b0;
      channel_s1 <= '0;
    end else begin
      enable_s1  <= timing_derotator_pass_s0.configuration.iq_enable;
      channel_s1 <= timing_derotator_pass_s0.channel;
    end
  end

  assign read_coeff_s1 = bank_read_data.coeff;
  assign increment_due_s1 = update_slot_due && (update_slot_value.kind == UPDATE_INCREMENT);
  assign store_due_s1 = update_slot_due && ((update_slot_value.kind == UPDATE_INCREMENT)
      || (update_slot_value.kind == UPDATE_HANDOFF));

  // Note the last store write and slot write of every channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        store_written[channel] <= 1'b0;
      end
    end else begin
      now <= now + 1'b1;
      if (handoff_store_write) begin
        store_written[handoff_store_channel] <= 1'b1;
        store_from_increment[handoff_store_channel] <= 1'b0;
        store_cycle[handoff_store_channel] <= now;
      end
      if (increment_store_write) begin
        store_written[frame_derotator_update.channel] <= 1'b1;
        store_from_increment[frame_derotator_update.channel] <= 1'b1;
        store_cycle[frame_derotator_update.channel] <= now;
      end
      if (frame_derotator_update.valid) begin
        slot_cycle[frame_derotator_update.channel] <= now;
      end
      if (ingress_ctx_clear.valid) begin
        store_written[ingress_ctx_clear.channel] <= 1'b0;
      end
    end
  end

  // Judge the store word that a due update read in the cycle before
  assign store_age_kept = store_written[channel_s1]
      && (now - 1'b1 - store_cycle[channel_s1] >= cycle_t'(STORE_MIN_AGE));
  assign increment_store_kept = store_from_increment[channel_s1]
      && (store_cycle[channel_s1] == slot_cycle[channel_s1]);
  assign handoff_store_kept = !store_from_increment[channel_s1]
      && (store_cycle[channel_s1] <= slot_cycle[channel_s1]);
  assign store_writer_kept = store_written[channel_s1]
      && (increment_due_s1 ? increment_store_kept : handoff_store_kept);

  // Read context only for symbol passes
  reads_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_read == symbol_s0) && (queue_read == symbol_s0) && (update_slot_read == symbol_s0)
      && (!symbol_s0 || bank_read_channel == timing_derotator_pass_s0.channel))
  else $error("derotator reads context on a pass that carries no symbol");

  // Write back four cycles after each read, to the same channel
  bank_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) bank_write == $past(
      bank_read, WRITE_DELAY
  ) && (!bank_write || bank_write_channel == $past(
      bank_read_channel, WRITE_DELAY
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
      |-> derotator_symbol_pass_s10.symbol == '0 && derotator_detector_freq_s10 == '0
      && !derotator_registers_status_s10.valid)
  else $error("derotator pass without a symbol leaves with a nonzero symbol, frequency or status");

  // Pass each handoff to the store one cycle later
  handoff_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) handoff_store_write == $past(
      freq_derotator_handoff.valid
  ))
  else $error("frequency handoff lost or duplicated on its way to the update store");

  // Report one corrected symbol per symbol pass
  iq_one_output_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      derotator_registers_status_s10.valid == $past(
      symbol_s0, DEROTATOR_LATENCY
  ) && (!derotator_registers_status_s10.valid ||
        (derotator_symbol_pass_s10.valid && derotator_symbol_pass_s10.strobe &&
         !derotator_symbol_pass_s10.drain && derotator_registers_status_s10.channel ==
         derotator_symbol_pass_s10.channel && derotator_symbol_pass_s10.channel == $past(
      timing_derotator_pass_s0.channel, DEROTATOR_LATENCY
  ) && derotator_symbol_pass_s10.symbol_count == $past(
      timing_derotator_pass_s0.symbol_count, DEROTATOR_LATENCY
  ))))
  else $error("derotator symbol pass without exactly one corrected symbol and status");

  // Change the coefficient only by a due increment or by the zero of a disabled pass
  iq_coefficient_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      bank_write |-> bank_write_data.coeff == $past(
      read_coeff_s1, READ_TO_WRITE
  ) || $past(
      increment_due_s1, READ_TO_WRITE
  ) || (bank_write_data.coeff == '0 && !$past(
      enable_s1, READ_TO_WRITE
  )))
  else $error("derotator coefficient changes without a due increment");

  // Zero the coefficient and the image of a disabled pass
  iq_disabled_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) (!$past(
      disabled_s0, WRITE_DELAY
  ) || bank_write_data.coeff == '0) && (!$past(
      disabled_s0, DEROTATOR_LATENCY - 1
  ) || (image_x_s9 == '0 && image_y_s9 == '0)) && (!$past(
      disabled_s0, DEROTATOR_LATENCY
  ) || derotator_registers_status_s10.coeff == '0))
  else $error("derotator pass with the corrector disabled uses a nonzero coefficient");

  // Read a store word only once it has settled
  update_store_age :
  assert property (@(posedge clk) disable iff (!rst_n) store_due_s1 |-> store_age_kept)
  else $error("derotator update store read less than %0d cycles after its write", STORE_MIN_AGE);

  // Keep the store word of a pending update until its read
  update_store_single_write :
  assert property (@(posedge clk) disable iff (!rst_n) store_due_s1 |-> store_writer_kept)
  else $error("derotator update store written again before the update that uses it");

  // Never write one channel's store word from both ports at once
  update_store_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handoff_store_write && increment_store_write
      && handoff_store_channel == frame_derotator_update.channel))
  else $error("derotator update store written by the handoff and an increment in one cycle");

endmodule

bind jd_derotator jd_derotator_checker u_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .timing_derotator_pass_s0      (timing_derotator_pass_s0),
    .derotator_symbol_pass_s10     (derotator_symbol_pass_s10),
    .derotator_detector_freq_s10   (derotator_detector_freq_s10),
    .derotator_registers_status_s10(derotator_registers_status_s10),
    .freq_derotator_handoff        (freq_derotator_handoff),
    .frame_derotator_update        (frame_derotator_update),
    .ingress_ctx_clear             (ingress_ctx_clear),
    .bank_read                     (u_bank.owner_bank_read),
    .bank_read_channel             (u_bank.owner_bank_read_channel),
    .bank_read_data                (u_bank.bank_owner_read_data),
    .queue_read                    (u_queue.consumer_queue_read),
    .update_slot_read              (u_update_slot.consumer_slot_read),
    .update_slot_due               (u_update_slot.slot_consumer_due),
    .update_slot_value             (u_update_slot.slot_consumer_value),
    .bank_write                    (u_bank.owner_bank_write),
    .bank_write_channel            (u_bank.owner_bank_write_channel),
    .bank_write_data               (u_bank.owner_bank_write_data),
    .handoff_store_write           (handoff_write),
    .handoff_store_channel         (handoff_channel),
    .increment_store_write         (increment_write),
    .image_x_s9                    (correct_cordic_image_x_s9),
    .image_y_s9                    (correct_cordic_image_y_s9)
);
