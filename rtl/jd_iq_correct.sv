// I/Q imbalance corrector
module jd_iq_correct
  import jd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                derotator_correct_update_s1,
    input  logic                                derotator_correct_enable_s1,
    input  iq_coeff_t                           bank_correct_coeff_s1,
    input  logic                                slot_correct_due_s1,
    input  iq_increment_t                       slot_correct_increment_s1,
    input  complex_t                            derotator_correct_symbol_s2,
    input  logic          [                1:0] cordic_correct_quadrant_s3,
    // Bit i is the turn of micro-rotation i, in stage s3 + i/2
    input  logic          [IQ_CORDIC_STEPS-1:0] cordic_correct_direction,
    output iq_coeff_t                           correct_derotator_coeff_s4,
    output logic signed   [IQ_CORDIC_WIDTH-1:0] correct_cordic_image_x_s9,
    output logic signed   [IQ_CORDIC_WIDTH-1:0] correct_cordic_image_y_s9,
    output iq_coeff_t                           correct_derotator_coeff_s10,
    output logic                                correct_derotator_clamp_s10
);

  localparam int unsigned FIRST_STAGE = 2;
  localparam int unsigned LAST_STAGE = DEROTATOR_LATENCY;
  localparam int unsigned TURN_STAGE = 3;
  localparam int unsigned ROTATE_STAGE = 4;
  localparam int unsigned STAGES = IQ_CORDIC_STEPS / 2;
  localparam int unsigned COEFF_SUM_WIDTH = IQ_COEFF_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = IQ_COEFF_WIDTH + SIGNAL_WIDTH;
  localparam int unsigned PRODUCT_SUM_WIDTH = PRODUCT_WIDTH + 1;

  typedef logic signed [COEFF_SUM_WIDTH-1:0] coeff_sum_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [PRODUCT_SUM_WIDTH-1:0] product_sum_t;
  typedef logic signed [IQ_CORDIC_WIDTH-1:0] data_t;

  localparam coeff_sum_t COEFF_MAX = coeff_sum_t'((1 << (IQ_COEFF_WIDTH - 1)) - 1);
  localparam coeff_sum_t COEFF_MIN = -COEFF_MAX - 1;

  logic [LAST_STAGE:FIRST_STAGE] valid;

  coeff_sum_t sum_i_s1;
  coeff_sum_t sum_q_s1;
  iq_coeff_t stepped_coeff_s1;
  logic stepped_clamp_s1;
  iq_coeff_t coeff_s1;
  logic clamp_s1;

  iq_coeff_t coeff[LAST_STAGE:FIRST_STAGE];
  logic clamp[LAST_STAGE:FIRST_STAGE];

  product_t product_xi_s2;
  product_t product_xq_s2;
  product_t product_yq_s2;
  product_t product_yi_s2;
  product_t product_xi_s3;
  product_t product_xq_s3;
  product_t product_yq_s3;
  product_t product_yi_s3;
  product_sum_t sum_x_s3;
  product_sum_t sum_y_s3;

  data_t image_x_s4;
  data_t image_y_s4;
  logic [1:0] quadrant_s4;
  data_t turned_x_s4;
  data_t turned_y_s4;

  logic [1:0] stage_direction[STAGES];
  data_t stage_in_x[STAGES];
  data_t stage_in_y[STAGES];
  data_t stage_out_x[STAGES];
  data_t stage_out_y[STAGES];
  data_t stage_x[STAGES:1];
  data_t stage_y[STAGES:1];

  // Find a stepped part outside the coefficient's range
  function automatic logic out_of_range(input coeff_sum_t sum);
    return (sum > COEFF_MAX) || (sum < COEFF_MIN);
  endfunction

  // Saturate one part of the stepped coefficient
  function automatic iq_coeff_word_t clamp_word(input coeff_sum_t sum);
    iq_coeff_word_t word;
    word = iq_coeff_word_t'(sum);
    if (out_of_range(sum)) begin
      word = sum[$bits(coeff_sum_t)-1] ? iq_coeff_word_t'(COEFF_MIN) : iq_coeff_word_t'(COEFF_MAX);
    end
    return word;
  endfunction

  // Track the stages that hold a symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LAST_STAGE-1:FIRST_STAGE], derotator_correct_update_s1};
    end
  end

  // Step the coefficient by a due increment
  assign sum_i_s1 = coeff_sum_t'(bank_correct_coeff_s1.i) + coeff_sum_t'(slot_correct_increment_s1.i);
  assign sum_q_s1 = coeff_sum_t'(bank_correct_coeff_s1.q) + coeff_sum_t'(slot_correct_increment_s1.q);
  assign stepped_coeff_s1 = '{q: clamp_word(sum_q_s1), i: clamp_word(sum_i_s1)};
  assign stepped_clamp_s1 = out_of_range(sum_i_s1) || out_of_range(sum_q_s1);

  // Use zero on a disabled pass
  always_comb begin
    coeff_s1 = bank_correct_coeff_s1;
    clamp_s1 = 1'b0;
    if (slot_correct_due_s1) begin
      coeff_s1 = stepped_coeff_s1;
      clamp_s1 = stepped_clamp_s1;
    end
    if (!derotator_correct_enable_s1) begin
      coeff_s1 = '0;
      clamp_s1 = 1'b0;
    end
  end

  // Carry the coefficient to the bank write and the status report
  always_ff @(posedge clk) begin
    if (derotator_correct_update_s1) begin
      coeff[FIRST_STAGE] <= coeff_s1;
      clamp[FIRST_STAGE] <= clamp_s1;
    end
  end

  for (genvar stage = FIRST_STAGE + 1; stage <= LAST_STAGE; stage++) begin : g_coeff
    always_ff @(posedge clk) begin
      if (valid[stage-1]) begin
        coeff[stage] <= coeff[stage-1];
        clamp[stage] <= clamp[stage-1];
      end
    end
  end

  // Multiply the symbol by the conjugate coefficient
  assign product_xi_s2 = product_t'(coeff[FIRST_STAGE].i) * product_t'(derotator_correct_symbol_s2.i);
  assign product_xq_s2 = product_t'(coeff[FIRST_STAGE].q) * product_t'(derotator_correct_symbol_s2.q);
  assign product_yq_s2 = product_t'(coeff[FIRST_STAGE].i) * product_t'(derotator_correct_symbol_s2.q);
  assign product_yi_s2 = product_t'(coeff[FIRST_STAGE].q) * product_t'(derotator_correct_symbol_s2.i);

  always_ff @(posedge clk) begin
    if (valid[FIRST_STAGE]) begin
      product_xi_s3 <= product_xi_s2;
      product_xq_s3 <= product_xq_s2;
      product_yq_s3 <= product_yq_s2;
      product_yi_s3 <= product_yi_s2;
    end
  end

  // Sum and scale onto the rotation words
  assign sum_x_s3 = product_sum_t'(product_xi_s3) + product_sum_t'(product_xq_s3);
  assign sum_y_s3 = product_sum_t'(product_yq_s3) - product_sum_t'(product_yi_s3);

  always_ff @(posedge clk) begin
    if (valid[TURN_STAGE]) begin
      image_x_s4  <= data_t'(sum_x_s3 >>> IQ_PRODUCT_SHIFT);
      image_y_s4  <= data_t'(sum_y_s3 >>> IQ_PRODUCT_SHIFT);
      quadrant_s4 <= cordic_correct_quadrant_s3;
    end
  end

  // Pre-rotate by the main rotation's quadrant, negating exactly
  always_comb begin
    unique case (quadrant_s4)
      2'd0: begin
        turned_x_s4 = image_x_s4;
        turned_y_s4 = image_y_s4;
      end
      2'd1: begin
        turned_x_s4 = image_y_s4;
        turned_y_s4 = -image_x_s4;
      end
      2'd2: begin
        turned_x_s4 = -image_x_s4;
        turned_y_s4 = -image_y_s4;
      end
      default: begin
        turned_x_s4 = -image_y_s4;
        turned_y_s4 = image_x_s4;
      end
    endcase
  end

  // Follow the main rotation one stage behind, two turns per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid[TURN_STAGE+stage]) begin
        stage_direction[stage] <= cordic_correct_direction[2*stage+:2];
      end
    end

    if (stage == 0) begin : g_first
      assign stage_in_x[stage] = turned_x_s4;
      assign stage_in_y[stage] = turned_y_s4;
    end else begin : g_next
      assign stage_in_x[stage] = stage_x[stage];
      assign stage_in_y[stage] = stage_y[stage];
    end

    jd_iq_correct_stage #(
        .FIRST     (2 * stage),
        .DATA_WIDTH(IQ_CORDIC_WIDTH)
    ) u_stage (
        .stage_in_x        (stage_in_x[stage]),
        .stage_in_y        (stage_in_y[stage]),
        .stage_in_direction(stage_direction[stage]),
        .stage_out_x       (stage_out_x[stage]),
        .stage_out_y       (stage_out_y[stage])
    );

    always_ff @(posedge clk) begin
      if (valid[ROTATE_STAGE+stage]) begin
        stage_x[stage+1] <= stage_out_x[stage];
        stage_y[stage+1] <= stage_out_y[stage];
      end
    end
  end

  assign correct_derotator_coeff_s4  = coeff[ROTATE_STAGE];
  assign correct_cordic_image_x_s9   = stage_x[STAGES];
  assign correct_cordic_image_y_s9   = stage_y[STAGES];
  assign correct_derotator_coeff_s10 = coeff[LAST_STAGE];
  assign correct_derotator_clamp_s10 = clamp[LAST_STAGE];

endmodule
