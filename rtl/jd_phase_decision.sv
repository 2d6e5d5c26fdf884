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

  // Nested 64-QAM rings, limits at 0.99 times the midpoints between radii in 64-QAM units
  localparam int unsigned RING_COUNT = 9;
  localparam int unsigned RING_WIDTH = $clog2(RING_COUNT);
  localparam int unsigned RADIUS_SHIFT = 9;
  localparam int unsigned RADIUS_WIDTH = MAGNITUDE_WIDTH + RADIUS_SHIFT + 1;

  typedef logic [RING_WIDTH-1:0] ring_t;
  typedef logic [RADIUS_WIDTH-1:0] radius_t;
  typedef magnitude_t ring_limits_t[RING_COUNT-1];

  localparam ring_limits_t RING_LIMITS = '{
      17'd1432,
      17'd2318,
      17'd2924,
      17'd3421,
      17'd4038,
      17'd4597,
      17'd5076,
      17'd5791
  };

  // Name the axis sector of each ring
  typedef enum logic [1:0] {
    SECTOR_NONE = 2'd0,
    SECTOR_THIN = 2'd1,
    SECTOR_HALF = 2'd2,
    SECTOR_WIDE = 2'd3
  } sector_e;

  typedef struct packed {
    sector_e sector;
    signal_t axis_level;
    signal_t diagonal_level;
  } ring_decision_t;

  typedef ring_decision_t ring_table_t[RING_COUNT];

  // Place axis levels at the ring radius and diagonal levels at the mean of the ring point
  localparam ring_table_t RING_DECISIONS = '{
      '{sector: SECTOR_NONE, axis_level: 16'sd0, diagonal_level: 16'sd632},
      '{sector: SECTOR_WIDE, axis_level: 16'sd1999, diagonal_level: 16'sd1264},
      '{sector: SECTOR_NONE, axis_level: 16'sd0, diagonal_level: 16'sd1896},
      '{sector: SECTOR_WIDE, axis_level: 16'sd3223, diagonal_level: 16'sd1896},
      '{sector: SECTOR_THIN, axis_level: 16'sd3685, diagonal_level: 16'sd2528},
      '{sector: SECTOR_HALF, axis_level: 16'sd4469, diagonal_level: 16'sd3160},
      '{sector: SECTOR_THIN, axis_level: 16'sd4813, diagonal_level: 16'sd3160},
      '{sector: SECTOR_THIN, axis_level: 16'sd5437, diagonal_level: 16'sd3792},
      '{sector: SECTOR_NONE, axis_level: 16'sd0, diagonal_level: 16'sd4424}
  };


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
  logic i_larger;
  magnitude_t larger;
  magnitude_t smaller;
  radius_t radius;
  ring_t ring;
  ring_decision_t ring_decision;
  logic in_axis_sector;

  function automatic signal_t qam16_level(input magnitude_t magnitude);
    return (magnitude < QAM16_THRESHOLD) ? QAM16_INNER : QAM16_OUTER;
  endfunction

  function automatic signal_t qam64_level(input magnitude_t magnitude);
    if (magnitude < QAM64_THRESHOLD_2) return QAM64_LEVEL_1;
    if (magnitude < QAM64_THRESHOLD_4) return QAM64_LEVEL_3;
    if (magnitude < QAM64_THRESHOLD_6) return QAM64_LEVEL_5;
    return QAM64_LEVEL_7;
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

  // Order the magnitudes, I taking the larger side on a tie
  assign i_larger = magnitude_i >= magnitude_q;
  assign larger   = i_larger ? magnitude_i : magnitude_q;
  assign smaller  = i_larger ? magnitude_q : magnitude_i;

  // Estimate the radius as the largest projection on 0, 22.5 and 45 degrees, in units of 2^-9
  always_comb begin
    radius_t axial;
    radius_t tilted;
    radius_t diagonal;
    radius_t sum;
    axial = radius_t'(larger) << RADIUS_SHIFT;
    tilted = (radius_t'(larger) << 9) - (radius_t'(larger) << 5) - (radius_t'(larger) << 3)
        + radius_t'(larger) + (radius_t'(smaller) << 7) + (radius_t'(smaller) << 6)
        + (radius_t'(smaller) << 2);
    sum = radius_t'(larger) + radius_t'(smaller);
    diagonal = (sum << 8) + (sum << 6) + (sum << 5) + (sum << 3) + (sum << 1);
    radius = axial;
    if (tilted > radius) begin
      radius = tilted;
    end
    if (diagonal > radius) begin
      radius = diagonal;
    end
  end

  // Count the ring limits at or below the radius
  always_comb begin
    ring = '0;
    for (int limit = 0; limit < RING_COUNT - 1; limit++) begin
      if (radius >= (radius_t'(RING_LIMITS[limit]) << RADIUS_SHIFT)) begin
        ring = ring_t'(limit + 1);
      end
    end
  end

  // Select the ring's entry with one comparison per entry, so that no read can pass the end
  // of the table when the 4-bit ring holds a value above 8, which the count never gives
  always_comb begin
    ring_decision = '0;
    for (int entry = 0; entry < RING_COUNT; entry++) begin
      if (ring == ring_t'(entry)) begin
        ring_decision = ring_decision | RING_DECISIONS[entry];
      end
    end
  end

  // Test the axis sector of the ring
  always_comb begin
    unique case (ring_decision.sector)
      SECTOR_THIN: in_axis_sector = (sector_t'(smaller) << 5) < sector_t'(larger);
      SECTOR_HALF: in_axis_sector = (sector_t'(smaller) << 1) < sector_t'(larger);
      SECTOR_WIDE:
      in_axis_sector = (sector_t'(smaller) << 2) < ((sector_t'(larger) << 1) + sector_t'(larger));
      default: in_axis_sector = 1'b0;
    endcase
  end

  // Place the nested decision on the axis or the diagonal
  always_comb begin
    signal_t large_level;
    signal_t small_level;
    if (in_axis_sector) begin
      large_level = ring_decision.axis_level;
      small_level = '0;
    end else begin
      large_level = ring_decision.diagonal_level;
      small_level = ring_decision.diagonal_level;
    end
    nest64_i = i_larger ? large_level : small_level;
    nest64_q = i_larger ? small_level : large_level;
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
