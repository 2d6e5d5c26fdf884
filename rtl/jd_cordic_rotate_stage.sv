// CORDIC rotation stage
module jd_cordic_rotate_stage
  import jd_cordic_rotate_table_pkg::*;
#(
    parameter int unsigned FIRST = 0,
    parameter int unsigned DATA_WIDTH = 23,
    parameter int unsigned ANGLE_WIDTH = 23
) (
    input  logic signed [ DATA_WIDTH-1:0] stage_in_x,
    input  logic signed [ DATA_WIDTH-1:0] stage_in_y,
    input  logic signed [ANGLE_WIDTH-1:0] stage_in_z,
    output logic signed [ DATA_WIDTH-1:0] stage_out_x,
    output logic signed [ DATA_WIDTH-1:0] stage_out_y,
    output logic signed [ANGLE_WIDTH-1:0] stage_out_z,
    output logic        [            1:0] stage_out_direction
);

  localparam int unsigned SECOND = FIRST + 1;
  localparam logic signed [ANGLE_WIDTH-1:0] FIRST_ANGLE = ANGLE_WIDTH'(CORDIC_ANGLES[FIRST]);
  localparam logic signed [ANGLE_WIDTH-1:0] SECOND_ANGLE = ANGLE_WIDTH'(CORDIC_ANGLES[SECOND]);

  logic signed [ DATA_WIDTH-1:0] middle_x;
  logic signed [ DATA_WIDTH-1:0] middle_y;
  logic signed [ANGLE_WIDTH-1:0] middle_z;

  // Turn clockwise while the residual angle is not negative
  always_comb begin
    if (!stage_in_z[ANGLE_WIDTH-1]) begin
      middle_x = stage_in_x + (stage_in_y >>> FIRST);
      middle_y = stage_in_y - (stage_in_x >>> FIRST);
      middle_z = stage_in_z - FIRST_ANGLE;
    end else begin
      middle_x = stage_in_x - (stage_in_y >>> FIRST);
      middle_y = stage_in_y + (stage_in_x >>> FIRST);
      middle_z = stage_in_z + FIRST_ANGLE;
    end
  end

  // Turn again by the next angle
  always_comb begin
    if (!middle_z[ANGLE_WIDTH-1]) begin
      stage_out_x = middle_x + (middle_y >>> SECOND);
      stage_out_y = middle_y - (middle_x >>> SECOND);
      stage_out_z = middle_z - SECOND_ANGLE;
    end else begin
      stage_out_x = middle_x - (middle_y >>> SECOND);
      stage_out_y = middle_y + (middle_x >>> SECOND);
      stage_out_z = middle_z + SECOND_ANGLE;
    end
  end

  // Report both turns, 1 for clockwise
  assign stage_out_direction = {!middle_z[ANGLE_WIDTH-1], !stage_in_z[ANGLE_WIDTH-1]};

endmodule
