// Gardner timing detector
module jd_gardner
  import jd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         timing_gardner_active_s11,
    input  channel_t                                     timing_gardner_channel_s11,
    input  logic                                         timing_gardner_strobe_s11,
    input  logic                                         timing_gardner_mid_s11,
    input  symbol_count_t                                timing_gardner_symbol_count_s11,
    input  logic                [POWER_TARGET_WIDTH-1:0] timing_gardner_target_s11,
    input  complex_t                                     farrow_gardner_interpolant_s12,
    output logic                                         gardner_bank_read_s11,
    output channel_t                                     gardner_bank_read_channel_s11,
    input  timing_gardner_ctx_t                          bank_gardner_read_data_s12,
    output logic                                         gardner_bank_write_s13,
    output channel_t                                     gardner_bank_write_channel_s13,
    output timing_gardner_ctx_t                          gardner_bank_write_data_s13,
    output logic                                         gardner_queue_write_s15,
    output channel_t                                     gardner_queue_channel_s15,
    output symbol_count_t                                gardner_queue_count_s15,
    output timing_error_t                                gardner_queue_error_s15
);

  localparam int unsigned ROUND_SHIFT = SIGNAL_FRAC_BITS - GARDNER_FRAC_BITS;
  localparam int unsigned SHIFT_MIN = ROUND_SHIFT - 2;
  localparam int unsigned SHIFT_MAX = ROUND_SHIFT + 2;
  localparam int unsigned DIFFERENCE_WIDTH = GARDNER_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = GARDNER_WIDTH + DIFFERENCE_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned ERROR_SHIFT = 6;
  localparam int signed GARDNER_MAX = 2 ** (GARDNER_WIDTH - 1) - 1;
  localparam int signed GARDNER_MIN = -(2 ** (GARDNER_WIDTH - 1));
  localparam int signed ERROR_MAX = 2 ** (TIMING_ERROR_WIDTH - 1) - 1;
  localparam int signed ERROR_MIN = -(2 ** (TIMING_ERROR_WIDTH - 1));

  typedef logic signed [SIGNAL_WIDTH:0] rounding_t;
  typedef logic [$clog2(SHIFT_MAX+1)-1:0] word_shift_t;
  typedef logic signed [POWER_LEVEL_WIDTH:0] level_step_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;

  logic                active_s12;
  channel_t            channel_s12;
  logic                strobe_s12;
  logic                mid_s12;
  symbol_count_t       symbol_count_s12;
  word_shift_t         shift_s12;
  timing_gardner_ctx_t context_s12;
  gardner_t            word_s12;

  logic                active_s13;
  channel_t            channel_s13;
  logic                strobe_s13;
  logic                mid_s13;
  symbol_count_t       symbol_count_s13;
  timing_gardner_ctx_t context_s13;
  gardner_t            word_s13;
  difference_t         difference_i_s13;
  difference_t         difference_q_s13;

  logic                strobe_s14;
  logic                measured_s14;
  channel_t            channel_s14;
  symbol_count_t       symbol_count_s14;
  product_t            product_i_s14;
  product_t            product_q_s14;
  sum_t                error_sum_s14;
  sum_t                error_rounded_s14;

  logic                strobe_s15;
  channel_t            channel_s15;
  symbol_count_t       symbol_count_s15;
  timing_error_t       error_s15;

  // Find the word shift of a power target
  function automatic word_shift_t word_shift(input logic [POWER_TARGET_WIDTH-1:0] target);
    level_step_t step;
    step = (level_step_t'(power_level(target)) + level_step_t'(2)) >>> 2;
    return word_shift_t'(int'(ROUND_SHIFT) + int'(step));
  endfunction

  // Round an interpolant to a Gardner word
  function automatic gardner_word_t rounded(input signal_t value, input word_shift_t shift);
    rounding_t sum;
    sum = '0;
    for (int unsigned candidate = SHIFT_MIN; candidate <= SHIFT_MAX; candidate++) begin
      if (shift == word_shift_t'(candidate)) begin
        sum = (rounding_t'(value) + rounding_t'(2 ** (candidate - 1))) >>> candidate;
      end
    end
    if (sum > rounding_t'(GARDNER_MAX)) begin
      return gardner_word_t'(GARDNER_MAX);
    end
    if (sum < rounding_t'(GARDNER_MIN)) begin
      return gardner_word_t'(GARDNER_MIN);
    end
    return gardner_word_t'(sum);
  endfunction

  // Read the stored words
  assign gardner_bank_read_s11 = timing_gardner_active_s11;
  assign gardner_bank_read_channel_s11 = timing_gardner_channel_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s12 <= 1'b0;
      active_s13 <= 1'b0;
      strobe_s14 <= 1'b0;
      strobe_s15 <= 1'b0;
    end else begin
      active_s12 <= timing_gardner_active_s11;
      active_s13 <= active_s12;
      strobe_s14 <= active_s13 && strobe_s13;
      strobe_s15 <= strobe_s14;
    end
  end

  always_ff @(posedge clk) begin
    if (timing_gardner_active_s11) begin
      channel_s12 <= timing_gardner_channel_s11;
      strobe_s12 <= timing_gardner_strobe_s11;
      mid_s12 <= timing_gardner_mid_s11;
      symbol_count_s12 <= timing_gardner_symbol_count_s11;
      shift_s12 <= word_shift(timing_gardner_target_s11);
    end
  end

  // Round the interpolant and difference the strobes
  assign context_s12 = bank_gardner_read_data_s12;
  assign word_s12 = '{
          i: rounded(farrow_gardner_interpolant_s12.i, shift_s12),
          q: rounded(farrow_gardner_interpolant_s12.q, shift_s12)
      };

  always_ff @(posedge clk) begin
    if (active_s12) begin
      channel_s13 <= channel_s12;
      strobe_s13 <= strobe_s12;
      mid_s13 <= mid_s12;
      symbol_count_s13 <= symbol_count_s12;
      context_s13 <= context_s12;
      word_s13 <= word_s12;
      difference_i_s13 <= difference_t'(word_s12.i) - difference_t'(context_s12.strobe_previous.i);
      difference_q_s13 <= difference_t'(word_s12.q) - difference_t'(context_s12.strobe_previous.q);
    end
  end

  // Store the new strobe or mid-symbol word
  assign gardner_bank_write_s13 = active_s13 && (strobe_s13 || mid_s13);
  assign gardner_bank_write_channel_s13 = channel_s13;
  assign gardner_bank_write_data_s13 = '{
          strobe_previous: strobe_s13 ? word_s13 : context_s13.strobe_previous,
          mid_previous: mid_s13 ? word_s13 : context_s13.mid_previous,
          mid_valid: mid_s13
      };

  // Multiply the mid-symbol word by the strobe difference
  always_ff @(posedge clk) begin
    if (active_s13 && strobe_s13) begin
      measured_s14 <= context_s13.mid_valid;
      channel_s14 <= channel_s13;
      symbol_count_s14 <= symbol_count_s13;
      product_i_s14 <= context_s13.mid_previous.i * difference_i_s13;
      product_q_s14 <= context_s13.mid_previous.q * difference_q_s13;
    end
  end

  // Sum, round and saturate the error
  assign error_sum_s14 = sum_t'(product_i_s14) + sum_t'(product_q_s14);
  assign error_rounded_s14 = (error_sum_s14 + sum_t'(2 ** (ERROR_SHIFT - 1))) >>> ERROR_SHIFT;

  always_ff @(posedge clk) begin
    if (strobe_s14) begin
      channel_s15 <= channel_s14;
      symbol_count_s15 <= symbol_count_s14;
      if (!measured_s14) begin
        error_s15 <= '0;
      end else if (error_rounded_s14 > sum_t'(ERROR_MAX)) begin
        error_s15 <= timing_error_t'(ERROR_MAX);
      end else if (error_rounded_s14 < sum_t'(ERROR_MIN)) begin
        error_s15 <= timing_error_t'(ERROR_MIN);
      end else begin
        error_s15 <= timing_error_t'(error_rounded_s14);
      end
    end
  end

  // Queue the error for the update four symbols on
  assign gardner_queue_write_s15   = strobe_s15;
  assign gardner_queue_channel_s15 = channel_s15;
  assign gardner_queue_count_s15   = symbol_count_s15;
  assign gardner_queue_error_s15   = error_s15;

endmodule
