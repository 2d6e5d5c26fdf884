// Phase detector decisions
module jd_phase_decision
  import jd_pkg::*;
(
    input  complex_t             detector_decision_symbol_s0,
    input  decision_mode_e       detector_decision_mode_s0,
    input  constellation_e       detector_decision_constellation_s0,
    input  logic           [1:0] detector_decision_pilot_label_s0,
    output complex_t             decision_detector_point_s0
);

  localparam int unsigned MAGNITUDE_WIDTH = SIGNAL_WIDTH + 1;
  localparam int unsigned SECTOR_WIDTH = MAGNITUDE_WIDTH + 7;

  typedef logic [MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic [SECTOR_WIDTH-1:0] sector_t;

  // Place levels and thresholds at k * 4096 / sqrt(2), sqrt(10) or sqrt(42), rounded
  localparam signal_t QPSK_LEVEL = 16'sd2896;
  localparam signal_t PSK_AXIS_LEVEL = 16'sd4096;
  localparam magnitude_t QAM16_THRESHOLD = 17'd2591;
  localparam signal_t QAM16_INNER = 16'sd1295;
  localparam signal_t QAM16_OUTER = 16'sd3886;
  localparam magnitude_t QAM64_THRESHOLD_2 = 17'd1264;
  localparam magnitude_t QAM64_THRESHOLD_4 = 17'd2528;
  localparam magnitude_t QAM64_THRESHOLD_6 = 17'd3792;
  localparam signal_t QAM64_LEVEL_1 = 16'sd632;
  localparam signal_t QAM64_LEVEL_3 = 16'sd1896;
  localparam signal_t QAM64_LEVEL_5 = 16'sd3160;
  localparam signal_t QAM64_LEVEL_7 = 16'sd4424;

  // Hierarchical 16-QAM regions at 2, 2.23 and 3.3 in 16-QAM units
  localparam magnitude_t HIER16_INNER = 17'd2591;
  localparam magnitude_t HIER16_SQUARE = 17'd2888;
  localparam magnitude_t HIER16_OUTER = 17'd4274;
  localparam signal_t HIER16_MIDDLE_LEVEL = 16'sd2591;
  localparam signal_t HIER16_AXIS_LEVEL = 16'sd4096;

  // Nested 64-QAM blocks at 4 and 7 in 64-QAM units
  localparam magnitude_t NEST64_BLOCK = 17'd2528;
  localparam magnitude_t NEST64_OUTER = 17'd4424;
  localparam signal_t NEST64_INNER_CENTRE = 16'sd1264;
  localparam signal_t NEST64_OUTER_CENTRE = 16'sd3792;
  localparam signal_t NEST64_MIDDLE_LEVEL = 16'sd2528;
  localparam signal_t NEST64_AXIS_LEVEL = 16'sd3997;

  // Fine windows, a residual strictly between 0.5 and 1.5 on either side of a centre
  localparam magnitude_t WINDOW_1_LOW = 17'd316;
  localparam magnitude_t WINDOW_1_HIGH = 17'd948;
  localparam magnitude_t WINDOW_3_LOW = 17'd1580;
  localparam magnitude_t WINDOW_3_HIGH = 17'd2212;
  localparam magnitude_t WINDOW_5_LOW = 17'd2844;
  localparam magnitude_t WINDOW_5_HIGH = 17'd3476;
  localparam magnitude_t WINDOW_7_LOW = 17'd4108;
  localparam magnitude_t WINDOW_7_HIGH = 17'd4740;

  typedef struct packed {
    logic in_low;
    logic in_high;
  } window_t;

  logic negative_i;
  logic negative_q;
  magnitude_t magnitude_i;
  magnitude_t magnitude_q;
  sector_t scaled_i;
  sector_t scaled_q;
  sector_t tangent_i;
  sector_t tangent_q;
  signal_t level_i;
  signal_t level_q;
  logic point_negative_i;
  logic point_negative_q;
  signal_t hier16_i;
  signal_t hier16_q;
  signal_t nest64_i;
  signal_t nest64_q;

  function automatic signal_t qam16_level(input magnitude_t magnitude);
    return (magnitude < QAM16_THRESHOLD) ? QAM16_INNER : QAM16_OUTER;
  endfunction

  function automatic signal_t qam64_level(input magnitude_t magnitude);
    if (magnitude < QAM64_THRESHOLD_2) return QAM64_LEVEL_1;
    if (magnitude < QAM64_THRESHOLD_4) return QAM64_LEVEL_3;
    if (magnitude < QAM64_THRESHOLD_6) return QAM64_LEVEL_5;
    return QAM64_LEVEL_7;
  endfunction

  // Place a magnitude in the fine windows of the inner or the outer block
  function automatic window_t fine_window(input magnitude_t magnitude, input logic outer_block);
    window_t window;
    if (outer_block) begin
      window.in_low  = (magnitude > WINDOW_5_LOW) && (magnitude < WINDOW_5_HIGH);
      window.in_high = (magnitude > WINDOW_7_LOW) && (magnitude < WINDOW_7_HIGH);
    end else begin
      window.in_low  = (magnitude > WINDOW_1_LOW) && (magnitude < WINDOW_1_HIGH);
      window.in_high = (magnitude > WINDOW_3_LOW) && (magnitude < WINDOW_3_HIGH);
    end
    return window;
  endfunction

  // Split each component into sign and magnitude
  assign negative_i = detector_decision_symbol_s0.i[SIGNAL_WIDTH-1];
  assign negative_q = detector_decision_symbol_s0.q[SIGNAL_WIDTH-1];
  assign magnitude_i = negative_i ? magnitude_t'(-detector_decision_symbol_s0.i)
      : magnitude_t'(detector_decision_symbol_s0.i);
  assign magnitude_q = negative_q ? magnitude_t'(-detector_decision_symbol_s0.q)
      : magnitude_t'(detector_decision_symbol_s0.q);

  // Compare against tan(22.5 degrees) as 53/128 for the 8PSK sectors
  assign scaled_i = sector_t'(magnitude_i) << 7;
  assign scaled_q = sector_t'(magnitude_q) << 7;
  assign tangent_i = (sector_t'(magnitude_i) << 5) + (sector_t'(magnitude_i) << 4)
      + (sector_t'(magnitude_i) << 2) + sector_t'(magnitude_i);
  assign tangent_q = (sector_t'(magnitude_q) << 5) + (sector_t'(magnitude_q) << 4)
      + (sector_t'(magnitude_q) << 2) + sector_t'(magnitude_q);

  // Decide the hierarchical 16-QAM regions
  always_comb begin
    logic inner_i;
    logic inner_q;
    logic square_i;
    logic square_q;
    logic outer_i;
    logic outer_q;
    inner_i  = magnitude_i < HIER16_INNER;
    inner_q  = magnitude_q < HIER16_INNER;
    square_i = magnitude_i < HIER16_SQUARE;
    square_q = magnitude_q < HIER16_SQUARE;
    outer_i  = magnitude_i >= HIER16_OUTER;
    outer_q  = magnitude_q >= HIER16_OUTER;
    if (inner_i && inner_q) begin
      hier16_i = QAM16_INNER;
      hier16_q = QAM16_INNER;
    end else if ((outer_i && inner_q) || (inner_i && outer_q)) begin
      hier16_i = HIER16_MIDDLE_LEVEL;
      hier16_q = HIER16_MIDDLE_LEVEL;
    end else if (!outer_i && square_q && !inner_i) begin
      hier16_i = HIER16_AXIS_LEVEL;
      hier16_q = '0;
    end else if ((inner_i && !outer_q) || (square_i && !square_q && !outer_q)) begin
      hier16_i = '0;
      hier16_q = HIER16_AXIS_LEVEL;
    end else begin
      hier16_i = QAM16_OUTER;
      hier16_q = QAM16_OUTER;
    end
  end

  // Decide the nested 64-QAM blocks and refine inside the fine windows
  always_comb begin
    logic block_i;
    logic block_q;
    logic edge_i;
    logic edge_q;
    window_t window_i;
    window_t window_q;
    block_i  = magnitude_i >= NEST64_BLOCK;
    block_q  = magnitude_q >= NEST64_BLOCK;
    edge_i   = magnitude_i >= NEST64_OUTER;
    edge_q   = magnitude_q >= NEST64_OUTER;
    window_i = fine_window(magnitude_i, block_i);
    window_q = fine_window(magnitude_q, block_q);
    if (block_i == block_q) begin
      if ((window_i.in_low || window_i.in_high) && (window_q.in_low || window_q.in_high)) begin
        nest64_i = block_i ? (window_i.in_high ? QAM64_LEVEL_7 : QAM64_LEVEL_5)
            : (window_i.in_high ? QAM64_LEVEL_3 : QAM64_LEVEL_1);
        nest64_q = block_q ? (window_q.in_high ? QAM64_LEVEL_7 : QAM64_LEVEL_5)
            : (window_q.in_high ? QAM64_LEVEL_3 : QAM64_LEVEL_1);
      end else begin
        nest64_i = block_i ? NEST64_OUTER_CENTRE : NEST64_INNER_CENTRE;
        nest64_q = nest64_i;
      end
    end else if (edge_i || edge_q) begin
      nest64_i = NEST64_MIDDLE_LEVEL;
      nest64_q = NEST64_MIDDLE_LEVEL;
    end else if (block_i) begin
      nest64_i = NEST64_AXIS_LEVEL;
      nest64_q = '0;
    end else begin
      nest64_i = '0;
      nest64_q = NEST64_AXIS_LEVEL;
    end
  end

  // Pick the decision magnitude per axis
  always_comb begin
    level_i = QPSK_LEVEL;
    level_q = QPSK_LEVEL;
    point_negative_i = negative_i;
    point_negative_q = negative_q;
    unique case (detector_decision_mode_s0)
      DECISION_PILOT: begin
        point_negative_i = detector_decision_pilot_label_s0[0];
        point_negative_q = detector_decision_pilot_label_s0[1];
      end
      DECISION_BLIND: begin
      end
      default: begin
        unique case (detector_decision_constellation_s0)
          CONST_8PSK: begin
            if (scaled_q < tangent_i) begin
              level_i = PSK_AXIS_LEVEL;
              level_q = '0;
            end else if (scaled_i < tangent_q) begin
              level_i = '0;
              level_q = PSK_AXIS_LEVEL;
            end
          end
          CONST_16QAM: begin
            if (detector_decision_mode_s0 == DECISION_HIERARCHICAL) begin
              level_i = hier16_i;
              level_q = hier16_q;
            end else begin
              level_i = qam16_level(magnitude_i);
              level_q = qam16_level(magnitude_q);
            end
          end
          CONST_64QAM: begin
            if (detector_decision_mode_s0 == DECISION_HIERARCHICAL) begin
              level_i = nest64_i;
              level_q = nest64_q;
            end else begin
              level_i = qam64_level(magnitude_i);
              level_q = qam64_level(magnitude_q);
            end
          end
          default: begin
          end
        endcase
      end
    endcase
  end

  // Apply the signs
  assign decision_detector_point_s0.i = point_negative_i ? -level_i : level_i;
  assign decision_detector_point_s0.q = point_negative_q ? -level_q : level_q;

endmodule
