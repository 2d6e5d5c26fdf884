// Corrector rotation stage
module jd_iq_correct_stage #(
    parameter int unsigned FIRST = 0,
    parameter int unsigned DATA_WIDTH = 21
) (
    input  logic signed [DATA_WIDTH-1:0] stage_in_x,
    input  logic signed [DATA_WIDTH-1:0] stage_in_y,
    input  logic        [           1:0] stage_in_direction,
    output logic signed [DATA_WIDTH-1:0] stage_out_x,
    output logic signed [DATA_WIDTH-1:0] stage_out_y
);

  localparam int unsigned SECOND = FIRST + 1;

  logic signed [DATA_WIDTH-1:0] middle_x;
  logic signed [DATA_WIDTH-1:0] middle_y;

  // Turn as the main rotation turned
  always_comb begin
    if (stage_in_direction[0]) begin
      middle_x = stage_in_x + (stage_in_y >>> FIRST);
      middle_y = stage_in_y - (stage_in_x >>> FIRST);
    end else begin
      middle_x = stage_in_x - (stage_in_y >>> FIRST);
      middle_y = stage_in_y + (stage_in_x >>> FIRST);
    end
  end

  always_comb begin
    if (stage_in_direction[1]) begin
      stage_out_x = middle_x + (middle_y >>> SECOND);
      stage_out_y = middle_y - (middle_x >>> SECOND);
    end else begin
      stage_out_x = middle_x - (middle_y >>> SECOND);
      stage_out_y = middle_y + (middle_x >>> SECOND);
    end
  end

endmodule
