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
    input logic                frame_freq_keep_s11,
    input logic                detector_freq_locked_s12,
    input logic                freq_bank_write_s14,
    input union_freq_t         freq_bank_data_s14,
    input freq_handoff_write_t freq_derotator_handoff_s26
);

  localparam int unsigned HANDOFF_LATENCY = 16;
  localparam int unsigned ANGLE_TO_FREQ_SHIFT = 12;

  logic [HANDOFF_LATENCY-1:0] handoff_history;
  logic [HANDOFF_LATENCY-1:2] locked_history;
  logic unused_fields;

  assign unused_fields = ^{
    derotator_freq_pass_s10, frame_freq_flags_s10, freq_derotator_handoff_s26, freq_bank_data_s14.unused
  };

  // Delay the handoff requests, dropping one whose channel misses the block or loses lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_history <= '0;
    end else begin
      handoff_history <= {
        handoff_history[HANDOFF_LATENCY-2:1],
        handoff_history[0] & frame_freq_keep_s11,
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
    .frame_freq_keep_s11       (frame_freq_keep_s11),
    .detector_freq_locked_s12  (detector_freq_locked_s12),
    .freq_bank_write_s14       (freq_bank_write_s14),
    .freq_bank_data_s14        (freq_bank_data_s14),
    .freq_derotator_handoff_s26(freq_derotator_handoff_s26)
);
