// Pipelined rotation CORDIC
module jd_cordic_rotate
  import jd_pkg::*;
  import jd_cordic_rotate_table_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                loop_cordic_valid_s3,
    input  phase_t                              loop_cordic_phase_s3,
    input  complex_t                            loop_cordic_symbol_s3,
    output logic        [                  1:0] cordic_correct_quadrant_s3,
    // Bit i is the turn of micro-rotation i, in stage s3 + i/2
    output logic        [CORDIC_ITERATIONS-1:0] cordic_correct_direction,
    input  logic signed [  IQ_CORDIC_WIDTH-1:0] correct_cordic_image_x_s9,
    input  logic signed [  IQ_CORDIC_WIDTH-1:0] correct_cordic_image_y_s9,
    output complex_t                            cordic_derotator_symbol_s10
);

  localparam int unsigned GUARD_BITS = 5;
  localparam int unsigned DATA_WIDTH = SIGNAL_WIDTH + GUARD_BITS + 2;
  localparam int unsigned ANGLE_WIDTH = PHASE_WIDTH - 1;
  localparam int unsigned RESIDUAL_WIDTH = PHASE_WIDTH - 2;
  localparam int unsigned STAGES = CORDIC_ITERATIONS / 2;
  localparam int unsigned SUM_WIDTH = DATA_WIDTH + 1;
  localparam int unsigned ROUNDED_WIDTH = SUM_WIDTH - GUARD_BITS;
  localparam logic signed [SUM_WIDTH-1:0] ROUNDING = SUM_WIDTH'(1) <<< (GUARD_BITS - 1);
  localparam logic signed [ROUNDED_WIDTH-1:0] OUTPUT_MAX = ROUNDED_WIDTH'(
      (1 << (SIGNAL_WIDTH - 1)) - 1);
  localparam logic signed [ROUNDED_WIDTH-1:0] OUTPUT_MIN = -OUTPUT_MAX - 1;

  typedef logic signed [DATA_WIDTH-1:0] data_t;
  typedef logic signed [ANGLE_WIDTH-1:0] angle_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;

  logic [1:0] quadrant_s3;
  data_t input_x_s3;
  data_t input_y_s3;
  data_t turned_x_s3;
  data_t turned_y_s3;
  angle_t residual_s3;

  logic [STAGES-1:1] valid;
  logic [STAGES-2:0] stage_enable;
  data_t stage_in_x[STAGES];
  data_t stage_in_y[STAGES];
  angle_t stage_in_z[STAGES];
  data_t stage_out_x[STAGES];
  data_t stage_out_y[STAGES];
  angle_t stage_out_z[STAGES];
  logic [1:0] stage_out_direction[STAGES];
  data_t stage_x[STAGES:1];
  data_t stage_y[STAGES:1];
  angle_t stage_z[STAGES:1];

  sum_t corrected_x_s9;
  sum_t corrected_y_s9;
  logic signed [ROUNDED_WIDTH-1:0] rounded_x_s9;
  logic signed [ROUNDED_WIDTH-1:0] rounded_y_s9;
  complex_t output_symbol_s9;
  complex_t output_symbol_s10;

  // Split the phase into a quadrant and a residual of at most 45 degrees
  assign quadrant_s3 = loop_cordic_phase_s3[PHASE_WIDTH-1-:2] + 2'(loop_cordic_phase_s3[RESIDUAL_WIDTH-1]);
  assign residual_s3 = angle_t'($signed(loop_cordic_phase_s3[RESIDUAL_WIDTH-1:0]));

  // Scale the inputs onto the guard bits
  assign input_x_s3 = data_t'(loop_cordic_symbol_s3.i) <<< GUARD_BITS;
  assign input_y_s3 = data_t'(loop_cordic_symbol_s3.q) <<< GUARD_BITS;

  // Pre-rotate by whole quadrants
  // Inversion stands in for negation to save an adder, and is one guard LSB off.
  always_comb begin
    unique case (quadrant_s3)
      2'd0: begin
        turned_x_s3 = input_x_s3;
        turned_y_s3 = input_y_s3;
      end
      2'd1: begin
        turned_x_s3 = input_y_s3;
        turned_y_s3 = ~input_x_s3;
      end
      2'd2: begin
        turned_x_s3 = ~input_x_s3;
        turned_y_s3 = ~input_y_s3;
      end
      default: begin
        turned_x_s3 = ~input_y_s3;
        turned_y_s3 = input_x_s3;
      end
    endcase
  end

  // Chain the stages, two micro-rotations each
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    if (stage == 0) begin : g_first
      assign stage_in_x[stage] = turned_x_s3;
      assign stage_in_y[stage] = turned_y_s3;
      assign stage_in_z[stage] = residual_s3;
    end else begin : g_next
      assign stage_in_x[stage] = stage_x[stage];
      assign stage_in_y[stage] = stage_y[stage];
      assign stage_in_z[stage] = stage_z[stage];
    end

    jd_cordic_rotate_stage #(
        .FIRST      (2 * stage),
        .DATA_WIDTH (DATA_WIDTH),
        .ANGLE_WIDTH(ANGLE_WIDTH)
    ) u_stage (
        .stage_in_x         (stage_in_x[stage]),
        .stage_in_y         (stage_in_y[stage]),
        .stage_in_z         (stage_in_z[stage]),
        .stage_out_x        (stage_out_x[stage]),
        .stage_out_y        (stage_out_y[stage]),
        .stage_out_z        (stage_out_z[stage]),
        .stage_out_direction(stage_out_direction[stage])
    );

    assign cordic_correct_direction[2*stage+:2] = stage_out_direction[stage];

    if (stage < STAGES - 1) begin : g_register
      always_ff @(posedge clk) begin
        if (stage_enable[stage]) begin
          stage_x[stage+1] <= stage_out_x[stage];
          stage_y[stage+1] <= stage_out_y[stage];
          stage_z[stage+1] <= stage_out_z[stage];
        end
      end
    end
  end

  // Track the stages that hold a symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:1], loop_cordic_valid_s3};
    end
  end

  assign stage_enable = {valid[STAGES-2:1], loop_cordic_valid_s3};

  // Take the conjugate image off, round half up and clamp to the signal word
  assign corrected_x_s9 = sum_t'(stage_out_x[STAGES-1]) - sum_t'(correct_cordic_image_x_s9)
      + ROUNDING;
  assign corrected_y_s9 = sum_t'(stage_out_y[STAGES-1]) + sum_t'(correct_cordic_image_y_s9)
      + ROUNDING;
  assign rounded_x_s9 = ROUNDED_WIDTH'(corrected_x_s9 >>> GUARD_BITS);
  assign rounded_y_s9 = ROUNDED_WIDTH'(corrected_y_s9 >>> GUARD_BITS);

  always_comb begin
    output_symbol_s9.i = signal_t'(rounded_x_s9);
    output_symbol_s9.q = signal_t'(rounded_y_s9);
    if (rounded_x_s9 > OUTPUT_MAX) begin
      output_symbol_s9.i = signal_t'(OUTPUT_MAX);
    end else if (rounded_x_s9 < OUTPUT_MIN) begin
      output_symbol_s9.i = signal_t'(OUTPUT_MIN);
    end
    if (rounded_y_s9 > OUTPUT_MAX) begin
      output_symbol_s9.q = signal_t'(OUTPUT_MAX);
    end else if (rounded_y_s9 < OUTPUT_MIN) begin
      output_symbol_s9.q = signal_t'(OUTPUT_MIN);
    end
  end

  always_ff @(posedge clk) begin
    if (valid[STAGES-1]) begin
      output_symbol_s10 <= output_symbol_s9;
    end
  end

  assign cordic_correct_quadrant_s3  = quadrant_s3;
  assign cordic_derotator_symbol_s10 = output_symbol_s10;

endmodule
