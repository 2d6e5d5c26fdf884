// Phase loop update
module jd_phase_loop
  import jd_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    derotator_loop_update_s1,
    input  logic                                    derotator_loop_hold_s1,
    input  loop_gain_t                              derotator_loop_alpha_s1,
    input  loop_gain_t                              derotator_loop_beta_s1,
    input  phase_t                                  bank_loop_phase_s1,
    input  freq_integrator_t                        bank_loop_freq_s1,
    input  loop_error_t                             queue_loop_error_s1,
    input  freq_handoff_t                           slot_loop_handoff_s1,
    input  logic             [PHASE_STEP_WIDTH-1:0] slot_loop_step_s1,
    output phase_t                                  loop_cordic_phase_s3,
    output phase_t                                  loop_derotator_phase_s4,
    output freq_integrator_t                        loop_derotator_freq_s4
);

  localparam int unsigned SUM_WIDTH = PHASE_WIDTH + FREQ_FRAC_BITS;
  localparam int unsigned PRODUCT_WIDTH = LOOP_ERROR_WIDTH + GAIN_MANTISSA_WIDTH;
  localparam int unsigned ERROR_FRAC_BITS = 7;
  // A gain of one turns an error of 1.0 into an eighth of a cycle
  localparam int unsigned GAIN_POINT = SUM_WIDTH - 3 - ERROR_FRAC_BITS;
  localparam int unsigned TERM_WIDTH = PRODUCT_WIDTH + GAIN_POINT;
  localparam int unsigned INTEGRATOR_SUM_WIDTH = TERM_WIDTH + 1;
  localparam int unsigned STEP_POSITION = SUM_WIDTH - PHASE_STEP_WIDTH;
  localparam int unsigned HANDOFF_POSITION = FREQ_INTEGRATOR_WIDTH - HANDOFF_WIDTH;

  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [INTEGRATOR_SUM_WIDTH-1:0] freq_sum_t;
  typedef logic [SUM_WIDTH-1:0] sum_t;

  localparam freq_sum_t FREQ_MAX = freq_sum_t'((1 << (FREQ_INTEGRATOR_WIDTH - 1)) - 1);
  localparam freq_sum_t FREQ_MIN = -FREQ_MAX - 1;

  loop_error_t error_s1;
  product_t alpha_product_s1;
  product_t beta_product_s1;
  freq_sum_t freq_handoff_s1;
  sum_t base_s1;

  logic update_s2;
  product_t alpha_product_s2;
  product_t beta_product_s2;
  logic [GAIN_EXPONENT_WIDTH-1:0] alpha_exponent_s2;
  logic [GAIN_EXPONENT_WIDTH-1:0] beta_exponent_s2;
  freq_sum_t freq_handoff_s2;
  sum_t base_s2;
  sum_t alpha_term_s2;
  term_t beta_term_s2;
  // The fraction below the phase LSB is dropped on every symbol
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t phase_sum_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  freq_sum_t freq_sum_s2;

  logic update_s3;
  phase_t phase_s3;
  freq_sum_t freq_sum_s3;
  freq_integrator_t freq_s3;

  phase_t phase_s4;
  freq_integrator_t freq_s4;

  // Multiply by a three-bit mantissa with shifts and adds
  function automatic product_t scale_by_mantissa(input loop_error_t error,
                                                 input logic [GAIN_MANTISSA_WIDTH-1:0] mantissa);
    product_t wide_error;
    product_t product;
    wide_error = product_t'(error);
    product = '0;
    for (int bit_index = 0; bit_index < GAIN_MANTISSA_WIDTH; bit_index++) begin
      if (mantissa[bit_index]) begin
        product = product + (wide_error <<< bit_index);
      end
    end
    return product;
  endfunction

  // Apply the exponent, floor on a right shift
  function automatic term_t apply_exponent(input product_t product,
                                           input logic [GAIN_EXPONENT_WIDTH-1:0] exponent);
    term_t wide_product;
    wide_product = term_t'(product);
    if (exponent <= GAIN_EXPONENT_WIDTH'(GAIN_POINT)) begin
      return wide_product <<< (GAIN_EXPONENT_WIDTH'(GAIN_POINT) - exponent);
    end
    return wide_product >>> (exponent - GAIN_EXPONENT_WIDTH'(GAIN_POINT));
  endfunction

  // Zero the error under hold
  assign error_s1 = derotator_loop_hold_s1 ? '0 : queue_loop_error_s1;
  assign alpha_product_s1 = scale_by_mantissa(error_s1, derotator_loop_alpha_s1.mantissa);
  assign beta_product_s1 = scale_by_mantissa(error_s1, derotator_loop_beta_s1.mantissa);

  // Add the handoff to the integrator and form the base of the phase sum
  assign freq_handoff_s1 = freq_sum_t'(bank_loop_freq_s1)
      + (freq_sum_t'(slot_loop_handoff_s1) <<< HANDOFF_POSITION);
  assign base_s1 = (sum_t'(bank_loop_phase_s1) << FREQ_FRAC_BITS)
      + (sum_t'(slot_loop_step_s1) << STEP_POSITION)
      + (derotator_loop_hold_s1 ? '0 : sum_t'(freq_handoff_s1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s2 <= 1'b0;
      update_s3 <= 1'b0;
    end else begin
      update_s2 <= derotator_loop_update_s1;
      update_s3 <= update_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (derotator_loop_update_s1) begin
      alpha_product_s2 <= alpha_product_s1;
      beta_product_s2 <= beta_product_s1;
      alpha_exponent_s2 <= derotator_loop_alpha_s1.exponent;
      beta_exponent_s2 <= derotator_loop_beta_s1.exponent;
      freq_handoff_s2 <= freq_handoff_s1;
      base_s2 <= base_s1;
    end
  end

  // Shift the gain terms and close the phase sum modulo one cycle
  assign alpha_term_s2 = sum_t'(apply_exponent(alpha_product_s2, alpha_exponent_s2));
  assign beta_term_s2  = apply_exponent(beta_product_s2, beta_exponent_s2);
  assign phase_sum_s2  = base_s2 + alpha_term_s2 + sum_t'(beta_term_s2);
  assign freq_sum_s2   = freq_handoff_s2 + freq_sum_t'(beta_term_s2);

  always_ff @(posedge clk) begin
    if (update_s2) begin
      phase_s3 <= phase_sum_s2[SUM_WIDTH-1-:PHASE_WIDTH];
      freq_sum_s3 <= freq_sum_s2;
    end
  end

  // Clamp the integrator
  always_comb begin
    freq_s3 = freq_integrator_t'(freq_sum_s3);
    if (freq_sum_s3 > FREQ_MAX) begin
      freq_s3 = freq_integrator_t'(FREQ_MAX);
    end else if (freq_sum_s3 < FREQ_MIN) begin
      freq_s3 = freq_integrator_t'(FREQ_MIN);
    end
  end

  always_ff @(posedge clk) begin
    if (update_s3) begin
      phase_s4 <= phase_s3;
      freq_s4  <= freq_s3;
    end
  end

  assign loop_cordic_phase_s3 = phase_s3;
  assign loop_derotator_phase_s4 = phase_s4;
  assign loop_derotator_freq_s4 = freq_s4;

endmodule
