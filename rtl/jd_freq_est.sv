// Pilot frequency estimator
module jd_freq_est
  import jd_pkg::*;
  import jd_cordic_vector_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  rotated_pass_t       derotator_freq_pass_s10,
    input  frame_flags_t        frame_freq_flags_s10,
    input  logic                frame_freq_accumulate_s10,
    input  logic                frame_freq_clear_s10,
    input  logic                frame_freq_handoff_s10,
    input  logic                frame_freq_found_s11,
    input  logic                frame_freq_keep_s11,
    input  logic                detector_freq_locked_s12,
    input  union_freq_t         bank_freq_data_s10,
    output logic                freq_bank_write_s14,
    output union_freq_t         freq_bank_data_s14,
    output logic                freq_frame_weak_s11,
    output freq_handoff_write_t freq_derotator_handoff_s26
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

  typedef logic signed [FREQ_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic signed [PRE_SUM_WIDTH-1:0] pre_sum_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [LAG_WIDTH-1:0] lag_t;
  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [FREQ_SUM_WIDTH-1:0] sum_t;
  typedef logic [MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic signed [CORDIC_INPUT_WIDTH-1:0] cordic_input_t;

  // Control, stages 11 to 26
  logic accumulate_s11;
  logic accumulate_s12;
  logic accumulate_s13;
  logic handoff_s11;
  logic last_s11;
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
  logic last_s10;
  logic weak_s10;

  logic first_s11;
  logic clear_s11;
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

  logic first_s13;
  symbol_t current_i_s13;
  symbol_t current_q_s13;
  term_t term_i_s13;
  term_t term_q_s13;
  sum_t sum_i_s13;
  sum_t sum_q_s13;
  logic locked_s13;

  sum_t sum_i_next_s13;
  sum_t sum_q_next_s13;

  logic locked_s14;
  magnitude_t magnitude_s14;
  logic [LEAD_WIDTH-1:0] lead_s14;
  logic [LEAD_WIDTH-1:0] lead_s15;
  logic zero_s15;
  sum_t sum_i_s15;
  sum_t sum_q_s15;
  cordic_input_t cordic_x_s15;
  cordic_input_t cordic_y_s15;
  cordic_input_t cordic_x_s16;
  cordic_input_t cordic_y_s16;
  logic zero_s16;
  logic [CORDIC_LATENCY-1:0] zero_cordic;

  logic cordic_valid_s25;
  logic unused_inputs;
  logic [CORDIC_ANGLE_WIDTH-1:0] cordic_angle_s25;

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

  // Test |value| < 2^14 on the high bits alone, to keep the read path short
  function automatic logic below_weak(sum_t value);
    logic [FREQ_SUM_WIDTH-WEAK_LOG2-1:0] high;
    high = value[FREQ_SUM_WIDTH-1:WEAK_LOG2];
    return (high == '0) | ((high == '1) & (value[WEAK_LOG2-1:0] != '0));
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
    derotator_freq_pass_s10.loop_hold,
    derotator_freq_pass_s10.commit_pending,
    derotator_freq_pass_s10.configuration,
    frame_freq_flags_s10.frame_lock,
    frame_freq_flags_s10.frame_start,
    frame_freq_flags_s10.pilot,
    frame_freq_flags_s10.first_payload,
    frame_freq_flags_s10.slip,
    frame_freq_flags_s10.class_window,
    frame_freq_flags_s10.coast,
    frame_freq_flags_s10.class_applied,
    frame_freq_flags_s10.class_constellation,
    bank_freq_data_s10.unused
  };

  // Strip the known pilot with swaps and negations
  assign symbol_i_s10 = symbol_t'(derotator_freq_pass_s10.symbol.i >>> SYMBOL_SHIFT);
  assign symbol_q_s10 = symbol_t'(derotator_freq_pass_s10.symbol.q >>> SYMBOL_SHIFT);
  assign quadrant_s10 = {
    frame_freq_flags_s10.pilot_label[1],
    frame_freq_flags_s10.pilot_label[1] ^ frame_freq_flags_s10.pilot_label[0]
  };
  assign first_s10 = (frame_freq_flags_s10.frame_position == '0);
  assign last_s10 = (frame_freq_flags_s10.frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1));

  // Judge the sum that pilot 35 read, before its own product
  assign weak_s10 = below_weak(bank_freq_data_s10.sum_i) & below_weak(bank_freq_data_s10.sum_q);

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
      handoff_s11    <= 1'b0;
      last_s11       <= 1'b0;
    end else begin
      accumulate_s11 <= frame_freq_accumulate_s10;
      handoff_s11    <= frame_freq_accumulate_s10 & frame_freq_handoff_s10;
      last_s11       <= frame_freq_accumulate_s10 & last_s10;
    end
  end

  // Form the three pre-additions
  always_ff @(posedge clk) begin
    if (frame_freq_accumulate_s10) begin
      first_s11 <= first_s10;
      clear_s11 <= frame_freq_clear_s10;
      weak_s11 <= weak_s10;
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

  // Restart the sum after a missed block or a weak sum that keeps lock. The pass then adds no
  // product, so the union holds zero for the next block.
  assign restart_s11 = last_s11 & frame_freq_keep_s11 & (~frame_freq_found_s11 | weak_s11);
  assign freq_frame_weak_s11 = last_s11 & weak_s11;

  // Multiply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s12 <= 1'b0;
      handoff_s12    <= 1'b0;
    end else begin
      accumulate_s12 <= accumulate_s11;
      handoff_s12    <= handoff_s11 & frame_freq_keep_s11 & frame_freq_found_s11 & ~weak_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate_s11) begin
      first_s12          <= first_s11 | restart_s11;
      current_i_s12      <= current_i_s11;
      current_q_s12      <= current_q_s11;
      common_product_s12 <= previous_i_s11 * current_sum_s11;
      real_product_s12   <= current_q_s11 * previous_difference_s11;
      imag_product_s12   <= current_i_s11 * previous_sum_s11;
      sum_i_s12          <= (clear_s11 | restart_s11) ? '0 : sum_i_s11;
      sum_q_s12          <= (clear_s11 | restart_s11) ? '0 : sum_q_s11;
      channel_s12        <= channel_s11;
    end
  end

  // Add the products and drop the low bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s13 <= 1'b0;
      handoff_s13    <= 1'b0;
    end else begin
      accumulate_s13 <= accumulate_s12;
      handoff_s13    <= handoff_s12;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate_s12) begin
      first_s13 <= first_s12;
      current_i_s13 <= current_i_s12;
      current_q_s13 <= current_q_s12;
      term_i_s13 <= term_t'((lag_t'(common_product_s12) - lag_t'(real_product_s12)) >>> TERM_SHIFT);
      term_q_s13 <= term_t'((lag_t'(common_product_s12) + lag_t'(imag_product_s12)) >>> TERM_SHIFT);
      sum_i_s13 <= sum_i_s12;
      sum_q_s13 <= sum_q_s12;
      locked_s13 <= detector_freq_locked_s12;
      channel_s13 <= channel_s12;
    end
  end

  // Accumulate, except at the first pilot of a block and at a restart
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

  always_ff @(posedge clk) begin
    if (accumulate_s13) begin
      freq_bank_data_s14.unused     <= '0;
      freq_bank_data_s14.sum_i      <= sum_i_next_s13;
      freq_bank_data_s14.sum_q      <= sum_q_next_s13;
      freq_bank_data_s14.previous_i <= current_i_s13;
      freq_bank_data_s14.previous_q <= current_q_s13;
      locked_s14                    <= locked_s13;
      channel_s14                   <= channel_s13;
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

  // Hand off zero to a locked phase loop, whose integrator already holds the frequency
  always_ff @(posedge clk) begin
    if (handoff_s14) begin
      lead_s15    <= lead_s14;
      zero_s15    <= (magnitude_s14 == '0) | locked_s14;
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
    end
  end

  for (genvar stage = 1; stage < CORDIC_LATENCY; stage++) begin : g_sideband
    always_ff @(posedge clk) begin
      if (handoff_cordic[stage-1]) begin
        channel_cordic[stage] <= channel_cordic[stage-1];
        zero_cordic[stage]    <= zero_cordic[stage-1];
      end
    end
  end

  // Scale the angle per symbol to the integrator's units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_derotator_handoff_s26 <= '0;
    end else begin
      freq_derotator_handoff_s26.valid <= cordic_valid_s25;
      if (cordic_valid_s25) begin
        freq_derotator_handoff_s26.channel <= channel_cordic[CORDIC_LATENCY-1];
        freq_derotator_handoff_s26.freq <= zero_cordic[CORDIC_LATENCY-1] ? '0
            : freq_t'(signed'(cordic_angle_s25)) <<< ANGLE_TO_FREQ_SHIFT;
      end
    end
  end

endmodule
