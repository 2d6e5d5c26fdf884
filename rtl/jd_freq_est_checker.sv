// Frequency estimator checker
module jd_freq_est_checker
  import jd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input rotated_pass_t       derotator_freq_pass_s10,
    input frame_flags_t        frame_freq_flags_s10,
    input logic                frame_freq_accumulate_s10,
    input logic                frame_freq_clear_s10,
    input logic                frame_freq_handoff_s10,
    input logic                frame_freq_found_s11,
    input logic                frame_freq_keep_s11,
    input logic                detector_freq_locked_s12,
    input union_freq_t         bank_freq_data_s10,
    input logic                freq_bank_write_s14,
    input union_freq_t         freq_bank_data_s14,
    input freq_handoff_write_t freq_derotator_handoff_s26
);

  localparam int unsigned HANDOFF_LATENCY = 16;
  localparam int unsigned ANGLE_TO_FREQ_SHIFT = 12;
  localparam int signed WEAK_LIMIT = 1 << 14;

  function automatic logic below_weak(logic signed [FREQ_SUM_WIDTH-1:0] value);
    return int'(value) > -WEAK_LIMIT && int'(value) < WEAK_LIMIT;
  endfunction

  logic [HANDOFF_LATENCY-1:0] handoff_history;
  logic [HANDOFF_LATENCY-1:2] locked_history;
  logic last_s10;
  logic weak_s10;
  logic [14:11] restart_history;
  logic weak_s11;
  logic unused_fields;

  assign unused_fields = ^{
    derotator_freq_pass_s10,
    frame_freq_flags_s10,
    freq_derotator_handoff_s26,
    freq_bank_data_s14.unused,
    bank_freq_data_s10
  };

  // Judge the sum that the last pilot read
  assign last_s10 = frame_freq_accumulate_s10
      && frame_freq_flags_s10.frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1);
  assign weak_s10 = below_weak(bank_freq_data_s10.sum_i) && below_weak(bank_freq_data_s10.sum_q);

  // Delay the restarts, a missed block or a weak sum that keeps lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_history <= '0;
      weak_s11 <= 1'b0;
    end else begin
      weak_s11 <= last_s10 && weak_s10;
      restart_history <= {
        restart_history[13:12],
        restart_history[11] && frame_freq_keep_s11 && (!frame_freq_found_s11 || weak_s11),
        last_s10
      };
    end
  end

  // Delay the handoff requests, dropping one from a missed block, a weak sum or a lost lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_history <= '0;
    end else begin
      handoff_history <= {
        handoff_history[HANDOFF_LATENCY-2:1],
        handoff_history[0] & frame_freq_keep_s11 & frame_freq_found_s11 & ~weak_s11,
        frame_freq_accumulate_s10 & frame_freq_handoff_s10
      };
    end
  end

  // Delay the phase lock state of each kept handoff
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_history <= '0;
    end else begin
      locked_history <= {
        locked_history[HANDOFF_LATENCY-2:2], handoff_history[1] & detector_freq_locked_s12
      };
    end
  end

  // Only pilots of a locked channel are summed
  a_accumulate_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_freq_accumulate_s10
    |-> frame_freq_flags_s10.frame_lock && frame_freq_flags_s10.pilot
    && derotator_freq_pass_s10.valid && derotator_freq_pass_s10.strobe
    && !derotator_freq_pass_s10.drain);

  a_clear_first_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_freq_accumulate_s10 && frame_freq_clear_s10 |-> frame_freq_flags_s10.frame_start);

  // Each summed pilot writes the union four cycles later
  a_union_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##4 freq_bank_write_s14 == $past(
      frame_freq_accumulate_s10, 4
  ));

  a_union_known :
  assert property (@(posedge clk) disable iff (!rst_n) freq_bank_write_s14 |-> !$isunknown(
      freq_bank_data_s14.sum_i
  ) && !$isunknown(
      freq_bank_data_s14.sum_q
  ) && !$isunknown(
      freq_bank_data_s14.previous_i
  ) && !$isunknown(
      freq_bank_data_s14.previous_q
  ));

  // A restart writes the sum as zero
  a_sum_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_history[14]
    |-> freq_bank_write_s14 && freq_bank_data_s14.sum_i == '0 && freq_bank_data_s14.sum_q == '0);

  // A handoff comes from the last pilot of the last summed block
  a_handoff_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid == handoff_history[HANDOFF_LATENCY-1]);

  a_handoff_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid
    |-> !$isunknown(
      freq_derotator_handoff_s26.freq
  ) && freq_derotator_handoff_s26.freq[ANGLE_TO_FREQ_SHIFT-1:0] == '0);

  // A handoff to a locked phase loop carries zero
  a_handoff_locked_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid && locked_history[HANDOFF_LATENCY-1]
    |-> freq_derotator_handoff_s26.freq == '0);

endmodule

bind jd_freq_est jd_freq_est_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .derotator_freq_pass_s10   (derotator_freq_pass_s10),
    .frame_freq_flags_s10      (frame_freq_flags_s10),
    .frame_freq_accumulate_s10 (frame_freq_accumulate_s10),
    .frame_freq_clear_s10      (frame_freq_clear_s10),
    .frame_freq_handoff_s10    (frame_freq_handoff_s10),
    .frame_freq_found_s11      (frame_freq_found_s11),
    .frame_freq_keep_s11       (frame_freq_keep_s11),
    .detector_freq_locked_s12  (detector_freq_locked_s12),
    .bank_freq_data_s10        (bank_freq_data_s10),
    .freq_bank_write_s14       (freq_bank_write_s14),
    .freq_bank_data_s14        (freq_bank_data_s14),
    .freq_derotator_handoff_s26(freq_derotator_handoff_s26)
);
