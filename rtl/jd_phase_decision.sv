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
            level_i = qam16_level(magnitude_i);
            level_q = qam16_level(magnitude_q);
          end
          CONST_64QAM: begin
            level_i = qam64_level(magnitude_i);
            level_q = qam64_level(magnitude_q);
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
