// 8PSK max-log differences
module jd_demapper_8psk #(
    parameter int unsigned PRODUCT_WIDTH = 30,
    parameter int unsigned VALUE_WIDTH   = 41
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             demapper_psk_valid_s32,
    input  logic signed [PRODUCT_WIDTH-1:0]                  demapper_psk_product_i_s32,
    input  logic signed [PRODUCT_WIDTH-1:0]                  demapper_psk_product_q_s32,
    output logic signed [              2:0][VALUE_WIDTH-1:0] psk_demapper_value_s39
);

  localparam int unsigned POINTS = 8;
  localparam int unsigned BITS = 3;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned SCALED_WIDTH = SUM_WIDTH + 17;
  localparam int unsigned LOW_WIDTH = VALUE_WIDTH / 2;
  localparam int unsigned HIGH_WIDTH = VALUE_WIDTH - LOW_WIDTH;

  logic valid_s[33:38];

  logic signed [SUM_WIDTH-1:0] sum_s33, difference_s33;
  logic signed [PRODUCT_WIDTH-1:0] product_i_s33, product_q_s33, product_i_s34, product_q_s34;
  logic signed [SCALED_WIDTH-1:0] partial_s34[2][4];
  logic signed [VALUE_WIDTH-1:0] projection_s35[POINTS];
  logic signed [VALUE_WIDTH-1:0] maximum_s36[BITS][2][2];
  logic signed [VALUE_WIDTH-1:0] maximum_s37[BITS][2];
  logic signed [2:0][VALUE_WIDTH-1:0] value_s39;

  // Carry the valid bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 33; stage <= 38; stage++) begin
        valid_s[stage] <= 1'b0;
      end
    end else begin
      valid_s[33] <= demapper_psk_valid_s32;
      for (int stage = 34; stage <= 38; stage++) begin
        valid_s[stage] <= valid_s[stage-1];
      end
    end
  end

  // Form the sum and difference of the scaled coordinates
  always_ff @(posedge clk) begin
    if (demapper_psk_valid_s32) begin
      sum_s33 <= SUM_WIDTH'(demapper_psk_product_i_s32) + SUM_WIDTH'(demapper_psk_product_q_s32);
      difference_s33 <= SUM_WIDTH'(demapper_psk_product_q_s32)
          - SUM_WIDTH'(demapper_psk_product_i_s32);
      product_i_s33 <= demapper_psk_product_i_s32;
      product_q_s33 <= demapper_psk_product_q_s32;
    end
  end

  // Multiply by 46341 = 1 + 4 + 256 + 1024 - 4096 - 16384 + 65536
  function automatic logic signed [SCALED_WIDTH-1:0] widen(logic signed [SUM_WIDTH-1:0] value);
    return SCALED_WIDTH'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s[33]) begin
      for (int unsigned index = 0; index < 2; index++) begin
        automatic logic signed [SCALED_WIDTH-1:0] value;
        value = widen((index == 0) ? sum_s33 : difference_s33);
        partial_s34[index][0] <= value + (value <<< 2);
        partial_s34[index][1] <= (value <<< 8) + (value <<< 10);
        partial_s34[index][2] <= (value <<< 16) - (value <<< 14);
        partial_s34[index][3] <= -(value <<< 12);
      end
      product_i_s34 <= product_i_s33;
      product_q_s34 <= product_q_s33;
    end
  end


  // Add up the partials and project on the eight points
  logic signed [SCALED_WIDTH-1:0] total_s34[2], opposite_s34[2];
  logic signed [VALUE_WIDTH-1:0] axis_i_s34, axis_q_s34;

  // Form the opposite diagonal as a sum of its own, so that no negation
  // follows the adder. (255 - t) >>> 8 equals -(t >>> 8).
  for (genvar index = 0; index < 2; index++) begin : g_diagonal
    assign total_s34[index] = partial_s34[index][0] + partial_s34[index][1]
        + partial_s34[index][2] + partial_s34[index][3];
    assign opposite_s34[index] = SCALED_WIDTH'(255) - partial_s34[index][0]
        - partial_s34[index][1] - partial_s34[index][2] - partial_s34[index][3];
  end

  assign axis_i_s34 = VALUE_WIDTH'(product_i_s34) <<< 8;
  assign axis_q_s34 = VALUE_WIDTH'(product_q_s34) <<< 8;

  always_ff @(posedge clk) begin
    if (valid_s[34]) begin
      projection_s35[0] <= axis_i_s34;
      projection_s35[1] <= VALUE_WIDTH'(total_s34[0] >>> 8);
      projection_s35[2] <= axis_q_s34;
      projection_s35[3] <= VALUE_WIDTH'(total_s34[1] >>> 8);
      projection_s35[4] <= -axis_i_s34;
      projection_s35[5] <= VALUE_WIDTH'(opposite_s34[0] >>> 8);
      projection_s35[6] <= -axis_q_s34;
      projection_s35[7] <= VALUE_WIDTH'(opposite_s34[1] >>> 8);
    end
  end

  // Take the largest projection with each bit value, two levels
  function automatic logic [2:0] gray(int unsigned point);
    return 3'(point ^ (point >> 1));
  endfunction

  function automatic logic signed [VALUE_WIDTH-1:0] larger(logic signed [VALUE_WIDTH-1:0] a,
                                                           logic signed [VALUE_WIDTH-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s[35]) begin
      for (int unsigned label_bit = 0; label_bit < BITS; label_bit++) begin
        for (int unsigned value = 0; value < 2; value++) begin
          automatic logic signed [VALUE_WIDTH-1:0] members[4];
          automatic int unsigned count = 0;
          for (int unsigned point = 0; point < POINTS; point++) begin
            automatic logic [2:0] label = gray(point);
            if (label[label_bit] == value[0]) begin
              members[count[1:0]] = projection_s35[point];
              count++;
            end
          end
          maximum_s36[label_bit][value][0] <= larger(members[0], members[1]);
          maximum_s36[label_bit][value][1] <= larger(members[2], members[3]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[36]) begin
      for (int unsigned label_bit = 0; label_bit < BITS; label_bit++) begin
        for (int unsigned value = 0; value < 2; value++) begin
          maximum_s37[label_bit][value] <=
              larger(maximum_s36[label_bit][value][0], maximum_s36[label_bit][value][1]);
        end
      end
    end
  end

  // Subtract the bit-one maximum from the bit-zero maximum
  // Split the difference over two cycles, low half first with its borrow,
  // because one 41-bit carry chain in a cycle missed the clock.
  logic [LOW_WIDTH:0] low_difference_s38[BITS];
  logic [HIGH_WIDTH-1:0] high_zero_s38[BITS], high_one_s38[BITS];

  always_ff @(posedge clk) begin
    if (valid_s[37]) begin
      for (int unsigned label_bit = 0; label_bit < BITS; label_bit++) begin
        low_difference_s38[label_bit] <= {1'b0, maximum_s37[label_bit][0][LOW_WIDTH-1:0]}
            - {1'b0, maximum_s37[label_bit][1][LOW_WIDTH-1:0]};
        high_zero_s38[label_bit] <= maximum_s37[label_bit][0][VALUE_WIDTH-1:LOW_WIDTH];
        high_one_s38[label_bit] <= maximum_s37[label_bit][1][VALUE_WIDTH-1:LOW_WIDTH];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[38]) begin
      for (int unsigned label_bit = 0; label_bit < BITS; label_bit++) begin
        value_s39[label_bit] <= {
          high_zero_s38[label_bit] - high_one_s38[label_bit]
              - HIGH_WIDTH'(low_difference_s38[label_bit][LOW_WIDTH]),
          low_difference_s38[label_bit][LOW_WIDTH-1:0]
        };
      end
    end
  end

  assign psk_demapper_value_s39 = value_s39;

endmodule
