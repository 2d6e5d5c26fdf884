// Pilot frequency estimator
module jd_freq_est
  import jd_pkg::*;
  import jd_cordic_vector_table_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  rotated_pass_t                               derotator_freq_pass_s10,
    input  frame_flags_t                                frame_freq_flags_s10,
    input  logic                                        frame_freq_accumulate_s10,
    input  logic                                        frame_freq_clear_s10,
    input  logic                                        frame_freq_decide_s10,
    input  logic                                        frame_freq_handed_off_s10,
    input  logic                                        frame_freq_found_s10,
    input  logic                                        frame_freq_aligned_s10,
    input  logic                                        frame_freq_quadrant_s10,
    input  logic                                        frame_freq_due_s10,
    input  logic                                        frame_freq_exact_s10,
    input  logic                [FRAME_BLOCK_WIDTH-1:0] frame_freq_blocks_s10,
    input  logic                                        detector_freq_locked_s12,
    input  logic                                        detector_freq_settled_s14,
    input  union_freq_t                                 bank_freq_data_s10,
    output logic                                        freq_bank_write_s14,
    output union_freq_t                                 freq_bank_data_s14,
    output logic                                        freq_frame_handed_off_s11,
    output freq_handoff_write_t                         freq_derotator_handoff_s26
);

  localparam int unsigned PRE_SUM_WIDTH = FREQ_SYMBOL_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = FREQ_SYMBOL_WIDTH + PRE_SUM_WIDTH;
  localparam int unsigned LAG_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned TERM_SHIFT = 6;
  localparam int unsigned TERM_WIDTH = LAG_WIDTH - TERM_SHIFT;
  localparam int unsigned SYMBOL_SHIFT = SIGNAL_WIDTH - FREQ_SYMBOL_WIDTH;
  localparam int unsigned CORDIC_INPUT_WIDTH = 16;
  localparam int unsigned CORDIC_ITERATIONS = 16;
  localparam int unsigned CORDIC_LATENCY = (CORDIC_ITERATIONS + 1) / 2 + 1;
  localparam int unsigned NORMAL_LEAD = 13;
  localparam int unsigned MAGNITUDE_WIDTH = FREQ_SUM_WIDTH - 1;
  localparam int unsigned LEAD_WIDTH = $clog2(MAGNITUDE_WIDTH);
  localparam int unsigned ANGLE_TO_FREQ_SHIFT = FREQ_WIDTH - CORDIC_ANGLE_WIDTH;
  localparam int unsigned MAX_SUM = (1 << (FREQ_SUM_WIDTH - 1)) - 1;
  localparam int unsigned WEAK_LOG2 = 14;
  localparam int unsigned WEAK_ODD_BASE = 23170;
  localparam int unsigned LEVEL_LIMIT = 8;
  localparam int unsigned LEVEL_COUNT = 1 << POWER_LEVEL_WIDTH;
  localparam int unsigned SHIFT_WIDTH = 2;
  localparam int unsigned ALIGNED_ANGLE_LIMIT = 1 << 11;

  typedef logic signed [FREQ_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic signed [PRE_SUM_WIDTH-1:0] pre_sum_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [LAG_WIDTH-1:0] lag_t;
  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [FREQ_SUM_WIDTH-1:0] sum_t;
  typedef logic [MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic signed [CORDIC_INPUT_WIDTH-1:0] cordic_input_t;
  typedef logic [SHIFT_WIDTH-1:0] shift_t;
  typedef sum_t [LEVEL_COUNT-1:0] threshold_table_t;
  typedef logic signed [CORDIC_ANGLE_WIDTH-1:0] angle_t;

  // Weak thresholds 2^(14 + k/2) for k = -8..8, odd k from round(2^14.5) with floor shifts.
  // The table is indexed by the two's complement level, and levels past +-8 never occur.
  function automatic threshold_table_t weak_threshold_table();
    threshold_table_t table_value;
    int level;
    for (int index = 0; index < LEVEL_COUNT; index++) begin
      level = int'(power_level_t'(index));
      if (level > int'(LEVEL_LIMIT)) begin
        level = int'(LEVEL_LIMIT);
      end else if (level < -int'(LEVEL_LIMIT)) begin
        level = -int'(LEVEL_LIMIT);
      end
      if (level % 2 == 0) begin
        table_value[index] = sum_t'(1 << (int'(WEAK_LOG2) + level / 2));
      end else if (level > 0) begin
        table_value[index] = sum_t'(WEAK_ODD_BASE << ((level - 1) / 2));
      end else begin
        table_value[index] = sum_t'(WEAK_ODD_BASE >> ((1 - level) / 2));
      end
    end
    return table_value;
  endfunction

  localparam threshold_table_t WEAK_THRESHOLDS = weak_threshold_table();

  // Control, stages 11 to 26
  logic pass_s10;
  logic request_s10;
  logic pilot_rule_s10;
  logic aligned_s10;
  logic defer_s10;
  power_level_t level_s10;
  sum_t threshold_s10;
  shift_t shift_s10;
  logic accumulate_s11;
  logic accumulate_s12;
  logic accumulate_s13;
  logic pass_s11;
  logic pass_s12;
  logic pass_s13;
  logic fresh_s11;
  logic request_s11;
  logic reestimate_s11;
  logic restart_s11;
  logic handoff_s12;
  logic handoff_s13;
  logic handoff_s14;
  logic handoff_s15;
  logic handoff_s16;
  logic [CORDIC_LATENCY-2:0] handoff_cordic;

  channel_t channel_s11;
  channel_t channel_s12;
  channel_t channel_s13;
  channel_t channel_s14;
  channel_t channel_s15;
  channel_t channel_s16;
  channel_t [CORDIC_LATENCY-1:0] channel_cordic;

  // Datapath
  symbol_t symbol_i_s10;
  symbol_t symbol_q_s10;
  symbol_t stripped_i_s10;
  symbol_t stripped_q_s10;
  logic [1:0] quadrant_s10;
  logic first_s10;

  logic first_s11;
  logic clear_s11;
  logic found_s11;
  logic hold_s11;
  logic blind_s11;
  logic aligned_s11;
  sum_t threshold_s11;
  sum_t threshold_negative_s11;
  shift_t shift_s11;
  logic weak_s11;
  symbol_t current_i_s11;
  symbol_t current_q_s11;
  symbol_t previous_i_s11;
  pre_sum_t current_sum_s11;
  pre_sum_t previous_sum_s11;
  pre_sum_t previous_difference_s11;
  sum_t sum_i_s11;
  sum_t sum_q_s11;

  logic first_s12;
  symbol_t current_i_s12;
  symbol_t current_q_s12;
  product_t common_product_s12;
  product_t real_product_s12;
  product_t imag_product_s12;
  sum_t sum_i_s12;
  sum_t sum_q_s12;
  logic zero_s12;
  logic blind_s12;
  logic aligned_s12;
  shift_t shift_s12;

  logic first_s13;
  symbol_t current_i_s13;
  symbol_t current_q_s13;
  term_t term_i_s13;
  term_t term_q_s13;
  sum_t sum_i_s13;
  sum_t sum_q_s13;
  logic zero_s13;
  logic blind_s13;
  logic aligned_s13;
  shift_t shift_s13;

  sum_t sum_i_next_s13;
  sum_t sum_q_next_s13;

  logic zero_s14;
  logic blind_s14;
  logic aligned_s14;
  shift_t shift_s14;
  magnitude_t magnitude_s14;
  logic [LEAD_WIDTH-1:0] lead_s14;
  logic [LEAD_WIDTH-1:0] lead_s15;
  logic zero_s15;
  logic aligned_s15;
  shift_t shift_s15;
  sum_t sum_i_s15;
  sum_t sum_q_s15;
  cordic_input_t cordic_x_s15;
  cordic_input_t cordic_y_s15;
  cordic_input_t cordic_x_s16;
  cordic_input_t cordic_y_s16;
  logic zero_s16;
  logic aligned_s16;
  shift_t shift_s16;
  logic [CORDIC_LATENCY-1:0] zero_cordic;
  logic [CORDIC_LATENCY-1:0] aligned_cordic;
  shift_t [CORDIC_LATENCY-1:0] shift_cordic;

  logic cordic_valid_s25;
  logic unused_inputs;
  logic [CORDIC_ANGLE_WIDTH-1:0] cordic_angle_s25;
  angle_t estimate_s25;
  logic pilot_settled_s25;

  // Negate with saturation at the most negative value
  function automatic symbol_t negate_symbol(symbol_t value);
    if (value == {1'b1, {(FREQ_SYMBOL_WIDTH - 1) {1'b0}}}) begin
      return {1'b0, {(FREQ_SYMBOL_WIDTH - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic sum_t add_saturate(sum_t sum, term_t term);
    logic signed [FREQ_SUM_WIDTH:0] wide;
    wide = (FREQ_SUM_WIDTH + 1)'(sum) + (FREQ_SUM_WIDTH + 1)'(term);
    if (wide > $signed((FREQ_SUM_WIDTH + 1)'(MAX_SUM))) begin
      return sum_t'(MAX_SUM);
    end
    if (wide < -$signed((FREQ_SUM_WIDTH + 1)'(MAX_SUM))) begin
      return -sum_t'(MAX_SUM);
    end
    return sum_t'(wide);
  endfunction

  function automatic logic below_weak(sum_t value, sum_t threshold, sum_t threshold_negative);
    return (value < threshold) & (value > threshold_negative);
  endfunction

  function automatic magnitude_t magnitude(sum_t value);
    return magnitude_t'(value[FREQ_SUM_WIDTH-1] ? -value : value);
  endfunction

  assign unused_inputs = ^{
    derotator_freq_pass_s10.valid,
    derotator_freq_pass_s10.drain,
    derotator_freq_pass_s10.strobe,
    derotator_freq_pass_s10.sample_count,
    derotator_freq_pass_s10.symbol_count,
    derotator_freq_pass_s10.commit_pending,
    frame_freq_blocks_s10[0],
    derotator_freq_pass_s10.configuration.constellation_mode,
    derotator_freq_pass_s10.configuration.detector,
    derotator_freq_pass_s10.configuration.gain_freeze,
    derotator_freq_pass_s10.configuration.gain_block_code,
    frame_freq_flags_s10.frame_lock,
    frame_freq_flags_s10.frame_start,
    frame_freq_flags_s10.pilot,
    frame_freq_flags_s10.first_payload,
    frame_freq_flags_s10.slip,
    frame_freq_flags_s10.class_window,
    frame_freq_flags_s10.coast,
    frame_freq_flags_s10.class_applied,
    frame_freq_flags_s10.class_constellation,
    bank_freq_data_s10.kept_high,
    bank_freq_data_s10.kept_middle,
    bank_freq_data_s10.kept_low
  };

  // Strip the known pilot with swaps and negations
  assign symbol_i_s10 = symbol_t'(derotator_freq_pass_s10.symbol.i >>> SYMBOL_SHIFT);
  assign symbol_q_s10 = symbol_t'(derotator_freq_pass_s10.symbol.q >>> SYMBOL_SHIFT);
  assign quadrant_s10 = {
    frame_freq_flags_s10.pilot_label[1],
    frame_freq_flags_s10.pilot_label[1] ^ frame_freq_flags_s10.pilot_label[0]
  };
  assign first_s10 = (frame_freq_flags_s10.frame_position == '0) | frame_freq_decide_s10;
  assign pass_s10 = frame_freq_accumulate_s10 | frame_freq_decide_s10;

  // Scale the weak threshold to the power target in half octaves
  assign level_s10 = power_level(derotator_freq_pass_s10.configuration.gain_target);
  assign threshold_s10 = WEAK_THRESHOLDS[unsigned'(level_s10)];

  // Heed the pilots of a hierarchical or nested pass alone, the sets whose lock detector cannot
  // show a loop that has pulled in
  assign pilot_rule_s10 = mode_acquisition_set(
      derotator_freq_pass_s10.configuration.constellation_mode,
      derotator_freq_pass_s10.configuration.hierarchical
  );
  assign aligned_s10 = frame_freq_aligned_s10 & pilot_rule_s10;

  // Defer the first handoff of block B by one block when its pilots take a quadrant step. The
  // step turns the next block's pilots back, so they can show a loop that pulled in at another
  // rotation before frame lock.
  assign defer_s10 = frame_freq_quadrant_s10 & frame_freq_exact_s10 & pilot_rule_s10;

  // Hand off first at a found block at or past B, and re-estimate with a gain of 2^-s after it
  assign request_s10 = frame_freq_decide_s10 & ~frame_freq_handed_off_s10 & frame_freq_found_s10
      & frame_freq_due_s10 & ~derotator_freq_pass_s10.loop_hold & ~defer_s10;

  always_comb begin
    shift_s10 = '0;
    if (frame_freq_handed_off_s10) begin
      if (frame_freq_blocks_s10[3]) begin
        shift_s10 = shift_t'(3);
      end else if (frame_freq_blocks_s10[2]) begin
        shift_s10 = shift_t'(2);
      end else if (frame_freq_blocks_s10[1]) begin
        shift_s10 = shift_t'(1);
      end
    end
  end

  always_comb begin
    unique case (quadrant_s10)
      2'd0: begin
        stripped_i_s10 = symbol_i_s10;
        stripped_q_s10 = symbol_q_s10;
      end
      2'd1: begin
        stripped_i_s10 = symbol_q_s10;
        stripped_q_s10 = negate_symbol(symbol_i_s10);
      end
      2'd2: begin
        stripped_i_s10 = negate_symbol(symbol_i_s10);
        stripped_q_s10 = negate_symbol(symbol_q_s10);
      end
      default: begin
        stripped_i_s10 = negate_symbol(symbol_q_s10);
        stripped_q_s10 = symbol_i_s10;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s11 <= 1'b0;
      pass_s11       <= 1'b0;
      fresh_s11      <= 1'b0;
      request_s11    <= 1'b0;
      reestimate_s11 <= 1'b0;
    end else begin
      accumulate_s11 <= frame_freq_accumulate_s10;
      pass_s11       <= pass_s10;
      fresh_s11      <= frame_freq_decide_s10 & ~frame_freq_handed_off_s10;
      request_s11    <= request_s10;
      reestimate_s11 <= frame_freq_decide_s10 & frame_freq_handed_off_s10;
    end
  end

  // Form the three pre-additions
  always_ff @(posedge clk) begin
    if (pass_s10) begin
      first_s11 <= first_s10;
      clear_s11 <= frame_freq_clear_s10;
      found_s11 <= frame_freq_found_s10;
      hold_s11 <= derotator_freq_pass_s10.loop_hold;
      blind_s11 <= derotator_freq_pass_s10.configuration.constellation_mode == MODE_BLIND;
      aligned_s11 <= aligned_s10;
      threshold_s11 <= threshold_s10;
      threshold_negative_s11 <= -threshold_s10;
      shift_s11 <= shift_s10;
      current_i_s11 <= stripped_i_s10;
      current_q_s11 <= stripped_q_s10;
      previous_i_s11 <= bank_freq_data_s10.previous_i;
      current_sum_s11 <= pre_sum_t'(stripped_i_s10) + pre_sum_t'(stripped_q_s10);
      previous_sum_s11        <= -pre_sum_t'(bank_freq_data_s10.previous_q)
          - pre_sum_t'(bank_freq_data_s10.previous_i);
      previous_difference_s11 <= pre_sum_t'(bank_freq_data_s10.previous_i)
          - pre_sum_t'(bank_freq_data_s10.previous_q);
      sum_i_s11 <= bank_freq_data_s10.sum_i;
      sum_q_s11 <= bank_freq_data_s10.sum_q;
      channel_s11 <= derotator_freq_pass_s10.channel;
    end
  end

  // Judge the finished sum that the first payload symbol read
  assign weak_s11 = below_weak(
      sum_i_s11, threshold_s11, threshold_negative_s11
  ) & below_weak(
      sum_q_s11, threshold_s11, threshold_negative_s11
  );

  // Restart the sum after a missed block or a weak sum until the first handoff. The pass writes
  // the union with zero sums, so the next block starts from zero.
  assign restart_s11 = fresh_s11 & (~found_s11 | weak_s11);
  assign freq_frame_handed_off_s11 = request_s11 & ~weak_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s12 <= 1'b0;
      pass_s12       <= 1'b0;
      handoff_s12    <= 1'b0;
    end else begin
      accumulate_s12 <= accumulate_s11 | restart_s11;
      pass_s12       <= pass_s11;
      handoff_s12    <= freq_frame_handed_off_s11 | reestimate_s11;
    end
  end

  // Multiply, and zero a re-estimate from a missed block, a weak sum or a held loop
  always_ff @(posedge clk) begin
    if (pass_s11) begin
      first_s12          <= first_s11;
      current_i_s12      <= current_i_s11;
      current_q_s12      <= current_q_s11;
      common_product_s12 <= previous_i_s11 * current_sum_s11;
      real_product_s12   <= current_q_s11 * previous_difference_s11;
      imag_product_s12   <= current_i_s11 * previous_sum_s11;
      sum_i_s12          <= (clear_s11 | restart_s11) ? '0 : sum_i_s11;
      sum_q_s12          <= (clear_s11 | restart_s11) ? '0 : sum_q_s11;
      // Give a blind channel no re-estimate. Its lock detector judges with the QPSK set until
      // its first winner, so neither L nor the settled judgement shows that its loop pulled in.
      zero_s12           <= reestimate_s11 & (~found_s11 | weak_s11 | hold_s11 | blind_s11);
      blind_s12          <= blind_s11;
      aligned_s12        <= aligned_s11;
      shift_s12          <= shift_s11;
      channel_s12        <= channel_s11;
    end
  end

  // Add the products and round off the low bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s13 <= 1'b0;
      pass_s13       <= 1'b0;
      handoff_s13    <= 1'b0;
    end else begin
      accumulate_s13 <= accumulate_s12;
      pass_s13       <= pass_s12;
      handoff_s13    <= handoff_s12;
    end
  end

  // Hand off zero to a locked phase loop, whose integrator already holds the frequency
  always_ff @(posedge clk) begin
    if (pass_s12) begin
      first_s13 <= first_s12;
      current_i_s13 <= current_i_s12;
      current_q_s13 <= current_q_s12;
      term_i_s13 <= term_t'((lag_t'(common_product_s12) - lag_t'(real_product_s12)
          + lag_t'(1 << (TERM_SHIFT - 1))) >>> TERM_SHIFT);
      term_q_s13 <= term_t'((lag_t'(common_product_s12) + lag_t'(imag_product_s12)
          + lag_t'(1 << (TERM_SHIFT - 1))) >>> TERM_SHIFT);
      sum_i_s13 <= sum_i_s12;
      sum_q_s13 <= sum_q_s12;
      zero_s13 <= zero_s12 | detector_freq_locked_s12;
      blind_s13 <= blind_s12;
      aligned_s13 <= aligned_s12;
      shift_s13 <= shift_s12;
      channel_s13 <= channel_s12;
    end
  end

  // Accumulate, except at the first pilot of a block and at the first payload symbol
  assign sum_i_next_s13 = first_s13 ? sum_i_s13 : add_saturate(sum_i_s13, term_i_s13);
  assign sum_q_next_s13 = first_s13 ? sum_q_s13 : add_saturate(sum_q_s13, term_q_s13);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_bank_write_s14 <= 1'b0;
      handoff_s14         <= 1'b0;
    end else begin
      freq_bank_write_s14 <= accumulate_s13;
      handoff_s14         <= handoff_s13;
    end
  end

  // Leave the kept bits to the frame sync, which puts them back as the pass read them
  always_ff @(posedge clk) begin
    if (pass_s13) begin
      freq_bank_data_s14.kept_high   <= '0;
      freq_bank_data_s14.kept_middle <= '0;
      freq_bank_data_s14.kept_low    <= '0;
      freq_bank_data_s14.sum_i       <= sum_i_next_s13;
      freq_bank_data_s14.sum_q       <= sum_q_next_s13;
      freq_bank_data_s14.previous_i  <= current_i_s13;
      freq_bank_data_s14.previous_q  <= current_q_s13;
      zero_s14                       <= zero_s13;
      blind_s14                      <= blind_s13;
      aligned_s14                    <= aligned_s13;
      shift_s14                      <= shift_s13;
      channel_s14                    <= channel_s13;
    end
  end

  // Find the leading one of either component
  assign magnitude_s14 = magnitude(freq_bank_data_s14.sum_i) | magnitude(freq_bank_data_s14.sum_q);

  always_comb begin
    lead_s14 = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_WIDTH; bit_index++) begin
      if (magnitude_s14[bit_index]) begin
        lead_s14 = LEAD_WIDTH'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_s15 <= 1'b0;
    end else begin
      handoff_s15 <= handoff_s14;
    end
  end

  // Zero any handoff to a loop that the lock detector finds settled as well. A blind channel's
  // first handoff ignores the judgement, which its lock detector forms with the QPSK set.
  always_ff @(posedge clk) begin
    if (handoff_s14) begin
      lead_s15    <= lead_s14;
      zero_s15    <= (magnitude_s14 == '0) | zero_s14 | (detector_freq_settled_s14 & ~blind_s14);
      aligned_s15 <= aligned_s14;
      shift_s15   <= shift_s14;
      sum_i_s15   <= freq_bank_data_s14.sum_i;
      sum_q_s15   <= freq_bank_data_s14.sum_q;
      channel_s15 <= channel_s14;
    end
  end

  // Shift the leading one to bit 13
  always_comb begin
    if (lead_s15 > LEAD_WIDTH'(NORMAL_LEAD)) begin
      cordic_x_s15 = cordic_input_t'(sum_i_s15 >>> (lead_s15 - LEAD_WIDTH'(NORMAL_LEAD)));
      cordic_y_s15 = cordic_input_t'(sum_q_s15 >>> (lead_s15 - LEAD_WIDTH'(NORMAL_LEAD)));
    end else begin
      cordic_x_s15 = cordic_input_t'(sum_i_s15 <<< (LEAD_WIDTH'(NORMAL_LEAD) - lead_s15));
      cordic_y_s15 = cordic_input_t'(sum_q_s15 <<< (LEAD_WIDTH'(NORMAL_LEAD) - lead_s15));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_s16 <= 1'b0;
    end else begin
      handoff_s16 <= handoff_s15;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_s15) begin
      cordic_x_s16 <= cordic_x_s15;
      cordic_y_s16 <= cordic_y_s15;
      zero_s16     <= zero_s15;
      aligned_s16  <= aligned_s15;
      shift_s16    <= shift_s15;
      channel_s16  <= channel_s15;
    end
  end

  // Take the angle of the sum
  jd_cordic_vector #(
      .INPUT_WIDTH(CORDIC_INPUT_WIDTH),
      .ITERATIONS (CORDIC_ITERATIONS)
  ) u_cordic (
      .clk                 (clk),
      .rst_n               (rst_n),
      .user_cordic_valid_s0(handoff_s16),
      .user_cordic_x_s0    (cordic_x_s16),
      .user_cordic_y_s0    (cordic_y_s16),
      .cordic_user_valid   (cordic_valid_s25),
      .cordic_user_angle   (cordic_angle_s25)
  );

  // Delay the sideband alongside the CORDIC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_cordic <= '0;
    end else begin
      handoff_cordic <= {handoff_cordic[CORDIC_LATENCY-3:0], handoff_s16};
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_s16) begin
      channel_cordic[0] <= channel_s16;
      zero_cordic[0]    <= zero_s16;
      aligned_cordic[0] <= aligned_s16;
      shift_cordic[0]   <= shift_s16;
    end
  end

  for (genvar stage = 1; stage < CORDIC_LATENCY; stage++) begin : g_sideband
    always_ff @(posedge clk) begin
      if (handoff_cordic[stage-1]) begin
        channel_cordic[stage] <= channel_cordic[stage-1];
        zero_cordic[stage]    <= zero_cordic[stage-1];
        aligned_cordic[stage] <= aligned_cordic[stage-1];
        shift_cordic[stage]   <= shift_cordic[stage-1];
      end
    end
  end

  // Scale the angle per symbol to the integrator's units, after the re-estimate's gain
  assign estimate_s25 = angle_t'(cordic_angle_s25) >>> shift_cordic[CORDIC_LATENCY-1];

  // Zero the handoff of a loop settled on its pilots, which turns by less than 2^-9 cycle per
  // symbol. The bound applies to the angle before the shift by s.
  assign pilot_settled_s25 = aligned_cordic[CORDIC_LATENCY-1]
      & (angle_t'(cordic_angle_s25) < angle_t'(ALIGNED_ANGLE_LIMIT))
      & (angle_t'(cordic_angle_s25) > -angle_t'(ALIGNED_ANGLE_LIMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_derotator_handoff_s26 <= '0;
    end else begin
      freq_derotator_handoff_s26.valid <= cordic_valid_s25;
      if (cordic_valid_s25) begin
        freq_derotator_handoff_s26.channel <= channel_cordic[CORDIC_LATENCY-1];
        freq_derotator_handoff_s26.freq <= (zero_cordic[CORDIC_LATENCY-1] | pilot_settled_s25) ? '0
            : freq_t'(estimate_s25) <<< ANGLE_TO_FREQ_SHIFT;
      end
    end
  end

endmodule
