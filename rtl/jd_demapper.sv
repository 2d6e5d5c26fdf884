// Max-log demapper
module jd_demapper
  import jd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  held_pass_t    hold_demapper_pass_s29,
    output egress_entry_t demapper_egress_entry
);

  localparam int unsigned FIRST_STAGE = 29;
  localparam int unsigned LAST_STAGE = FIRST_STAGE + DEMAPPER_LATENCY;
  localparam int unsigned MAGNITUDE_WIDTH = HOLD_SYMBOL_WIDTH;
  localparam int unsigned SCALE_PRODUCT_WIDTH = SCALE_MANTISSA_WIDTH + 17;
  localparam int unsigned SCALE_WIDTH = 15;
  localparam int unsigned PRODUCT_WIDTH = HOLD_SYMBOL_WIDTH + SCALE_WIDTH + 1;
  localparam int unsigned LEVEL_WIDTH = SCALE_WIDTH + 20;
  localparam int unsigned VALUE_WIDTH = 41;
  localparam int unsigned SHIFTED_WIDTH = VALUE_WIDTH - 14;
  localparam int unsigned SHIFT_WIDTH = 5;
  localparam int unsigned QAM_SHIFT = 15;
  localparam int unsigned PSK_SHIFT = 16;
  localparam int signed LLR_LIMIT = 31;

  // Region thresholds in Q3.11, rounded up from 2, 4 and 6 level units
  localparam int unsigned QAM16_OUTER = 1296;
  localparam int unsigned QAM64_REGION1 = 633;
  localparam int unsigned QAM64_REGION2 = 1265;
  localparam int unsigned QAM64_REGION3 = 1897;

  typedef struct packed {
    channel_t                        channel;
    constellation_e                  constellation;
    logic [ROTATION_WIDTH-1:0]       slip;
    logic                            frame_start;
    logic                            pilot;
    logic                            frame_lock;
    logic                            phase_lock;
    logic [NOISE_EXPONENT_WIDTH-1:0] exponent;
    logic                            negative_i;
    logic                            negative_q;
    logic [HARD_WIDTH-1:0]           hard;
  } beat_info_t;

  typedef struct packed {
    logic region_16;
    logic region_1;
    logic region_2;
    logic region_3;
  } regions_t;

  typedef struct packed {
    logic signed [VALUE_WIDTH-1:0] sign_plus;
    logic signed [VALUE_WIDTH-1:0] sign_minus;
    logic signed [VALUE_WIDTH-1:0] second_plus;
    logic signed [VALUE_WIDTH-1:0] second_minus;
    logic signed [VALUE_WIDTH-1:0] third_plus;
    logic signed [VALUE_WIDTH-1:0] third_minus;
  } coordinate_operands_t;

  logic valid_s[LAST_STAGE+1];
  logic beat_s[LAST_STAGE+1];
  beat_info_t info_s[LAST_STAGE+1];

  logic [MAGNITUDE_WIDTH-1:0] magnitude_i_s30, magnitude_q_s30, magnitude_i_s31, magnitude_q_s31;
  regions_t regions_i_s30, regions_q_s30, regions_i_s31, regions_q_s31;
  regions_t regions_i_s32, regions_q_s32, regions_i_s33, regions_q_s33;
  regions_t regions_i_s34, regions_q_s34;
  logic [SCALE_PRODUCT_WIDTH-1:0] scale_part_a_s30, scale_part_b_s30;
  logic [SCALE_WIDTH-1:0] scale_s31;
  logic [PRODUCT_WIDTH-2:0] magnitude_product_i_s32, magnitude_product_q_s32;
  logic signed [PRODUCT_WIDTH-1:0] product_i_s32, product_q_s32;
  logic [LEVEL_WIDTH-1:0] level_part_a_s32, level_part_b_s32;
  logic [LEVEL_WIDTH-1:0] level_s33;
  logic [PRODUCT_WIDTH-1:0] magnitude_product_i_s33, magnitude_product_q_s33;
  logic signed [VALUE_WIDTH-1:0] multiple_b_i_s34[4];
  logic signed [VALUE_WIDTH-1:0] multiple_b_q_s34[4];
  logic signed [VALUE_WIDTH-1:0] multiple_t_s34  [5];
  logic signed [5:0][VALUE_WIDTH-1:0] qam_value_s36, qam_value_s37;
  logic signed [5:0][VALUE_WIDTH-1:0] qam_value_s38, qam_value_s39;
  logic signed [2:0][VALUE_WIDTH-1:0] psk_value_s39;
  logic signed [5:0][SHIFTED_WIDTH-1:0] shifted_s40;
  logic signed [5:0][LLR_WIDTH-1:0] llr_s41;

  // Take the held pass
  assign valid_s[FIRST_STAGE] = hold_demapper_pass_s29.valid;
  assign beat_s[FIRST_STAGE]  = hold_demapper_pass_s29.valid && hold_demapper_pass_s29.beat_valid;

  logic signed [HOLD_SYMBOL_WIDTH-1:0] symbol_i_s29, symbol_q_s29;
  logic [MAGNITUDE_WIDTH-1:0] magnitude_i_s29, magnitude_q_s29;
  regions_t regions_i_s29, regions_q_s29;
  logic [SCALE_MANTISSA_WIDTH-1:0] scale_mantissa_s29;

  assign symbol_i_s29 = hold_demapper_pass_s29.entry.i;
  assign symbol_q_s29 = hold_demapper_pass_s29.entry.q;
  assign magnitude_i_s29 = symbol_i_s29[HOLD_SYMBOL_WIDTH-1] ? MAGNITUDE_WIDTH'(-symbol_i_s29)
      : MAGNITUDE_WIDTH'(symbol_i_s29);
  assign magnitude_q_s29 = symbol_q_s29[HOLD_SYMBOL_WIDTH-1] ? MAGNITUDE_WIDTH'(-symbol_q_s29)
      : MAGNITUDE_WIDTH'(symbol_q_s29);
  assign regions_i_s29 = find_regions(magnitude_i_s29);
  assign regions_q_s29 = find_regions(magnitude_q_s29);
  assign scale_mantissa_s29 = hold_demapper_pass_s29.llr_scale[SCALE_MANTISSA_WIDTH-1:0];

  function automatic regions_t find_regions(logic [MAGNITUDE_WIDTH-1:0] magnitude);
    regions_t regions;
    regions.region_16 = magnitude >= MAGNITUDE_WIDTH'(QAM16_OUTER);
    regions.region_1  = magnitude >= MAGNITUDE_WIDTH'(QAM64_REGION1);
    regions.region_2  = magnitude >= MAGNITUDE_WIDTH'(QAM64_REGION2);
    regions.region_3  = magnitude >= MAGNITUDE_WIDTH'(QAM64_REGION3);
    return regions;
  endfunction

  // Decide the QAM and QPSK labels
  function automatic logic [HARD_WIDTH-1:0] hard_label(constellation_e constellation,
                                                       logic negative_i, logic negative_q,
                                                       regions_t regions_i, regions_t regions_q);
    logic [HARD_WIDTH-1:0] label;
    unique case (constellation)
      CONST_16QAM:
      label = {2'b00, regions_q.region_16, negative_q, regions_i.region_16, negative_i};
      CONST_64QAM: begin
        label = {
          regions_q.region_1 && !regions_q.region_3,
          regions_q.region_2,
          negative_q,
          regions_i.region_1 && !regions_i.region_3,
          regions_i.region_2,
          negative_i
        };
      end
      CONST_QPSK: label = {4'b0000, negative_q, negative_i};
      default: label = '0;
    endcase
    return label;
  endfunction

  assign info_s[FIRST_STAGE] = '{
          channel: hold_demapper_pass_s29.channel,
          constellation: hold_demapper_pass_s29.constellation,
          slip: hold_demapper_pass_s29.slip,
          frame_start: hold_demapper_pass_s29.entry.frame_start,
          pilot: hold_demapper_pass_s29.entry.pilot,
          frame_lock: hold_demapper_pass_s29.entry.frame_lock,
          phase_lock: hold_demapper_pass_s29.entry.phase_lock,
          exponent: hold_demapper_pass_s29.llr_scale[LLR_SCALE_WIDTH-1-:NOISE_EXPONENT_WIDTH],
          negative_i: symbol_i_s29[HOLD_SYMBOL_WIDTH-1],
          negative_q: symbol_q_s29[HOLD_SYMBOL_WIDTH-1],
          hard:
          hard_label
          (
              hold_demapper_pass_s29.constellation,
              symbol_i_s29[HOLD_SYMBOL_WIDTH-1],
              symbol_q_s29[HOLD_SYMBOL_WIDTH-1],
              regions_i_s29,
              regions_q_s29
          )
      };

  // Carry the pass down the pipeline
  for (genvar stage = FIRST_STAGE; stage < LAST_STAGE; stage++) begin : g_pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[stage+1] <= 1'b0;
        beat_s[stage+1]  <= 1'b0;
      end else begin
        valid_s[stage+1] <= valid_s[stage];
        beat_s[stage+1]  <= beat_s[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s[stage]) begin
        info_s[stage+1] <= info_s[stage];
      end
    end
  end

  // Scale by the level unit of the constellation
  always_ff @(posedge clk) begin
    if (beat_s[29]) begin
      magnitude_i_s30 <= magnitude_i_s29;
      magnitude_q_s30 <= magnitude_q_s29;
      regions_i_s30   <= regions_i_s29;
      regions_q_s30   <= regions_q_s29;
      unique case (hold_demapper_pass_s29.constellation)
        CONST_QPSK: begin
          scale_part_a_s30 <= (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 16)
              - (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 14);
          scale_part_b_s30 <= (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 10)
              + (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 8)
              - (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 12);
        end
        CONST_16QAM: begin
          scale_part_a_s30 <= (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 14)
              + (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 12);
          scale_part_b_s30 <= SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 8;
        end
        CONST_64QAM: begin
          scale_part_a_s30 <= (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 13)
              + (SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 11);
          scale_part_b_s30 <= -(SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 7);
        end
        default: begin
          scale_part_a_s30 <= SCALE_PRODUCT_WIDTH'(scale_mantissa_s29) << 16;
          scale_part_b_s30 <= '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_s[30]) begin
      scale_s31 <= SCALE_WIDTH'((scale_part_a_s30 + scale_part_b_s30) >> 13);
      magnitude_i_s31 <= magnitude_i_s30;
      magnitude_q_s31 <= magnitude_q_s30;
      regions_i_s31 <= regions_i_s30;
      regions_q_s31 <= regions_q_s30;
    end
  end

  // Multiply both magnitudes and form the level unit
  logic [LEVEL_WIDTH-1:0] scale_wide_s31;

  assign scale_wide_s31 = LEVEL_WIDTH'(scale_s31);

  always_ff @(posedge clk) begin
    if (beat_s[31]) begin
      magnitude_product_i_s32 <= scale_s31 * magnitude_i_s31;
      magnitude_product_q_s32 <= scale_s31 * magnitude_q_s31;
      regions_i_s32 <= regions_i_s31;
      regions_q_s32 <= regions_q_s31;
      unique case (info_s[31].constellation)
        CONST_QPSK: begin
          level_part_a_s32 <= (scale_wide_s31 << 3) + (scale_wide_s31 << 5)
              + (scale_wide_s31 << 11) + (scale_wide_s31 << 13);
          level_part_b_s32 <= (scale_wide_s31 << 19) - (scale_wide_s31 << 15)
              - (scale_wide_s31 << 17);
        end
        CONST_16QAM: begin
          level_part_a_s32 <= (scale_wide_s31 << 1) + (scale_wide_s31 << 5) - (scale_wide_s31 << 7);
          level_part_b_s32 <= (scale_wide_s31 << 11) + (scale_wide_s31 << 15)
              + (scale_wide_s31 << 17);
        end
        CONST_64QAM: begin
          level_part_a_s32 <= (scale_wide_s31 << 2) - scale_wide_s31 - (scale_wide_s31 << 10);
          level_part_b_s32 <= (scale_wide_s31 << 14) + (scale_wide_s31 << 16);
        end
        default: begin
          level_part_a_s32 <= '0;
          level_part_b_s32 <= '0;
        end
      endcase
    end
  end

  // Finish the level unit
  always_ff @(posedge clk) begin
    if (beat_s[32]) begin
      level_s33 <= level_part_a_s32 + level_part_b_s32;
      magnitude_product_i_s33 <= PRODUCT_WIDTH'(magnitude_product_i_s32);
      magnitude_product_q_s33 <= PRODUCT_WIDTH'(magnitude_product_q_s32);
      regions_i_s33 <= regions_i_s32;
      regions_q_s33 <= regions_q_s32;
    end
  end

  // Restore the signs for the 8PSK projections
  assign product_i_s32 = info_s[32].negative_i ? -PRODUCT_WIDTH'(magnitude_product_i_s32)
      : PRODUCT_WIDTH'(magnitude_product_i_s32);
  assign product_q_s32 = info_s[32].negative_q ? -PRODUCT_WIDTH'(magnitude_product_q_s32)
      : PRODUCT_WIDTH'(magnitude_product_q_s32);

  jd_demapper_8psk #(
      .PRODUCT_WIDTH(PRODUCT_WIDTH),
      .VALUE_WIDTH  (VALUE_WIDTH)
  ) u_8psk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .demapper_psk_valid_s32    (beat_s[32] && info_s[32].constellation == CONST_8PSK),
      .demapper_psk_product_i_s32(product_i_s32),
      .demapper_psk_product_q_s32(product_q_s32),
      .psk_demapper_value_s39    (psk_value_s39)
  );

  // Form the multiples of B and T
  logic signed [VALUE_WIDTH-1:0] base_i_s33, base_q_s33, level_wide_s33;

  assign base_i_s33 = VALUE_WIDTH'(magnitude_product_i_s33) <<< 8;
  assign base_q_s33 = VALUE_WIDTH'(magnitude_product_q_s33) <<< 8;
  assign level_wide_s33 = VALUE_WIDTH'(level_s33);

  always_ff @(posedge clk) begin
    if (beat_s[33]) begin
      multiple_b_i_s34[0] <= base_i_s33;
      multiple_b_i_s34[1] <= base_i_s33 <<< 1;
      multiple_b_i_s34[2] <= (base_i_s33 <<< 1) + base_i_s33;
      multiple_b_i_s34[3] <= base_i_s33 <<< 2;
      multiple_b_q_s34[0] <= base_q_s33;
      multiple_b_q_s34[1] <= base_q_s33 <<< 1;
      multiple_b_q_s34[2] <= (base_q_s33 <<< 1) + base_q_s33;
      multiple_b_q_s34[3] <= base_q_s33 <<< 2;
      multiple_t_s34[0] <= level_wide_s33 <<< 1;
      multiple_t_s34[1] <= level_wide_s33 <<< 2;
      multiple_t_s34[2] <= (level_wide_s33 <<< 2) + (level_wide_s33 <<< 1);
      multiple_t_s34[3] <= (level_wide_s33 <<< 3) + (level_wide_s33 <<< 1);
      multiple_t_s34[4] <= (level_wide_s33 <<< 3) + (level_wide_s33 <<< 2);
      regions_i_s34 <= regions_i_s33;
      regions_q_s34 <= regions_q_s33;
    end
  end

  // Pick the operands of the piecewise values of one coordinate
  function automatic coordinate_operands_t coordinate_operands(
      constellation_e constellation, regions_t regions,
      logic signed [VALUE_WIDTH-1:0] multiple_b[4], logic signed [VALUE_WIDTH-1:0] multiple_t[5]);
    logic signed [VALUE_WIDTH-1:0] sign_plus, sign_minus;
    logic signed [VALUE_WIDTH-1:0] second_plus, second_minus;
    logic signed [VALUE_WIDTH-1:0] third_plus, third_minus;
    coordinate_operands_t operands;
    sign_plus = multiple_b[0];
    sign_minus = '0;
    second_plus = multiple_t[0];
    second_minus = multiple_b[0];
    third_plus = multiple_t[0];
    third_minus = multiple_b[0];
    if (constellation == CONST_16QAM && regions.region_16) begin
      sign_plus  = multiple_b[1];
      sign_minus = multiple_t[0];
    end else if (constellation == CONST_64QAM) begin
      if (regions.region_3) begin
        sign_plus  = multiple_b[3];
        sign_minus = multiple_t[4];
      end else if (regions.region_2) begin
        sign_plus  = multiple_b[2];
        sign_minus = multiple_t[2];
      end else if (regions.region_1) begin
        sign_plus  = multiple_b[1];
        sign_minus = multiple_t[0];
      end
      if (regions.region_3) begin
        second_plus  = multiple_t[3];
        second_minus = multiple_b[1];
      end else if (regions.region_1) begin
        second_plus  = multiple_t[1];
        second_minus = multiple_b[0];
      end else begin
        second_plus  = multiple_t[2];
        second_minus = multiple_b[1];
      end
      if (regions.region_2) begin
        third_plus  = multiple_b[0];
        third_minus = multiple_t[2];
      end
    end
    operands.sign_plus = sign_plus;
    operands.sign_minus = sign_minus;
    operands.second_plus = second_plus;
    operands.second_minus = second_minus;
    operands.third_plus = third_plus;
    operands.third_minus = third_minus;
    return operands;
  endfunction

  coordinate_operands_t operands_i_s35, operands_q_s35;

  always_ff @(posedge clk) begin
    if (beat_s[34]) begin
      operands_i_s35 <= coordinate_operands(
          info_s[34].constellation, regions_i_s34, multiple_b_i_s34, multiple_t_s34
      );
      operands_q_s35 <= coordinate_operands(
          info_s[34].constellation, regions_q_s34, multiple_b_q_s34, multiple_t_s34
      );
    end
  end

  // Subtract and place the values in their LLR slots
  always_ff @(posedge clk) begin
    if (beat_s[35]) begin
      qam_value_s36 <= '0;
      unique case (info_s[35].constellation)
        CONST_16QAM: begin
          qam_value_s36[0] <= operands_i_s35.sign_plus - operands_i_s35.sign_minus;
          qam_value_s36[1] <= operands_i_s35.second_plus - operands_i_s35.second_minus;
          qam_value_s36[2] <= operands_q_s35.sign_plus - operands_q_s35.sign_minus;
          qam_value_s36[3] <= operands_q_s35.second_plus - operands_q_s35.second_minus;
        end
        CONST_64QAM: begin
          qam_value_s36[0] <= operands_i_s35.sign_plus - operands_i_s35.sign_minus;
          qam_value_s36[1] <= operands_i_s35.second_plus - operands_i_s35.second_minus;
          qam_value_s36[2] <= operands_i_s35.third_plus - operands_i_s35.third_minus;
          qam_value_s36[3] <= operands_q_s35.sign_plus - operands_q_s35.sign_minus;
          qam_value_s36[4] <= operands_q_s35.second_plus - operands_q_s35.second_minus;
          qam_value_s36[5] <= operands_q_s35.third_plus - operands_q_s35.third_minus;
        end
        default: begin
          qam_value_s36[0] <= operands_i_s35.sign_plus - operands_i_s35.sign_minus;
          qam_value_s36[1] <= operands_q_s35.sign_plus - operands_q_s35.sign_minus;
        end
      endcase
    end
  end

  // Wait for the 8PSK path
  always_ff @(posedge clk) begin
    if (beat_s[36]) begin
      qam_value_s37 <= qam_value_s36;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_s[37]) begin
      qam_value_s38 <= qam_value_s37;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_s[38]) begin
      qam_value_s39 <= qam_value_s38;
    end
  end

  // Shift by the scale exponent and keep one rounding bit
  logic is_psk_s39;
  logic [SHIFT_WIDTH-1:0] shift_s39;

  assign is_psk_s39 = info_s[39].constellation == CONST_8PSK;
  assign shift_s39 = SHIFT_WIDTH'(is_psk_s39 ? PSK_SHIFT : QAM_SHIFT) + SHIFT_WIDTH'(info_s[39].exponent);

  always_ff @(posedge clk) begin
    if (beat_s[39]) begin
      for (int unsigned slot = 0; slot < LLR_COUNT; slot++) begin
        if (is_psk_s39) begin
          shifted_s40[slot] <= (slot < 3)
              ? SHIFTED_WIDTH'(signed'(psk_value_s39[slot]) >>> shift_s39) : '0;
        end else begin
          shifted_s40[slot] <= SHIFTED_WIDTH'(signed'(qam_value_s39[slot]) >>> shift_s39);
        end
      end
    end
  end

  logic [HARD_WIDTH-1:0] hard_s40;

  always_ff @(posedge clk) begin
    if (beat_s[39]) begin
      hard_s40 <= info_s[39].hard;
      if (is_psk_s39) begin
        hard_s40 <= {
          3'b000,
          psk_value_s39[2][VALUE_WIDTH-1],
          psk_value_s39[1][VALUE_WIDTH-1],
          psk_value_s39[0][VALUE_WIDTH-1]
        };
      end
    end
  end

  // Round, saturate and sign the LLRs
  function automatic logic signed [LLR_WIDTH-1:0] round_saturate(
      logic signed [SHIFTED_WIDTH-1:0] shifted, logic negate);
    logic signed [SHIFTED_WIDTH-1:0] rounded;
    logic signed [LLR_WIDTH-1:0] limited;
    rounded = (shifted + SHIFTED_WIDTH'(1)) >>> 1;
    if (rounded > SHIFTED_WIDTH'(LLR_LIMIT)) begin
      limited = LLR_WIDTH'(LLR_LIMIT);
    end else if (rounded < -SHIFTED_WIDTH'(LLR_LIMIT)) begin
      limited = -LLR_WIDTH'(LLR_LIMIT);
    end else begin
      limited = LLR_WIDTH'(rounded);
    end
    return negate ? -limited : limited;
  endfunction

  logic [HARD_WIDTH-1:0] hard_s41;
  logic [5:0] negate_s40;

  always_comb begin
    negate_s40 = '0;
    unique case (info_s[40].constellation)
      CONST_QPSK: negate_s40 = {4'b0000, info_s[40].negative_q, info_s[40].negative_i};
      CONST_16QAM: negate_s40 = {2'b00, 1'b0, info_s[40].negative_q, 1'b0, info_s[40].negative_i};
      CONST_64QAM: negate_s40 = {2'b00, info_s[40].negative_q, 2'b00, info_s[40].negative_i};
      default: negate_s40 = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (beat_s[40]) begin
      for (int unsigned slot = 0; slot < LLR_COUNT; slot++) begin
        llr_s41[slot] <= round_saturate(shifted_s40[slot], negate_s40[slot]);
      end
      hard_s41 <= hard_s40;
    end
  end

  // Assemble the egress entry
  egress_beat_t beat_s42;

  always_ff @(posedge clk) begin
    if (valid_s[41]) begin
      beat_s42 <= '0;
      beat_s42.tdest <= info_s[41].channel;
      if (beat_s[41]) begin
        beat_s42.tdata.llr <= llr_s41;
        beat_s42.tdata.hard <= hard_s41;
        beat_s42.tuser <= '{
            slip: info_s[41].slip,
            frame_lock: info_s[41].frame_lock,
            phase_lock: info_s[41].phase_lock,
            constellation: info_s[41].constellation,
            pilot: info_s[41].pilot,
            frame_start: info_s[41].frame_start
        };
      end
    end
  end

  assign demapper_egress_entry = valid_s[42] ?
      '{retire: 1'b1, beat_valid: beat_s[42], beat: beat_s42}
      : '0;

endmodule
