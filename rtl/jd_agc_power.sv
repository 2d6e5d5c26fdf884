// Gain control power side
module jd_agc_power
  import jd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  power_measure_t                            snr_agc_power_p0,
    output logic                                      agc_bank_read_p0,
    output channel_t                                  agc_bank_read_channel_p0,
    input  agc_power_ctx_t                            bank_agc_read_data_p1,
    output logic                                      agc_bank_write_p5,
    output channel_t                                  agc_bank_write_channel_p5,
    output agc_power_ctx_t                            agc_bank_write_data_p5,
    output logic                                      agc_slot_write_p5,
    output channel_t                                  agc_slot_write_channel_p5,
    output agc_slot_step_t                            agc_slot_write_step_p5,
    output logic           [AGC_SLOT_COUNT_WIDTH-1:0] agc_slot_write_apply_count_p5
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned POWER_FRAC_BITS = 10;
  localparam int unsigned SUM_FRAC_BITS = 7;
  localparam int unsigned ROUND_SHIFT = POWER_FRAC_BITS - SUM_FRAC_BITS;
  localparam int unsigned BLOCK_BASE_LOG2 = 4;
  localparam int unsigned MEAN_OFFSET = BLOCK_BASE_LOG2 + SUM_FRAC_BITS;
  localparam int unsigned MANTISSA_WIDTH = AGC_LOG_FRAC_BITS;
  localparam int unsigned TOP_WIDTH = $clog2(AGC_ACCUMULATOR_WIDTH);
  localparam int unsigned OCTAVE_WIDTH = TOP_WIDTH + 1;
  localparam int unsigned LOG_POWER_WIDTH = OCTAVE_WIDTH + MANTISSA_WIDTH;
  localparam int unsigned ERROR_WIDTH = LOG_POWER_WIDTH + 1;
  localparam int unsigned PILOT_TOP_WIDTH = $clog2(AGC_PILOT_POWER_WIDTH);
  localparam int unsigned PILOT_OCTAVE_WIDTH = PILOT_TOP_WIDTH + 1;
  localparam int unsigned SPLIT_COUNT_WIDTH = AGC_BLOCK_COUNT_WIDTH - 1;
  localparam int unsigned SPLIT_SUM_WIDTH = AGC_ACCUMULATOR_WIDTH - 1;
  localparam int unsigned VOTE_WIDTH = 2;
  localparam int signed STEP_MIN = -(2 ** (AGC_STEP_WIDTH - 1));
  localparam int signed STEP_MAX = 2 ** (AGC_STEP_WIDTH - 1) - 1;

  typedef logic [AGC_ACCUMULATOR_WIDTH-1:0] accumulator_t;
  typedef logic [AGC_BLOCK_COUNT_WIDTH-1:0] block_count_t;
  typedef logic [AGC_PILOT_POWER_WIDTH-1:0] pilot_power_t;
  typedef logic [FRAME_COUNT_WIDTH-1:0] position_t;
  typedef logic [TOP_WIDTH-1:0] top_t;
  typedef logic [PILOT_TOP_WIDTH-1:0] pilot_top_t;
  typedef logic signed [OCTAVE_WIDTH-1:0] octave_t;
  typedef logic signed [PILOT_OCTAVE_WIDTH-1:0] pilot_octave_t;
  typedef logic signed [LOG_POWER_WIDTH-1:0] log_power_t;
  typedef logic signed [ERROR_WIDTH-1:0] error_t;
  typedef logic [VOTE_WIDTH-1:0] vote_t;

  typedef struct packed {
    channel_t      channel;
    sample_count_t sample_count;
    logic          gain_freeze;
    logic [7:0]    gain_target;
  } measure_info_t;

  // Frame position classes of a locked measure
  typedef struct packed {
    logic split;
    logic vote;
    logic vote_first;
    logic pilot_first;
    logic pilot_body;
    logic pilot_last;
    logic idle_last;
  } position_class_t;

  // The part of the class that the vote needs later
  typedef struct packed {
    logic split;
    logic vote;
    logic vote_first;
  } vote_class_t;

  logic            [           STAGES:0] valid_p;
  measure_info_t   [           STAGES:0] info_p;

  logic            [      POWER_WIDTH:0] rounded_power_p0;
  logic            [AGC_POWER_WIDTH-1:0] power_p0;
  pilot_power_t                          pilot_power_p0;
  position_t                             position_p0;
  logic                                  pilot_body_p0;
  position_class_t                       class_p0;
  logic            [                2:0] block_code_p0;

  logic            [AGC_POWER_WIDTH-1:0] power_p1;
  pilot_power_t                          pilot_power_p1;
  position_class_t                       class_p1;
  logic            [                2:0] block_code_p1;
  agc_power_ctx_t                        context_p1;
  block_count_t                          count_p1;
  accumulator_t                          sum_p1;
  vote_t                                 vote_p1;
  logic                                  pilot_frame_p1;
  block_count_t                          block_last_p1;
  logic                                  block_dropped_p1;
  logic                                  block_last_flag_p1;
  accumulator_t                          block_sum_p1;
  accumulator_t                          pilot_sum_p1;
  block_count_t                          next_count_p1;
  accumulator_t                          next_sum_p1;
  logic                                  block_step_p1;
  logic                                  pilot_step_p1;
  logic                                  clear_vote_p1;
  logic                                  keep_vote_p1;

  block_count_t                          next_count_p2;
  accumulator_t                          next_sum_p2;
  accumulator_t                          log_sum_p2;
  pilot_power_t                          pilot_power_p2;
  logic            [                2:0] shift_code_p2;
  logic                                  block_step_p2;
  logic                                  pilot_step_p2;
  vote_class_t                           class_p2;
  vote_t                                 vote_p2;
  logic                                  clear_vote_p2;
  logic                                  keep_vote_p2;
  top_t                                  sum_top_p2;
  pilot_top_t                            pilot_top_p2;

  block_count_t                          next_count_p3;
  accumulator_t                          next_sum_p3;
  accumulator_t                          log_sum_p3;
  pilot_power_t                          pilot_power_p3;
  logic            [                2:0] shift_code_p3;
  logic                                  block_step_p3;
  logic                                  pilot_step_p3;
  vote_class_t                           class_p3;
  vote_t                                 vote_p3;
  logic                                  clear_vote_p3;
  logic                                  keep_vote_p3;
  top_t                                  sum_top_p3;
  pilot_top_t                            pilot_top_p3;
  // The leading one and the bits below the mantissa are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  accumulator_t                          sum_normalized_p3;
  pilot_power_t                          pilot_normalized_p3;
  /* verilator lint_on UNUSEDSIGNAL */

  block_count_t                          next_count_p4;
  accumulator_t                          next_sum_p4;
  logic            [                2:0] shift_code_p4;
  logic                                  block_step_p4;
  logic                                  pilot_step_p4;
  vote_class_t                           class_p4;
  vote_t                                 vote_p4;
  logic                                  clear_vote_p4;
  logic                                  keep_vote_p4;
  top_t                                  sum_top_p4;
  pilot_top_t                            pilot_top_p4;
  logic            [ MANTISSA_WIDTH-1:0] sum_mantissa_p4;
  logic            [ MANTISSA_WIDTH-1:0] sum_logarithm_p4;
  logic            [ MANTISSA_WIDTH-1:0] pilot_mantissa_p4;
  logic            [ MANTISSA_WIDTH-1:0] pilot_logarithm_p4;
  octave_t                               octave_p4;
  pilot_octave_t                         pilot_octave_p4;
  error_t                                pilot_distance_p4;
  logic                                  vote_cast_p4;
  vote_t                                 next_vote_p4;

  block_count_t                          next_count_p5;
  accumulator_t                          next_sum_p5;
  logic                                  split_p5;
  vote_t                                 next_vote_p5;
  logic                                  block_step_p5;
  logic                                  pilot_step_p5;
  log_power_t                            log_power_p5;
  error_t                                level_error_p5;
  error_t                                block_step_wide_p5;
  error_t                                pilot_step_wide_p5;
  logic                                  pilot_outside_p5;
  agc_step_t                             block_step_value_p5;
  agc_step_t                             pilot_step_value_p5;
  agc_power_ctx_t                        split_write_p5;
  agc_power_ctx_t                        whole_write_p5;

  // Clamp a wide step to the slot's range
  function automatic agc_step_t clamp_step(input error_t wide);
    if (wide > error_t'(STEP_MAX)) begin
      return agc_step_t'(STEP_MAX);
    end
    if (wide < error_t'(STEP_MIN)) begin
      return agc_step_t'(STEP_MIN);
    end
    return agc_step_t'(wide);
  endfunction

  // Find the highest set bit, zero for a zero value
  function automatic top_t highest_bit(input accumulator_t value);
    top_t top;
    top = '0;
    for (int unsigned index = 0; index < AGC_ACCUMULATOR_WIDTH; index++) begin
      if (value[index]) begin
        top = top_t'(index);
      end
    end
    return top;
  endfunction

  // Carry the measure fields down the stages
  assign valid_p[0] = snr_agc_power_p0.valid;
  assign info_p[0] = '{
          channel: snr_agc_power_p0.channel,
          sample_count: snr_agc_power_p0.sample_count,
          gain_freeze: snr_agc_power_p0.gain_freeze,
          gain_target: snr_agc_power_p0.gain_target
      };

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_p[stage] <= 1'b0;
      end else begin
        valid_p[stage] <= valid_p[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_p[stage-1]) begin
        info_p[stage] <= info_p[stage-1];
      end
    end
  end

  // Round the measured power for the block and for the pilots
  assign agc_bank_read_p0 = valid_p[0];
  assign agc_bank_read_channel_p0 = snr_agc_power_p0.channel;
  assign rounded_power_p0 = ({1'b0, snr_agc_power_p0.power}
      + (POWER_WIDTH + 1)'(2 ** (ROUND_SHIFT - 1))) >> ROUND_SHIFT;
  assign power_p0 = (rounded_power_p0 > (POWER_WIDTH + 1)'(2 ** AGC_POWER_WIDTH - 1))
      ? '1 : rounded_power_p0[AGC_POWER_WIDTH-1:0];
  assign pilot_power_p0 = (rounded_power_p0 > (POWER_WIDTH + 1)'(2 ** AGC_PILOT_POWER_WIDTH - 1))
      ? '1 : rounded_power_p0[AGC_PILOT_POWER_WIDTH-1:0];

  // Classify the frame position
  assign position_p0 = snr_agc_power_p0.frame_position;
  assign pilot_body_p0 = position_p0 > position_t'(GAIN_PILOT_FIRST)
      && position_p0 < position_t'(GAIN_PILOT_LAST);
  assign class_p0 = '{
          split: snr_agc_power_p0.frame_lock && position_p0 <= position_t'(GAIN_IDLE_LAST),
          vote: snr_agc_power_p0.frame_lock && position_p0 <= position_t'(GAIN_VOTE_LAST),
          vote_first: snr_agc_power_p0.frame_lock && position_p0 == '0,
          pilot_first: snr_agc_power_p0.frame_lock && position_p0 == position_t'(GAIN_PILOT_FIRST),
          pilot_body: snr_agc_power_p0.frame_lock && pilot_body_p0,
          pilot_last: snr_agc_power_p0.frame_lock && position_p0 == position_t'(GAIN_PILOT_LAST),
          idle_last: snr_agc_power_p0.frame_lock && position_p0 == position_t'(GAIN_IDLE_LAST)
      };

  // Cap the block length under frame lock
  assign block_code_p0 = (snr_agc_power_p0.frame_lock
      && snr_agc_power_p0.gain_block_code > 3'(GAIN_LOCKED_BLOCK_CODE_MAX))
      ? 3'(GAIN_LOCKED_BLOCK_CODE_MAX) : snr_agc_power_p0.gain_block_code;

  always_ff @(posedge clk) begin
    if (valid_p[0]) begin
      power_p1 <= power_p0;
      pilot_power_p1 <= pilot_power_p0;
      class_p1 <= class_p0;
      block_code_p1 <= block_code_p0;
    end
  end

  // Split the word into the block and the vote
  assign context_p1 = bank_agc_read_data_p1;
  assign count_p1 = class_p1.split ? {1'b0, context_p1.block_count[SPLIT_COUNT_WIDTH-1:0]}
      : context_p1.block_count;
  assign sum_p1 = class_p1.split ? {1'b0, context_p1.accumulator[SPLIT_SUM_WIDTH-1:0]}
      : context_p1.accumulator;
  assign vote_p1 = class_p1.split ? {
          context_p1.block_count[SPLIT_COUNT_WIDTH], context_p1.accumulator[SPLIT_SUM_WIDTH]
      } : '0;
  assign pilot_frame_p1 = class_p1.split && !class_p1.vote && vote_p1 >= vote_t'(GAIN_VOTES_NEEDED);

  // Update the block, dropping one that outgrew its length
  assign block_last_p1 = (block_count_t'(1) << (4'(block_code_p1) + 4'(BLOCK_BASE_LOG2)))
      - block_count_t'(1);
  assign block_dropped_p1 = count_p1 > block_last_p1;
  assign block_last_flag_p1 = count_p1 == block_last_p1;
  assign block_sum_p1 = sum_p1 + accumulator_t'(power_p1);
  assign pilot_sum_p1 = (class_p1.pilot_first ? '0 : sum_p1) + accumulator_t'(pilot_power_p1);

  always_comb begin
    next_count_p1 = '0;
    next_sum_p1   = '0;
    block_step_p1 = 1'b0;
    pilot_step_p1 = 1'b0;
    if (pilot_frame_p1) begin
      if (class_p1.pilot_first || class_p1.pilot_body) begin
        next_count_p1 = (class_p1.pilot_first ? '0 : count_p1) + block_count_t'(1);
        next_sum_p1   = pilot_sum_p1;
      end
      pilot_step_p1 = class_p1.pilot_last;
    end else if (!block_dropped_p1 && !block_last_flag_p1) begin
      next_count_p1 = count_p1 + block_count_t'(1);
      next_sum_p1   = block_sum_p1;
    end else begin
      block_step_p1 = block_last_flag_p1;
    end
  end

  assign clear_vote_p1 = class_p1.idle_last || (class_p1.split && !class_p1.vote
      && !pilot_frame_p1);
  assign keep_vote_p1 = pilot_frame_p1 && !class_p1.idle_last;

  always_ff @(posedge clk) begin
    if (valid_p[1]) begin
      next_count_p2 <= next_count_p1;
      next_sum_p2 <= next_sum_p1;
      log_sum_p2 <= pilot_step_p1 ? pilot_sum_p1 : block_sum_p1;
      pilot_power_p2 <= pilot_power_p1;
      shift_code_p2 <= pilot_step_p1 ? '0 : block_code_p1;
      block_step_p2 <= block_step_p1;
      pilot_step_p2 <= pilot_step_p1;
      class_p2 <= '{split: class_p1.split, vote: class_p1.vote, vote_first: class_p1.vote_first};
      vote_p2 <= vote_p1;
      clear_vote_p2 <= clear_vote_p1;
      keep_vote_p2 <= keep_vote_p1;
    end
  end

  // Find the top bits of the sum and of the pilot power
  assign sum_top_p2   = highest_bit(log_sum_p2);
  assign pilot_top_p2 = pilot_top_t'(highest_bit(accumulator_t'(pilot_power_p2)));

  always_ff @(posedge clk) begin
    if (valid_p[2]) begin
      next_count_p3 <= next_count_p2;
      next_sum_p3 <= next_sum_p2;
      log_sum_p3 <= log_sum_p2;
      pilot_power_p3 <= pilot_power_p2;
      shift_code_p3 <= shift_code_p2;
      block_step_p3 <= block_step_p2;
      pilot_step_p3 <= pilot_step_p2;
      class_p3 <= class_p2;
      vote_p3 <= vote_p2;
      clear_vote_p3 <= clear_vote_p2;
      keep_vote_p3 <= keep_vote_p2;
      sum_top_p3 <= sum_top_p2;
      pilot_top_p3 <= pilot_top_p2;
    end
  end

  // Normalize the sum and the pilot power
  assign sum_normalized_p3 = log_sum_p3 << (top_t'(AGC_ACCUMULATOR_WIDTH - 1) - sum_top_p3);
  assign pilot_normalized_p3 = pilot_power_p3
      << (pilot_top_t'(AGC_PILOT_POWER_WIDTH - 1) - pilot_top_p3);

  always_ff @(posedge clk) begin
    if (valid_p[3]) begin
      next_count_p4 <= next_count_p3;
      next_sum_p4 <= next_sum_p3;
      shift_code_p4 <= shift_code_p3;
      block_step_p4 <= block_step_p3;
      pilot_step_p4 <= pilot_step_p3;
      class_p4 <= class_p3;
      vote_p4 <= vote_p3;
      clear_vote_p4 <= clear_vote_p3;
      keep_vote_p4 <= keep_vote_p3;
      sum_top_p4 <= sum_top_p3;
      pilot_top_p4 <= pilot_top_p3;
      sum_mantissa_p4 <= sum_normalized_p3[AGC_ACCUMULATOR_WIDTH-2-:MANTISSA_WIDTH];
      pilot_mantissa_p4 <= pilot_normalized_p3[AGC_PILOT_POWER_WIDTH-2-:MANTISSA_WIDTH];
    end
  end

  // Take the logs of the mean power and of the single pilot
  jd_agc_log_rom u_power_log_rom (
      .mantissa (sum_mantissa_p4),
      .logarithm(sum_logarithm_p4)
  );

  jd_agc_log_rom u_pilot_log_rom (
      .mantissa (pilot_mantissa_p4),
      .logarithm(pilot_logarithm_p4)
  );

  assign octave_p4 = octave_t'(sum_top_p4) - octave_t'(shift_code_p4) - octave_t'(MEAN_OFFSET);
  assign pilot_octave_p4 = pilot_octave_t'(pilot_top_p4) - pilot_octave_t'(SUM_FRAC_BITS);

  // Vote on a single pilot far from the target
  assign pilot_distance_p4 = (error_t'(signed'(info_p[4].gain_target)) <<< 2)
      - error_t'(signed'({pilot_octave_p4, pilot_logarithm_p4}));
  assign vote_cast_p4 = pilot_distance_p4 > error_t'(GAIN_VOTE_MARGIN)
      || pilot_distance_p4 < -error_t'(GAIN_VOTE_MARGIN);

  always_comb begin
    if (class_p4.vote_first) begin
      next_vote_p4 = vote_t'(vote_cast_p4);
    end else if (vote_p4 == '1) begin
      next_vote_p4 = vote_p4;
    end else begin
      next_vote_p4 = vote_p4 + vote_t'(vote_cast_p4);
    end
    if (!class_p4.vote) begin
      next_vote_p4 = keep_vote_p4 ? vote_t'(GAIN_VOTES_NEEDED) : '0;
    end
    if (clear_vote_p4) begin
      next_vote_p4 = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p[4]) begin
      next_count_p5 <= next_count_p4;
      next_sum_p5 <= next_sum_p4;
      split_p5 <= class_p4.split;
      next_vote_p5 <= next_vote_p4;
      block_step_p5 <= block_step_p4;
      pilot_step_p5 <= pilot_step_p4;
      log_power_p5 <= {octave_p4, sum_logarithm_p4};
    end
  end

  // Write back the block and the vote
  assign agc_bank_write_p5 = valid_p[5];
  assign agc_bank_write_channel_p5 = info_p[5].channel;
  assign split_write_p5 = '{
          block_count: {next_vote_p5[1], next_count_p5[SPLIT_COUNT_WIDTH-1:0]},
          accumulator: {next_vote_p5[0], next_sum_p5[SPLIT_SUM_WIDTH-1:0]}
      };
  assign whole_write_p5 = '{block_count: next_count_p5, accumulator: next_sum_p5};
  assign agc_bank_write_data_p5 = split_p5 ? split_write_p5 : whole_write_p5;

  // Form the block step or the pilot step toward the target level
  assign level_error_p5 = (error_t'(signed'(info_p[5].gain_target)) <<< 2) - error_t'(log_power_p5);
  assign block_step_wide_p5 = (level_error_p5 + error_t'(4)) >>> 3;
  assign pilot_step_wide_p5 = (level_error_p5 + error_t'(8)) >>> 4;
  assign pilot_outside_p5 = level_error_p5 > error_t'(GAIN_PILOT_DEAD_BAND)
      || level_error_p5 < -error_t'(GAIN_PILOT_DEAD_BAND);
  assign block_step_value_p5 = clamp_step(block_step_wide_p5);
  assign pilot_step_value_p5 = clamp_step(pilot_step_wide_p5);

  assign agc_slot_write_p5 = valid_p[5] && !info_p[5].gain_freeze
      && (block_step_p5 || (pilot_step_p5 && pilot_outside_p5));
  assign agc_slot_write_channel_p5 = info_p[5].channel;
  assign agc_slot_write_step_p5 = '{
          coarse: pilot_step_p5,
          step: pilot_step_p5 ? pilot_step_value_p5 : block_step_value_p5
      };
  assign agc_slot_write_apply_count_p5 = info_p[5].sample_count[AGC_SLOT_COUNT_WIDTH-1:0]
      + AGC_SLOT_COUNT_WIDTH'(GAIN_LEAD_SAMPLES);

endmodule
