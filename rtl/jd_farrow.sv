// Cubic Farrow interpolator
module jd_farrow
  import jd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                nco_farrow_valid_s2,
    input  history_word_t  [               3:0] nco_farrow_points_s2,
    input  logic           [FRACTION_WIDTH-1:0] nco_farrow_fraction_s3,
    input  history_level_t                      timing_farrow_level_s11,
    output signal_t                             farrow_gardner_interpolant_s12
);

  localparam int unsigned FIRST_STAGE = 2;
  localparam int unsigned LAST_STAGE = 11;
  localparam int unsigned COEFFICIENT_SHIFT = 4;
  localparam int unsigned POINT_WIDTH = HISTORY_WIDTH + 1;
  localparam int unsigned WEIGHT_WIDTH = POINT_WIDTH + 8;
  localparam int unsigned ROW_WIDTH = POINT_WIDTH + 9;
  localparam int unsigned CUBIC_WIDTH = POINT_WIDTH + 4;
  localparam int unsigned SQUARE_WIDTH = POINT_WIDTH + 5;
  localparam int unsigned TERM_WIDTH = POINT_WIDTH + 4;
  localparam int unsigned HORNER_WIDTH = 16;
  localparam int unsigned FACTOR_WIDTH = FRACTION_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = HORNER_WIDTH + FACTOR_WIDTH;
  localparam int unsigned TAIL_SHIFT = 12;
  localparam int unsigned TAIL_WIDTH = PRODUCT_WIDTH - TAIL_SHIFT;
  localparam int unsigned SIXTH_SHIFT = 17;
  localparam int unsigned SIXTH_WIDTH = TAIL_WIDTH + SIXTH_SHIFT;
  localparam int unsigned OUTPUT_SUM_WIDTH = SIXTH_WIDTH - SIXTH_SHIFT + 1;
  localparam int unsigned SCALED_WIDTH = OUTPUT_SUM_WIDTH + HISTORY_LEVEL_MAX;
  localparam int signed SIGNAL_MAX = 2 ** (SIGNAL_WIDTH - 1) - 1;
  localparam int signed SIGNAL_MIN = -(2 ** (SIGNAL_WIDTH - 1));

  typedef logic signed [POINT_WIDTH-1:0] point_t;
  typedef logic signed [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [ROW_WIDTH-1:0] row_t;
  typedef logic signed [CUBIC_WIDTH-1:0] cubic_t;
  typedef logic signed [SQUARE_WIDTH-1:0] square_t;
  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [HORNER_WIDTH-1:0] horner_t;
  typedef logic signed [FACTOR_WIDTH-1:0] factor_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [TAIL_WIDTH-1:0] tail_t;
  typedef logic signed [SIXTH_WIDTH-1:0] sixth_t;
  typedef logic signed [OUTPUT_SUM_WIDTH-1:0] output_sum_t;
  typedef logic signed [SCALED_WIDTH-1:0] scaled_t;

  logic          [LAST_STAGE:FIRST_STAGE+1] valid_s;

  point_t                                   x_minus_s2;
  point_t                                   x_zero_s2;
  point_t                                   x_one_s2;
  point_t                                   x_two_s2;

  weight_t       [                     3:0] linear_weight_s3;
  weight_t       [                     3:0] square_weight_s3;
  weight_t       [                     3:0] cubic_weight_s3;
  history_word_t                            x_zero_s3;
  row_t                                     linear_row_s3;
  row_t                                     square_row_s3;
  row_t                                     cubic_row_s3;
  cubic_t                                   cubic_s3;
  square_t                                  square_s3;
  term_t                                    linear_s3;

  cubic_t                                   cubic_s4;
  square_t                                  square_s4;
  term_t                                    linear_s4;
  factor_t                                  fraction_s4;
  history_word_t                            x_zero_s4;

  product_t                                 cubic_product_s5;
  term_t                                    linear_s5;
  square_t                                  square_s5;
  factor_t                                  fraction_s5;
  history_word_t                            x_zero_s5;
  horner_t                                  square_horner_s5;

  horner_t                                  square_horner_s6;
  term_t                                    linear_s6;
  factor_t                                  fraction_s6;
  history_word_t                            x_zero_s6;

  product_t                                 square_product_s7;
  term_t                                    linear_s7;
  factor_t                                  fraction_s7;
  history_word_t                            x_zero_s7;
  horner_t                                  linear_horner_s7;

  horner_t                                  linear_horner_s8;
  factor_t                                  fraction_s8;
  history_word_t                            x_zero_s8;

  product_t                                 linear_product_s9;
  history_word_t                            x_zero_s9;
  tail_t                                    tail_s9;
  sixth_t                                   tail_five_s9;
  sixth_t                                   tail_eighty_five_s9;

  sixth_t                                   tail_eighty_five_s10;
  history_word_t                            x_zero_s10;
  sixth_t                                   tail_sixth_s10;

  sixth_t                                   tail_sixth_s11;
  history_word_t                            x_zero_s11;
  output_sum_t                              output_sum_s11;
  scaled_t                                  scaled_s11;

  // Shift the stage valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[LAST_STAGE-1:FIRST_STAGE+1], nco_farrow_valid_s2};
    end
  end

  // Double the points
  // The rows, their rounding and the bounds of the Horner sums were set for history samples with
  // one more fraction bit, and 2X keeps them exactly.
  assign x_minus_s2 = point_t'(nco_farrow_points_s2[0]) <<< 1;
  assign x_zero_s2  = point_t'(nco_farrow_points_s2[1]) <<< 1;
  assign x_one_s2   = point_t'(nco_farrow_points_s2[2]) <<< 1;
  assign x_two_s2   = point_t'(nco_farrow_points_s2[3]) <<< 1;

  // Weight each point for the rows of u, u^2 and u^3
  always_ff @(posedge clk) begin
    if (nco_farrow_valid_s2) begin
      linear_weight_s3[0] <= -(weight_t'(x_minus_s2) <<< 5) - (weight_t'(x_minus_s2) <<< 4)
          + (weight_t'(x_minus_s2) <<< 1);
      linear_weight_s3[1] <= -(weight_t'(x_zero_s2) <<< 5);
      linear_weight_s3[2] <= (weight_t'(x_one_s2) <<< 6) + (weight_t'(x_one_s2) <<< 5)
          + weight_t'(x_one_s2);
      linear_weight_s3[3] <= -(weight_t'(x_two_s2) <<< 4) - (weight_t'(x_two_s2) <<< 3);
      square_weight_s3[0] <= (weight_t'(x_minus_s2) <<< 6) + (weight_t'(x_minus_s2) <<< 2);
      square_weight_s3[1] <= -(weight_t'(x_zero_s2) <<< 7) + weight_t'(x_zero_s2);
      square_weight_s3[2] <= (weight_t'(x_one_s2) <<< 6) - weight_t'(x_one_s2);
      square_weight_s3[3] <= weight_t'(x_two_s2);
      cubic_weight_s3[0] <= -(weight_t'(x_minus_s2) <<< 5) + (weight_t'(x_minus_s2) <<< 3)
          + (weight_t'(x_minus_s2) <<< 1);
      cubic_weight_s3[1] <= (weight_t'(x_zero_s2) <<< 6) - weight_t'(x_zero_s2);
      cubic_weight_s3[2] <= -(weight_t'(x_one_s2) <<< 6);
      cubic_weight_s3[3] <= (weight_t'(x_two_s2) <<< 4) + (weight_t'(x_two_s2) <<< 3)
          - weight_t'(x_two_s2);
      x_zero_s3 <= nco_farrow_points_s2[1];
    end
  end

  // Sum the rows and round off the coefficient fraction
  assign linear_row_s3 = row_t'(linear_weight_s3[0]) + row_t'(linear_weight_s3[1])
      + row_t'(linear_weight_s3[2]) + row_t'(linear_weight_s3[3])
      + row_t'(2 ** (COEFFICIENT_SHIFT - 1));
  assign square_row_s3 = row_t'(square_weight_s3[0]) + row_t'(square_weight_s3[1])
      + row_t'(square_weight_s3[2]) + row_t'(square_weight_s3[3])
      + row_t'(2 ** (COEFFICIENT_SHIFT - 1));
  assign cubic_row_s3 = row_t'(cubic_weight_s3[0]) + row_t'(cubic_weight_s3[1])
      + row_t'(cubic_weight_s3[2]) + row_t'(cubic_weight_s3[3])
      + row_t'(2 ** (COEFFICIENT_SHIFT - 1));

  assign linear_s3 = term_t'(linear_row_s3 >>> COEFFICIENT_SHIFT);
  assign square_s3 = square_t'(square_row_s3 >>> COEFFICIENT_SHIFT);
  assign cubic_s3 = cubic_t'(cubic_row_s3 >>> COEFFICIENT_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      cubic_s4 <= cubic_s3;
      square_s4 <= square_s3;
      linear_s4 <= linear_s3;
      fraction_s4 <= factor_t'({1'b0, nco_farrow_fraction_s3});
      x_zero_s4 <= x_zero_s3;
    end
  end

  // Take the first Horner product
  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      cubic_product_s5 <= cubic_s4 * fraction_s4;
      square_s5 <= square_s4;
      linear_s5 <= linear_s4;
      fraction_s5 <= fraction_s4;
      x_zero_s5 <= x_zero_s4;
    end
  end

  assign square_horner_s5 = (horner_t'(square_s5) <<< 1) + horner_t'(cubic_product_s5 >>> 14);

  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      square_horner_s6 <= square_horner_s5;
      linear_s6 <= linear_s5;
      fraction_s6 <= fraction_s5;
      x_zero_s6 <= x_zero_s5;
    end
  end

  // Take the second Horner product
  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      square_product_s7 <= square_horner_s6 * fraction_s6;
      linear_s7 <= linear_s6;
      fraction_s7 <= fraction_s6;
      x_zero_s7 <= x_zero_s6;
    end
  end

  assign linear_horner_s7 = (horner_t'(linear_s7) <<< 1) + horner_t'(square_product_s7 >>> 15);

  always_ff @(posedge clk) begin
    if (valid_s[7]) begin
      linear_horner_s8 <= linear_horner_s7;
      fraction_s8 <= fraction_s7;
      x_zero_s8 <= x_zero_s7;
    end
  end

  // Take the third Horner product
  always_ff @(posedge clk) begin
    if (valid_s[8]) begin
      linear_product_s9 <= linear_horner_s8 * fraction_s8;
      x_zero_s9 <= x_zero_s8;
    end
  end

  // Divide by six as a product with 21845 = 5 x 17 x 257
  assign tail_s9 = tail_t'(linear_product_s9 >>> TAIL_SHIFT);
  assign tail_five_s9 = sixth_t'(tail_s9) + (sixth_t'(tail_s9) <<< 2);
  assign tail_eighty_five_s9 = tail_five_s9 + (tail_five_s9 <<< 4);

  always_ff @(posedge clk) begin
    if (valid_s[9]) begin
      tail_eighty_five_s10 <= tail_eighty_five_s9;
      x_zero_s10 <= x_zero_s9;
    end
  end

  assign tail_sixth_s10 = tail_eighty_five_s10 + (tail_eighty_five_s10 <<< 8)
      + sixth_t'(2 ** (SIXTH_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (valid_s[10]) begin
      tail_sixth_s11 <= tail_sixth_s10;
      x_zero_s11 <= x_zero_s10;
    end
  end

  // Add the base sample, scale back to the input grid and saturate
  assign output_sum_s11 = (output_sum_t'(x_zero_s11) <<< (SIGNAL_FRAC_BITS - HISTORY_FRAC_BITS))
      + output_sum_t'(tail_sixth_s11 >>> SIXTH_SHIFT);
  assign scaled_s11 = scaled_t'(output_sum_s11) <<< timing_farrow_level_s11;

  always_ff @(posedge clk) begin
    if (valid_s[11]) begin
      if (scaled_s11 > scaled_t'(SIGNAL_MAX)) begin
        farrow_gardner_interpolant_s12 <= signal_t'(SIGNAL_MAX);
      end else if (scaled_s11 < scaled_t'(SIGNAL_MIN)) begin
        farrow_gardner_interpolant_s12 <= signal_t'(SIGNAL_MIN);
      end else begin
        farrow_gardner_interpolant_s12 <= signal_t'(scaled_s11);
      end
    end
  end

endmodule
