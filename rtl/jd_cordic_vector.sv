// Vectoring CORDIC
module jd_cordic_vector
  import jd_cordic_vector_table_pkg::*;
#(
    parameter int unsigned INPUT_WIDTH = 16,
    parameter int unsigned ITERATIONS  = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 user_cordic_valid_s0,
    input  logic signed [       INPUT_WIDTH-1:0] user_cordic_x_s0,
    input  logic signed [       INPUT_WIDTH-1:0] user_cordic_y_s0,
    output logic                                 cordic_user_valid,
    output logic        [CORDIC_ANGLE_WIDTH-1:0] cordic_user_angle
);

  localparam int unsigned WORK_WIDTH = INPUT_WIDTH + 2;
  localparam int unsigned STAGES = (ITERATIONS + 1) / 2;
  localparam logic [CORDIC_ANGLE_WIDTH-1:0] HALF_CYCLE = 1 << (CORDIC_ANGLE_WIDTH - 1);

  typedef logic signed [WORK_WIDTH-1:0] work_t;
  typedef logic [CORDIC_ANGLE_WIDTH-1:0] angle_t;

  typedef struct packed {
    work_t  x;
    work_t  y;
    angle_t z;
  } vector_t;

  logic    [STAGES:0] stage_valid;
  vector_t [STAGES:0] stage_vector;

  vector_t            input_vector;
  work_t              input_x_wide;
  work_t              input_y_wide;

  // Rotate one step toward the positive x axis
  function automatic vector_t micro_rotate(vector_t vector, int unsigned iteration);
    vector_t rotated;
    work_t   x_shifted;
    work_t   y_shifted;
    x_shifted = vector.x >>> iteration;
    y_shifted = vector.y >>> iteration;
    if (vector.y >= 0) begin
      rotated.x = vector.x + y_shifted;
      rotated.y = vector.y - x_shifted;
      rotated.z = vector.z + CORDIC_ANGLES[iteration];
    end else begin
      rotated.x = vector.x - y_shifted;
      rotated.y = vector.y + x_shifted;
      rotated.z = vector.z - CORDIC_ANGLES[iteration];
    end
    return rotated;
  endfunction

  // Fold the left half-plane by 180 degrees
  assign input_x_wide = WORK_WIDTH'(user_cordic_x_s0);
  assign input_y_wide = WORK_WIDTH'(user_cordic_y_s0);

  always_comb begin
    if (input_x_wide < 0) begin
      input_vector.x = -input_x_wide;
      input_vector.y = -input_y_wide;
      input_vector.z = HALF_CYCLE;
    end else begin
      input_vector.x = input_x_wide;
      input_vector.y = input_y_wide;
      input_vector.z = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= user_cordic_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (user_cordic_valid_s0) begin
      stage_vector[0] <= input_vector;
    end
  end

  // Apply two iterations per stage
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned FIRST = 2 * (stage - 1);
    vector_t stage_result;

    always_comb begin
      stage_result = micro_rotate(stage_vector[stage-1], FIRST);
      if (FIRST + 1 < ITERATIONS) begin
        stage_result = micro_rotate(stage_result, FIRST + 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[stage] <= 1'b0;
      end else begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        stage_vector[stage] <= stage_result;
      end
    end
  end

  assign cordic_user_valid = stage_valid[STAGES];
  assign cordic_user_angle = stage_vector[STAGES].z;

endmodule
