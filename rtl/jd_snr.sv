// SNR estimate and LLR scale
module jd_snr
  import jd_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Loop hold, commit and the other loops' configuration are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rotated_pass_t  derotator_snr_pass_s10,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frame_flags_t   frame_snr_flags_s10,
    input  logic           detector_snr_phase_lock_s14,
    input  channel_clear_t ingress_ctx_clear,
    output power_measure_t snr_agc_power_s13,
    output output_pass_t   snr_hold_pass_s24,
    output snr_status_t    snr_regs_status_s24
);

  localparam int unsigned SQUARE_WIDTH = 2 * SIGNAL_WIDTH;
  localparam int unsigned SUM_SQUARE_WIDTH = SQUARE_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = SIGNAL_WIDTH + 1;
  localparam int unsigned MULTIPLE_WIDTH = SIGNAL_WIDTH + 4;
  localparam int unsigned TANGENT_WIDTH = MAGNITUDE_WIDTH + 8;
  localparam int unsigned TERM_WIDTH = MULTIPLE_WIDTH + 1;
  localparam int unsigned CROSS_WIDTH = TERM_WIDTH + 14;
  localparam int unsigned LEVEL_SQUARE_WIDTH = 26;
  localparam int unsigned ERROR_WIDTH = SUM_SQUARE_WIDTH + 3;
  localparam int unsigned NOISE_VALUE_WIDTH = 27;
  localparam int unsigned NOISE_SUM_WIDTH = NOISE_VALUE_WIDTH + 2;
  localparam int unsigned NOISE_SHIFT = 7;
  localparam int unsigned NOISE_HALF = 1 << (NOISE_SHIFT - 1);
  localparam int unsigned HIGH_BIT_WIDTH = 5;
  localparam int unsigned MANTISSA_ONE = 1 << NOISE_MANTISSA_WIDTH;
  localparam int unsigned POWER_SHIFT = 14;
  localparam int unsigned SCALE_INDEX_WIDTH = 8;
  localparam logic [NOISE_VALUE_WIDTH-1:0] NOISE_VALUE_MAX = NOISE_VALUE_WIDTH'(4095) << 15;
  localparam noise_t NOISE_DEFAULT = '{exponent: 4'd12, mantissa: '0};
  localparam snr_ctx_t CLEAR_CONTEXT = '{spare: 1'b0, noise: NOISE_DEFAULT};

  // Decision thresholds and units in Q4.12
  localparam int unsigned QAM16_OUTER = 2591;
  localparam int unsigned QAM64_LEVEL3 = 1265;
  localparam int unsigned QAM64_LEVEL5 = 2529;
  localparam int unsigned QAM64_LEVEL7 = 3793;

  typedef enum logic [1:0] {
    UNIT_632  = 2'd0,
    UNIT_1295 = 2'd1,
    UNIT_2896 = 2'd2,
    UNIT_4096 = 2'd3
  } unit_e;

  typedef struct packed {
    logic           drain;
    logic           strobe;
    channel_t       channel;
    symbol_count_t  symbol_count;
    complex_t       symbol;
    frame_flags_t   frame;
    constellation_e constellation;
    logic           phase_lock;
  } snr_pass_t;

  localparam int unsigned FIRST_STAGE = 10;
  localparam int unsigned LAST_STAGE = FIRST_STAGE + SNR_LATENCY;

  snr_pass_t pass_s[LAST_STAGE+1];
  logic valid_s[LAST_STAGE+1];
  logic symbol_s[LAST_STAGE+1];
  logic update_s[LAST_STAGE+1];
  logic context_read_s[LAST_STAGE+1];

  // Power side of the pass
  sample_count_t sample_count_s11, sample_count_s12, sample_count_s13;
  logic gain_freeze_s11, gain_freeze_s12, gain_freeze_s13;
  logic [7:0] gain_target_s11, gain_target_s12, gain_target_s13;
  logic [2:0] gain_block_code_s11, gain_block_code_s12, gain_block_code_s13;

  logic signed [SQUARE_WIDTH-1:0] square_i_s12;
  logic signed [SQUARE_WIDTH-1:0] square_q_s12;
  logic [MAGNITUDE_WIDTH-1:0] magnitude_i_s11, magnitude_i_s12;
  logic [MAGNITUDE_WIDTH-1:0] magnitude_q_s11, magnitude_q_s12;
  logic signed [MULTIPLE_WIDTH-1:0] multiple_i_s11[4];
  logic signed [MULTIPLE_WIDTH-1:0] multiple_q_s11[4];
  logic signed [MULTIPLE_WIDTH-1:0] multiple_i_s12[4];
  logic signed [MULTIPLE_WIDTH-1:0] multiple_q_s12[4];
  logic signed [MULTIPLE_WIDTH-1:0] multiple_i_s13[4];
  logic signed [MULTIPLE_WIDTH-1:0] multiple_q_s13[4];
  logic [SUM_SQUARE_WIDTH-1:0] sum_square_s13, sum_square_s14;
  logic [SUM_SQUARE_WIDTH-1:0] sum_square_s15, sum_square_s16, sum_square_s17;
  logic [TANGENT_WIDTH-1:0] tangent_i_s12, tangent_q_s12;
  logic [2:0] level_i_s12, level_q_s12;
  logic [2:0] level_i_s13, level_q_s13;
  logic negative_i_s13, negative_q_s13;
  unit_e unit_s13, unit_s14, unit_s15;
  logic signed [TERM_WIDTH-1:0] term_i_s14, term_q_s14;
  logic [LEVEL_SQUARE_WIDTH-1:0] level_square_i_s14, level_square_q_s14;
  logic signed [TERM_WIDTH:0] cross_sum_s15;
  logic [LEVEL_SQUARE_WIDTH:0] level_square_s15, level_square_s16, level_square_s17;
  logic signed [CROSS_WIDTH-1:0] cross_part_a_s16, cross_part_b_s16;
  logic signed [CROSS_WIDTH-1:0] cross_s17;
  logic signed [ERROR_WIDTH-1:0] error_s18;
  logic [NOISE_VALUE_WIDTH-1:0] error_clamped_s19;
  noise_t noise_old_s18, noise_old_s19, noise_old_s20, noise_old_s21, noise_old_s22;
  logic [NOISE_VALUE_WIDTH-1:0] noise_value_s19, noise_value_s20;
  logic signed [NOISE_SUM_WIDTH-1:0] noise_difference_s20;
  logic [NOISE_VALUE_WIDTH:0] noise_next_s21, noise_next_s22;
  logic [HIGH_BIT_WIDTH-1:0] high_bit_s22;
  noise_t noise_normalized_s22;
  noise_t noise_s23, noise_s24;
  llr_scale_t scale_s24;
  logic [SCALE_MANTISSA_WIDTH-1:0] scale_mantissa_s23;

  constellation_e constellation_s10;
  logic known_s10;
  logic coast_s10;

  // Context bank
  logic snr_bank_read;
  channel_t snr_bank_read_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  snr_ctx_t bank_snr_read_data;  // the spare bit is never read
  /* verilator lint_on UNUSEDSIGNAL */
  logic snr_bank_write;
  snr_ctx_t snr_bank_write_data;

  // Pick the constellation, the classifier's for a blind channel
  always_comb begin
    constellation_s10 = mode_constellation(derotator_snr_pass_s10.configuration.constellation_mode);
    known_s10 = mode_announced(derotator_snr_pass_s10.configuration.constellation_mode);
    if (derotator_snr_pass_s10.configuration.constellation_mode == MODE_BLIND) begin
      constellation_s10 = frame_snr_flags_s10.class_constellation;
      known_s10 = frame_snr_flags_s10.class_applied;
    end
  end

  assign pass_s[FIRST_STAGE] = '{
          drain: derotator_snr_pass_s10.drain,
          strobe: derotator_snr_pass_s10.strobe,
          channel: derotator_snr_pass_s10.channel,
          symbol_count: derotator_snr_pass_s10.symbol_count,
          symbol: derotator_snr_pass_s10.symbol,
          frame: frame_snr_flags_s10,
          constellation: constellation_s10,
          phase_lock: 1'b0
      };
  assign valid_s[FIRST_STAGE] = derotator_snr_pass_s10.valid;
  assign symbol_s[FIRST_STAGE] = derotator_snr_pass_s10.valid && derotator_snr_pass_s10.strobe
      && !derotator_snr_pass_s10.drain;
  // Keep a held payload, which carries no signal, out of the noise estimate
  assign coast_s10 = frame_snr_flags_s10.class_window || frame_snr_flags_s10.coast;
  assign update_s[FIRST_STAGE] = symbol_s[FIRST_STAGE] && frame_snr_flags_s10.frame_lock
      && (frame_snr_flags_s10.pilot || (known_s10 && !coast_s10));
  assign context_read_s[FIRST_STAGE] = symbol_s[FIRST_STAGE]
      || (derotator_snr_pass_s10.valid && derotator_snr_pass_s10.drain);

  // Carry the pass down the pipeline
  for (genvar stage = FIRST_STAGE; stage < LAST_STAGE; stage++) begin : g_pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[stage+1] <= 1'b0;
        symbol_s[stage+1] <= 1'b0;
        update_s[stage+1] <= 1'b0;
        context_read_s[stage+1] <= 1'b0;
      end else begin
        valid_s[stage+1] <= valid_s[stage];
        symbol_s[stage+1] <= symbol_s[stage];
        update_s[stage+1] <= update_s[stage];
        context_read_s[stage+1] <= context_read_s[stage];
      end
    end

    // Take the phase lock when the detector delivers it
    always_ff @(posedge clk) begin
      if (valid_s[stage]) begin
        pass_s[stage+1] <= pass_s[stage];
        if (stage == 14) begin
          pass_s[stage+1].phase_lock <= detector_snr_phase_lock_s14 && symbol_s[stage];
        end
      end
    end
  end

  // Take magnitudes and level multiples
  always_ff @(posedge clk) begin
    if (symbol_s[10]) begin
      magnitude_i_s11 <= pass_s[10].symbol.i[SIGNAL_WIDTH-1]
          ? MAGNITUDE_WIDTH'(-MAGNITUDE_WIDTH'(signed'(pass_s[10].symbol.i)))
          : MAGNITUDE_WIDTH'(pass_s[10].symbol.i);
      magnitude_q_s11 <= pass_s[10].symbol.q[SIGNAL_WIDTH-1]
          ? MAGNITUDE_WIDTH'(-MAGNITUDE_WIDTH'(signed'(pass_s[10].symbol.q)))
          : MAGNITUDE_WIDTH'(pass_s[10].symbol.q);
      multiple_i_s11[0] <= MULTIPLE_WIDTH'(pass_s[10].symbol.i);
      multiple_i_s11[1] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.i) <<< 1)
          + MULTIPLE_WIDTH'(pass_s[10].symbol.i);
      multiple_i_s11[2] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.i) <<< 2)
          + MULTIPLE_WIDTH'(pass_s[10].symbol.i);
      multiple_i_s11[3] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.i) <<< 3)
          - MULTIPLE_WIDTH'(pass_s[10].symbol.i);
      multiple_q_s11[0] <= MULTIPLE_WIDTH'(pass_s[10].symbol.q);
      multiple_q_s11[1] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.q) <<< 1)
          + MULTIPLE_WIDTH'(pass_s[10].symbol.q);
      multiple_q_s11[2] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.q) <<< 2)
          + MULTIPLE_WIDTH'(pass_s[10].symbol.q);
      multiple_q_s11[3] <= (MULTIPLE_WIDTH'(pass_s[10].symbol.q) <<< 3)
          - MULTIPLE_WIDTH'(pass_s[10].symbol.q);
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s[10]) begin
      sample_count_s11 <= derotator_snr_pass_s10.sample_count;
      gain_freeze_s11 <= derotator_snr_pass_s10.configuration.gain_freeze;
      gain_target_s11 <= derotator_snr_pass_s10.configuration.gain_target;
      gain_block_code_s11 <= derotator_snr_pass_s10.configuration.gain_block_code;
    end
  end

  // Square the registered symbol
  always_ff @(posedge clk) begin
    if (symbol_s[11]) begin
      square_i_s12 <= pass_s[11].symbol.i * pass_s[11].symbol.i;
      square_q_s12 <= pass_s[11].symbol.q * pass_s[11].symbol.q;
    end
  end

  // Compare the magnitudes
  always_ff @(posedge clk) begin
    if (symbol_s[11]) begin
      magnitude_i_s12 <= magnitude_i_s11;
      magnitude_q_s12 <= magnitude_q_s11;
      tangent_i_s12 <= (TANGENT_WIDTH'(magnitude_i_s11) << 7) - (TANGENT_WIDTH'(magnitude_i_s11) << 5)
          + (TANGENT_WIDTH'(magnitude_i_s11) << 3) + (TANGENT_WIDTH'(magnitude_i_s11) << 1);
      tangent_q_s12 <= (TANGENT_WIDTH'(magnitude_q_s11) << 7) - (TANGENT_WIDTH'(magnitude_q_s11) << 5)
          + (TANGENT_WIDTH'(magnitude_q_s11) << 3) + (TANGENT_WIDTH'(magnitude_q_s11) << 1);
      level_i_s12 <= qam_level(pass_s[11].constellation, magnitude_i_s11);
      level_q_s12 <= qam_level(pass_s[11].constellation, magnitude_q_s11);
      multiple_i_s12 <= multiple_i_s11;
      multiple_q_s12 <= multiple_q_s11;
      sample_count_s12 <= sample_count_s11;
      gain_freeze_s12 <= gain_freeze_s11;
      gain_target_s12 <= gain_target_s11;
      gain_block_code_s12 <= gain_block_code_s11;
    end
  end

  // Level of a QAM coordinate, 1 for the PSK constellations
  function automatic logic [2:0] qam_level(constellation_e constellation,
                                           logic [MAGNITUDE_WIDTH-1:0] magnitude);
    logic [2:0] level;
    level = 3'd1;
    if (constellation == CONST_16QAM) begin
      level = (magnitude >= MAGNITUDE_WIDTH'(QAM16_OUTER)) ? 3'd3 : 3'd1;
    end else if (constellation == CONST_64QAM) begin
      if (magnitude >= MAGNITUDE_WIDTH'(QAM64_LEVEL7)) begin
        level = 3'd7;
      end else if (magnitude >= MAGNITUDE_WIDTH'(QAM64_LEVEL5)) begin
        level = 3'd5;
      end else if (magnitude >= MAGNITUDE_WIDTH'(QAM64_LEVEL3)) begin
        level = 3'd3;
      end
    end
    return level;
  endfunction

  // Send the power to gain control
  // The sum of two 16-bit squares stays below 2^31, so the power needs no clamp.
  always_ff @(posedge clk) begin
    if (symbol_s[12]) begin
      sample_count_s13 <= sample_count_s12;
      gain_freeze_s13 <= gain_freeze_s12;
      gain_target_s13 <= gain_target_s12;
      gain_block_code_s13 <= gain_block_code_s12;
      sum_square_s13 <= SUM_SQUARE_WIDTH'(unsigned'(square_i_s12))
          + SUM_SQUARE_WIDTH'(unsigned'(square_q_s12));
    end
  end

  assign snr_agc_power_s13 = '{
          valid: symbol_s[13],
          channel: pass_s[13].channel,
          sample_count: sample_count_s13,
          gain_freeze: gain_freeze_s13,
          gain_target: gain_target_s13,
          gain_block_code: gain_block_code_s13,
          frame_lock: pass_s[13].frame.frame_lock,
          frame_position: pass_s[13].frame.frame_position,
          power: POWER_WIDTH'(sum_square_s13 >> POWER_SHIFT)
      };

  // Decide the nearest point
  always_ff @(posedge clk) begin
    if (symbol_s[12]) begin
      multiple_i_s13 <= multiple_i_s12;
      multiple_q_s13 <= multiple_q_s12;
      negative_i_s13 <= pass_s[12].symbol.i[SIGNAL_WIDTH-1];
      negative_q_s13 <= pass_s[12].symbol.q[SIGNAL_WIDTH-1];
      level_i_s13 <= level_i_s12;
      level_q_s13 <= level_q_s12;
      unit_s13 <= UNIT_2896;
      if (pass_s[12].frame.pilot) begin
        negative_i_s13 <= pass_s[12].frame.pilot_label[0];
        negative_q_s13 <= pass_s[12].frame.pilot_label[1];
        level_i_s13 <= 3'd1;
        level_q_s13 <= 3'd1;
      end else begin
        unique case (pass_s[12].constellation)
          CONST_16QAM: unit_s13 <= UNIT_1295;
          CONST_64QAM: unit_s13 <= UNIT_632;
          CONST_8PSK: begin
            if ((TANGENT_WIDTH'(magnitude_q_s12) << 8) < tangent_i_s12) begin
              unit_s13 <= UNIT_4096;
              level_q_s13 <= 3'd0;
            end else if ((TANGENT_WIDTH'(magnitude_i_s12) << 8) < tangent_q_s12) begin
              unit_s13 <= UNIT_4096;
              level_i_s13 <= 3'd0;
            end
          end
          default: unit_s13 <= UNIT_2896;
        endcase
      end
    end
  end

  // Form the signed level products and the point energy
  always_ff @(posedge clk) begin
    if (symbol_s[13]) begin
      term_i_s14 <= signed_term(multiple_i_s13, level_i_s13, negative_i_s13);
      term_q_s14 <= signed_term(multiple_q_s13, level_q_s13, negative_q_s13);
      level_square_i_s14 <= level_square(unit_s13, level_i_s13);
      level_square_q_s14 <= level_square(unit_s13, level_q_s13);
      unit_s14 <= unit_s13;
      sum_square_s14 <= sum_square_s13;
    end
  end

  function automatic logic signed [TERM_WIDTH-1:0] signed_term(
      logic signed [MULTIPLE_WIDTH-1:0] multiple[4], logic [2:0] level, logic negative);
    logic signed [TERM_WIDTH-1:0] term;
    unique case (level)
      3'd1: term = TERM_WIDTH'(multiple[0]);
      3'd3: term = TERM_WIDTH'(multiple[1]);
      3'd5: term = TERM_WIDTH'(multiple[2]);
      3'd7: term = TERM_WIDTH'(multiple[3]);
      default: term = '0;
    endcase
    return negative ? -term : term;
  endfunction

  function automatic logic [LEVEL_SQUARE_WIDTH-1:0] level_square(unit_e unit, logic [2:0] level);
    logic [LEVEL_SQUARE_WIDTH-1:0] value;
    value = '0;
    unique case (unit)
      UNIT_632: begin
        unique case (level)
          3'd1: value = LEVEL_SQUARE_WIDTH'(399424);
          3'd3: value = LEVEL_SQUARE_WIDTH'(3594816);
          3'd5: value = LEVEL_SQUARE_WIDTH'(9985600);
          3'd7: value = LEVEL_SQUARE_WIDTH'(19571776);
          default: value = '0;
        endcase
      end
      UNIT_1295:
      value = (level == 3'd3) ? LEVEL_SQUARE_WIDTH'(15093225) : LEVEL_SQUARE_WIDTH'(1677025);
      UNIT_2896: value = LEVEL_SQUARE_WIDTH'(8386816);
      default: value = (level == 3'd1) ? LEVEL_SQUARE_WIDTH'(16777216) : '0;
    endcase
    return value;
  endfunction

  // Sum the two coordinates
  always_ff @(posedge clk) begin
    if (symbol_s[14]) begin
      cross_sum_s15 <= (TERM_WIDTH + 1)'(term_i_s14) + (TERM_WIDTH + 1)'(term_q_s14);
      level_square_s15 <= (LEVEL_SQUARE_WIDTH + 1)'(level_square_i_s14)
          + (LEVEL_SQUARE_WIDTH + 1)'(level_square_q_s14);
      unit_s15 <= unit_s14;
      sum_square_s15 <= sum_square_s14;
    end
  end

  // Multiply by the unit in two halves
  logic signed [CROSS_WIDTH-1:0] cross_wide_s15;
  assign cross_wide_s15 = CROSS_WIDTH'(cross_sum_s15);

  always_ff @(posedge clk) begin
    if (symbol_s[15]) begin
      unique case (unit_s15)
        UNIT_632: begin
          cross_part_a_s16 <= (cross_wide_s15 <<< 9) + (cross_wide_s15 <<< 7);
          cross_part_b_s16 <= -(cross_wide_s15 <<< 3);
        end
        UNIT_1295: begin
          cross_part_a_s16 <= (cross_wide_s15 <<< 10) + (cross_wide_s15 <<< 8);
          cross_part_b_s16 <= (cross_wide_s15 <<< 4) - cross_wide_s15;
        end
        UNIT_2896: begin
          cross_part_a_s16 <= (cross_wide_s15 <<< 12) - (cross_wide_s15 <<< 10);
          cross_part_b_s16 <= (cross_wide_s15 <<< 6) + (cross_wide_s15 <<< 4)
              - (cross_wide_s15 <<< 8);
        end
        default: begin
          cross_part_a_s16 <= cross_wide_s15 <<< 12;
          cross_part_b_s16 <= '0;
        end
      endcase
      level_square_s16 <= level_square_s15;
      sum_square_s16   <= sum_square_s15;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s[16]) begin
      cross_s17 <= cross_part_a_s16 + cross_part_b_s16;
      level_square_s17 <= level_square_s16;
      sum_square_s17 <= sum_square_s16;
    end
  end

  // Form the squared error
  always_ff @(posedge clk) begin
    if (symbol_s[17]) begin
      error_s18 <= ERROR_WIDTH'(sum_square_s17) - (ERROR_WIDTH'(cross_s17) <<< 1)
          + ERROR_WIDTH'(level_square_s17);
    end
  end

  // Read the noise estimate
  assign snr_bank_read = context_read_s[17];
  assign snr_bank_read_channel = pass_s[17].channel;

  jd_ctx_bank #(
      .WIDTH       ($bits(snr_ctx_t)),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLEAR_WORD  (CLEAR_CONTEXT)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (snr_bank_read),
      .owner_bank_read_channel (snr_bank_read_channel),
      .bank_owner_read_data    (bank_snr_read_data),
      .owner_bank_write        (snr_bank_write),
      .owner_bank_write_channel(pass_s[22].channel),
      .owner_bank_write_data   (snr_bank_write_data),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  assign noise_old_s18 = bank_snr_read_data.noise;

  // Clamp the error and expand the estimate
  always_ff @(posedge clk) begin
    if (context_read_s[18]) begin
      noise_old_s19 <= noise_old_s18;
      noise_value_s19 <= NOISE_VALUE_WIDTH'({1'b1, noise_old_s18.mantissa}) << noise_old_s18.exponent;
      if (error_s18 < 0) begin
        error_clamped_s19 <= '0;
      end else if ((error_s18 <<< 2) > ERROR_WIDTH'(NOISE_VALUE_MAX)) begin
        error_clamped_s19 <= NOISE_VALUE_MAX;
      end else begin
        error_clamped_s19 <= NOISE_VALUE_WIDTH'(error_s18 <<< 2);
      end
    end
  end

  // Average the noise
  always_ff @(posedge clk) begin
    if (context_read_s[19]) begin
      noise_old_s20 <= noise_old_s19;
      noise_value_s20 <= noise_value_s19;
      noise_difference_s20 <= NOISE_SUM_WIDTH'(error_clamped_s19) - NOISE_SUM_WIDTH'(noise_value_s19)
          + NOISE_SUM_WIDTH'(NOISE_HALF);
    end
  end

  always_ff @(posedge clk) begin
    if (context_read_s[20]) begin
      noise_old_s21 <= noise_old_s20;
      noise_next_s21 <= (NOISE_VALUE_WIDTH + 1)'(
          signed'(NOISE_SUM_WIDTH'(noise_value_s20)) + (noise_difference_s20 >>> NOISE_SHIFT));
    end
  end

  // Find the highest set bit
  always_ff @(posedge clk) begin
    if (context_read_s[21]) begin
      noise_old_s22  <= noise_old_s21;
      noise_next_s22 <= noise_next_s21;
      high_bit_s22   <= highest_bit(noise_next_s21);
    end
  end

  function automatic logic [HIGH_BIT_WIDTH-1:0] highest_bit(logic [NOISE_VALUE_WIDTH:0] value);
    logic [HIGH_BIT_WIDTH-1:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index <= NOISE_VALUE_WIDTH; bit_index++) begin
      if (value[bit_index]) begin
        position = HIGH_BIT_WIDTH'(bit_index);
      end
    end
    return position;
  endfunction

  // Normalize and write back
  logic [HIGH_BIT_WIDTH-1:0] exponent_raw_s22;
  logic [NOISE_MANTISSA_WIDTH+2:0] mantissa_guard_s22;
  logic [NOISE_MANTISSA_WIDTH+1:0] mantissa_rounded_s22;

  assign exponent_raw_s22 = high_bit_s22 - HIGH_BIT_WIDTH'(NOISE_MANTISSA_WIDTH);
  assign mantissa_guard_s22 = (NOISE_MANTISSA_WIDTH + 3)'(
      (noise_next_s22 << 1) >> exponent_raw_s22);
  assign mantissa_rounded_s22 = (NOISE_MANTISSA_WIDTH + 2)'((mantissa_guard_s22 + 1'b1) >> 1);

  always_comb begin
    noise_normalized_s22 = '{exponent: '0, mantissa: '0};
    if (noise_next_s22 < (NOISE_VALUE_WIDTH + 1)'(MANTISSA_ONE)) begin
      noise_normalized_s22 = '{exponent: '0, mantissa: '0};
    end else if (mantissa_rounded_s22[NOISE_MANTISSA_WIDTH+1]) begin
      if (exponent_raw_s22 >= HIGH_BIT_WIDTH'((1 << NOISE_EXPONENT_WIDTH) - 1)) begin
        noise_normalized_s22 = '{exponent: '1, mantissa: '1};
      end else begin
        noise_normalized_s22 = '{
            exponent: NOISE_EXPONENT_WIDTH'(exponent_raw_s22 + 1'b1),
            mantissa: '0
        };
      end
    end else if (exponent_raw_s22 > HIGH_BIT_WIDTH'((1 << NOISE_EXPONENT_WIDTH) - 1)) begin
      noise_normalized_s22 = '{exponent: '1, mantissa: '1};
    end else begin
      noise_normalized_s22 = '{
          exponent: NOISE_EXPONENT_WIDTH'(exponent_raw_s22),
          mantissa: NOISE_MANTISSA_WIDTH'(mantissa_rounded_s22)
      };
    end
  end

  assign snr_bank_write = update_s[22];
  assign snr_bank_write_data = '{spare: 1'b0, noise: noise_normalized_s22};

  always_ff @(posedge clk) begin
    if (context_read_s[22]) begin
      noise_s23 <= update_s[22] ? noise_normalized_s22 : noise_old_s22;
    end
  end

  // Look up the scale
  jd_snr_scale_rom u_scale_rom (
      .mantissa(noise_s23.mantissa[NOISE_MANTISSA_WIDTH-1-:SCALE_INDEX_WIDTH]),
      .scale   (scale_mantissa_s23)
  );

  always_ff @(posedge clk) begin
    if (valid_s[23]) begin
      noise_s24 <= noise_s23;
      scale_s24 <= context_read_s[23] ? {noise_s23.exponent, scale_mantissa_s23} : '0;
    end
  end

  // Send the output pass and the status
  assign snr_hold_pass_s24 = '{
          valid: valid_s[24],
          drain: pass_s[24].drain,
          strobe: pass_s[24].strobe,
          channel: pass_s[24].channel,
          symbol_count: pass_s[24].symbol_count,
          symbol: pass_s[24].symbol,
          frame: pass_s[24].frame,
          phase_lock: pass_s[24].phase_lock,
          constellation: pass_s[24].constellation,
          llr_scale: scale_s24
      };

  assign snr_regs_status_s24 = '{
          valid: symbol_s[24],
          channel: pass_s[24].channel,
          noise: NOISE_WIDTH'(noise_s24),
          llr_scale: scale_s24
      };

endmodule
