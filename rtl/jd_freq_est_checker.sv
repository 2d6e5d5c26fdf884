// Frequency estimator checker
module jd_freq_est_checker
  import jd_pkg::*;
  import jd_cordic_vector_table_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input rotated_pass_t                                derotator_freq_pass_s10,
    input frame_flags_t                                 frame_freq_flags_s10,
    input logic                                         frame_freq_accumulate_s10,
    input logic                                         frame_freq_clear_s10,
    input logic                                         frame_freq_decide_s10,
    input logic                                         frame_freq_handed_off_s10,
    input logic                                         frame_freq_found_s10,
    input logic                                         frame_freq_aligned_s10,
    input logic                                         frame_freq_quadrant_s10,
    input logic                                         frame_freq_due_s10,
    input logic                                         frame_freq_exact_s10,
    input logic                [ FRAME_BLOCK_WIDTH-1:0] frame_freq_blocks_s10,
    input logic                                         detector_freq_locked_s12,
    input logic                                         detector_freq_settled_s14,
    input union_freq_t                                  bank_freq_data_s10,
    input logic                                         freq_bank_write_s14,
    input union_freq_t                                  freq_bank_data_s14,
    input logic                                         freq_frame_handed_off_s11,
    input freq_handoff_write_t                          freq_derotator_handoff_s26,
    input logic                                         cordic_valid_s25,
    input logic                [CORDIC_ANGLE_WIDTH-1:0] cordic_angle_s25
);

  localparam int unsigned HANDOFF_LATENCY = 16;
  localparam int unsigned ANGLE_TO_FREQ_SHIFT = 12;
  localparam int unsigned LOCK_STAGE = 2;
  localparam int unsigned SETTLED_STAGE = 4;
  localparam int WEAK_LOG2 = 14;
  localparam int WEAK_ODD_BASE = 23170;
  localparam int REESTIMATE_SHIFT_LIMIT = 3;
  localparam int ALIGNED_ANGLE_LIMIT = 2048;

  typedef logic signed [CORDIC_ANGLE_WIDTH-1:0] angle_t;

  typedef struct packed {
    logic       handoff;
    logic       zero;
    logic       locked;
    logic       settled;
    logic       blind;
    logic       aligned;
    logic [1:0] shift;
  } handoff_record_t;

  // Threshold 2^(14 + k/2) of the pass's power target, with k in half octaves rounded up
  function automatic int weak_limit(logic [7:0] gain_target);
    int level;
    int half;
    level = (int'($signed(gain_target)) + 8) >>> 4;
    if (level % 2 == 0) begin
      return 1 << (WEAK_LOG2 + level / 2);
    end
    half = (level - 1) / 2;
    return (half >= 0) ? (WEAK_ODD_BASE << half) : (WEAK_ODD_BASE >> -half);
  endfunction

  function automatic logic below_weak(logic signed [FREQ_SUM_WIDTH-1:0] value, int limit);
    return int'(value) > -limit && int'(value) < limit;
  endfunction

  // Gain 2^-s of a re-estimate, s = min(3, floor(log2(blocks)))
  function automatic logic [1:0] reestimate_shift(logic [FRAME_BLOCK_WIDTH-1:0] blocks);
    int shift;
    shift = 0;
    while (shift < REESTIMATE_SHIFT_LIMIT && (int'(blocks) >> (shift + 1)) != 0) begin
      shift++;
    end
    return 2'(shift);
  endfunction

  int limit_s10;
  logic weak_s10;
  logic blind_s10;
  logic aligned_s10;
  logic deferred_s10;
  logic restart_s10;
  logic first_s10;
  handoff_record_t record_s10;
  handoff_record_t history[HANDOFF_LATENCY];
  logic [14:11] restart_history;
  logic [14:11] write_history;
  angle_t angle_s26;
  logic pilot_settled_s26;
  logic unused_fields;

  assign unused_fields = ^{
    derotator_freq_pass_s10,
    frame_freq_flags_s10,
    freq_derotator_handoff_s26,
    freq_bank_data_s14.kept_high,
    freq_bank_data_s14.kept_middle,
    freq_bank_data_s14.kept_low,
    bank_freq_data_s10,
    cordic_valid_s25
  };

  // Note a blind channel, which gets no re-estimate
  assign blind_s10 = derotator_freq_pass_s10.configuration.constellation_mode == MODE_BLIND;

  // Note a hierarchical or nested 16-QAM or 64-QAM pass that read its pilots aligned
  assign aligned_s10 = frame_freq_aligned_s10 && derotator_freq_pass_s10.configuration.hierarchical
      && (derotator_freq_pass_s10.configuration.constellation_mode == MODE_16QAM
          || derotator_freq_pass_s10.configuration.constellation_mode == MODE_64QAM);

  // Note such a pass at block B that read the quadrant flag, whose first handoff waits a block
  assign deferred_s10 = frame_freq_quadrant_s10 && frame_freq_exact_s10
      && derotator_freq_pass_s10.configuration.hierarchical
      && (derotator_freq_pass_s10.configuration.constellation_mode == MODE_16QAM
          || derotator_freq_pass_s10.configuration.constellation_mode == MODE_64QAM);

  // Judge the finished sum that the first payload symbol read
  assign limit_s10 = weak_limit(derotator_freq_pass_s10.configuration.gain_target);
  assign weak_s10 = below_weak(
      bank_freq_data_s10.sum_i, limit_s10
  ) && below_weak(
      bank_freq_data_s10.sum_q, limit_s10
  );

  // Restart before the first handoff on a missed block or a weak sum
  assign first_s10 = frame_freq_decide_s10 && !frame_freq_handed_off_s10;
  assign restart_s10 = first_s10 && (!frame_freq_found_s10 || weak_s10);

  // Hand off first at a found, strong, due block with the loop free and no deferral, and
  // re-estimate always
  assign record_s10 = '{
          handoff:
          frame_freq_decide_s10
          && (
          frame_freq_handed_off_s10
          || (
          frame_freq_found_s10
          &&
          frame_freq_due_s10
          && !
          weak_s10
          && !
          derotator_freq_pass_s10.loop_hold
          && !
          deferred_s10
          )
          ),
          zero:
          frame_freq_handed_off_s10
          && (
          !frame_freq_found_s10 || weak_s10 || derotator_freq_pass_s10.loop_hold || blind_s10
          ),
          locked: 1'b0,
          settled: 1'b0,
          blind: blind_s10,
          aligned: aligned_s10,
          shift: frame_freq_handed_off_s10 ? reestimate_shift(frame_freq_blocks_s10) : 2'd0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_history <= '0;
      write_history   <= '0;
      for (int stage = 0; stage < HANDOFF_LATENCY; stage++) begin
        history[stage] <= '0;
      end
    end else begin
      restart_history <= {restart_history[13:11], restart_s10};
      write_history <= {write_history[13:11], frame_freq_accumulate_s10 || restart_s10};
      history[0] <= record_s10;
      for (int stage = 1; stage < HANDOFF_LATENCY; stage++) begin
        history[stage] <= history[stage-1];
      end
      history[LOCK_STAGE].locked <= history[LOCK_STAGE-1].handoff && detector_freq_locked_s12;
      history[SETTLED_STAGE].settled <= history[SETTLED_STAGE-1].handoff
          && !history[SETTLED_STAGE-1].blind && detector_freq_settled_s14;
    end
  end

  // Take the angle that the handoff was formed from
  always_ff @(posedge clk) begin
    angle_s26 <= angle_t'(cordic_angle_s25);
  end

  // Settle a hierarchical or nested pass that read its pilots aligned, when its angle before the
  // shift lies within 2^-9 cycle per symbol
  assign pilot_settled_s26 = history[HANDOFF_LATENCY-1].aligned
      && int'(angle_s26) > -ALIGNED_ANGLE_LIMIT && int'(angle_s26) < ALIGNED_ANGLE_LIMIT;

  // Only pilots 0 to 34 of a locked channel are summed
  a_accumulate_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_freq_accumulate_s10
    |-> frame_freq_flags_s10.frame_lock && frame_freq_flags_s10.pilot
    && frame_freq_flags_s10.frame_position < FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1)
    && derotator_freq_pass_s10.valid && derotator_freq_pass_s10.strobe
    && !derotator_freq_pass_s10.drain);

  // The handoff is decided at the first payload symbol of a locked channel
  a_decide_first_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_freq_decide_s10
    |-> frame_freq_flags_s10.frame_lock && frame_freq_flags_s10.first_payload
    && !frame_freq_accumulate_s10);

  a_clear_first_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_freq_accumulate_s10 && frame_freq_clear_s10 |-> frame_freq_flags_s10.frame_start);

  // Each summed pilot and each restart writes the union four cycles later, and nothing else does
  a_union_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##4 freq_bank_write_s14 == write_history[14]);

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

  // Only a first handoff sets handed_off, after the weak test
  a_handed_off :
  assert property (@(posedge clk) disable iff (!rst_n) freq_frame_handed_off_s11 |-> $past(
      first_s10
  ) && $past(
      record_s10.handoff
  ));

  // A handoff or re-estimate leaves exactly 16 cycles after its decision
  a_handoff_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid == history[HANDOFF_LATENCY-1].handoff);

  // A handoff, first or re-estimate, to a settled loop carries zero: the pass read the lock state
  // set, or the lock detector found its word settled and the channel is not blind. So does a
  // re-estimate without a good block or of a blind channel.
  a_handoff_settled_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid
    && (history[HANDOFF_LATENCY-1].locked || history[HANDOFF_LATENCY-1].settled)
    |-> freq_derotator_handoff_s26.freq == '0);

  a_handoff_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid && history[HANDOFF_LATENCY-1].zero
    |-> freq_derotator_handoff_s26.freq == '0);

  // A handoff, first or re-estimate, of a loop settled on its pilots is zero
  a_handoff_pilots_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid && pilot_settled_s26 |-> freq_derotator_handoff_s26.freq == '0);

  // Any other handoff is the estimate, a re-estimate shifted by s. A blind channel's first
  // handoff under a settled judgement with L clear is among them, and so is a handoff of a pass
  // that read its pilots aligned with an angle of 2^-9 cycle per symbol or more.
  a_handoff_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_derotator_handoff_s26.valid && !history[HANDOFF_LATENCY-1].zero
    && !history[HANDOFF_LATENCY-1].locked && !history[HANDOFF_LATENCY-1].settled
    && !pilot_settled_s26
    |-> freq_derotator_handoff_s26.freq
        == (freq_t'(angle_s26) >>> history[HANDOFF_LATENCY-1].shift) <<< ANGLE_TO_FREQ_SHIFT);

endmodule

bind jd_freq_est jd_freq_est_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .derotator_freq_pass_s10   (derotator_freq_pass_s10),
    .frame_freq_flags_s10      (frame_freq_flags_s10),
    .frame_freq_accumulate_s10 (frame_freq_accumulate_s10),
    .frame_freq_clear_s10      (frame_freq_clear_s10),
    .frame_freq_decide_s10     (frame_freq_decide_s10),
    .frame_freq_handed_off_s10 (frame_freq_handed_off_s10),
    .frame_freq_found_s10      (frame_freq_found_s10),
    .frame_freq_aligned_s10    (frame_freq_aligned_s10),
    .frame_freq_quadrant_s10   (frame_freq_quadrant_s10),
    .frame_freq_due_s10        (frame_freq_due_s10),
    .frame_freq_exact_s10      (frame_freq_exact_s10),
    .frame_freq_blocks_s10     (frame_freq_blocks_s10),
    .detector_freq_locked_s12  (detector_freq_locked_s12),
    .detector_freq_settled_s14 (detector_freq_settled_s14),
    .bank_freq_data_s10        (bank_freq_data_s10),
    .freq_bank_write_s14       (freq_bank_write_s14),
    .freq_bank_data_s14        (freq_bank_data_s14),
    .freq_frame_handed_off_s11 (freq_frame_handed_off_s11),
    .freq_derotator_handoff_s26(freq_derotator_handoff_s26),
    .cordic_valid_s25          (cordic_valid_s25),
    .cordic_angle_s25          (cordic_angle_s25)
);
