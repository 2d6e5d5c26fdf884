// Decision-directed phase detector
module jd_phase_detector
  import jd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // The pass and the flags carry fields for every unit of the symbol section
    /* verilator lint_off UNUSEDSIGNAL */
    input  rotated_pass_t      derotator_detector_pass_s0,
    input  freq_integrator_t   derotator_detector_freq_s0,
    input  frame_flags_t       frame_detector_flags_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    output phase_error_write_t detector_derotator_error_s4,
    output phase_status_t      detector_registers_status_s4,
    output logic               detector_output_phase_lock_s4
);

  // Align terms to 2^-24, the scale of a product of two Q4.12 words
  localparam int unsigned TERM_FRAC_BITS = 2 * SIGNAL_FRAC_BITS;
  localparam int unsigned TERM_WIDTH = TERM_FRAC_BITS + 6;
  localparam int unsigned SUM_WIDTH = TERM_WIDTH + 2;
  localparam int unsigned ERROR_FRAC_BITS = 7;
  localparam int unsigned ERROR_SHIFT = TERM_FRAC_BITS - ERROR_FRAC_BITS;
  localparam int unsigned DIFFERENCE_WIDTH = SIGNAL_WIDTH + 1;

  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [SUM_WIDTH-ERROR_SHIFT-1:0] shifted_t;

  localparam sum_t ROUNDING = sum_t'(1) <<< (ERROR_SHIFT - 1);
  localparam shifted_t ERROR_MAX = shifted_t'((1 << (PHASE_ERROR_WIDTH - 1)) - 1);
  localparam shifted_t ERROR_MIN = -ERROR_MAX - 1;

  typedef struct packed {
    channel_t      channel;
    symbol_count_t symbol_count;
    logic          loop_hold;
  } report_info_t;

  // Name the decision magnitudes that e1 multiplies by
  typedef enum logic [3:0] {
    LEVEL_ZERO = 4'd0,
    LEVEL_632  = 4'd1,
    LEVEL_1295 = 4'd2,
    LEVEL_1896 = 4'd3,
    LEVEL_2896 = 4'd4,
    LEVEL_3160 = 4'd5,
    LEVEL_3886 = 4'd6,
    LEVEL_4096 = 4'd7,
    LEVEL_4424 = 4'd8
  } level_e;

  logic update_s0;
  decision_mode_e decision_mode_s0;
  constellation_e constellation_s0;
  complex_t decision_s0;
  report_info_t info_s0;

  logic [4:1] update;
  report_info_t info[4:1];
  freq_integrator_t freq[4:1];

  complex_t symbol_s1;
  complex_t decision_s1;
  detector_e detector_s1;
  difference_t difference_i_s1;
  difference_t difference_q_s1;
  term_t term_first_s1;
  term_t term_second_s1;
  logic negate_first_s1;
  logic negate_second_s1;

  term_t term_first_s2;
  term_t term_second_s2;
  logic negate_first_s2;
  logic negate_second_s2;
  sum_t sum_s2;

  sum_t sum_s3;
  shifted_t shifted_s3;
  phase_error_t error_s3;

  phase_error_t error_s4;

  // Map a decision value to its magnitude
  function automatic level_e level_code(input signal_t level);
    unique case (level)
      16'sd632, -16'sd632: return LEVEL_632;
      16'sd1295, -16'sd1295: return LEVEL_1295;
      16'sd1896, -16'sd1896: return LEVEL_1896;
      16'sd2896, -16'sd2896: return LEVEL_2896;
      16'sd3160, -16'sd3160: return LEVEL_3160;
      16'sd3886, -16'sd3886: return LEVEL_3886;
      16'sd4096, -16'sd4096: return LEVEL_4096;
      16'sd4424, -16'sd4424: return LEVEL_4424;
      default: return LEVEL_ZERO;
    endcase
  endfunction

  // Multiply a component by a decision magnitude with shifts and adds
  function automatic term_t scale_by_level(input signal_t value, input level_e level);
    term_t wide;
    wide = term_t'(value);
    unique case (level)
      LEVEL_632: return (wide <<< 9) + (wide <<< 7) - (wide <<< 3);
      LEVEL_1295: return (wide <<< 10) + (wide <<< 8) + (wide <<< 4) - wide;
      LEVEL_1896: return (wide <<< 11) - (wide <<< 7) - (wide <<< 4) - (wide <<< 3);
      LEVEL_2896: return (wide <<< 11) + (wide <<< 10) - (wide <<< 7) - (wide <<< 5) - (wide <<< 4);
      LEVEL_3160: return (wide <<< 12) - (wide <<< 10) + (wide <<< 6) + (wide <<< 4) + (wide <<< 3);
      LEVEL_3886: return (wide <<< 12) - (wide <<< 8) + (wide <<< 5) + (wide <<< 4) - (wide <<< 1);
      LEVEL_4096: return wide <<< 12;
      LEVEL_4424: return (wide <<< 12) + (wide <<< 8) + (wide <<< 6) + (wide <<< 3);
      default: return '0;
    endcase
  endfunction

  // Choose the decision set
  assign update_s0 = derotator_detector_pass_s0.valid && derotator_detector_pass_s0.strobe
      && !derotator_detector_pass_s0.drain;

  always_comb begin
    constellation_s0 = CONST_QPSK;
    unique case (derotator_detector_pass_s0.configuration.constellation_mode)
      MODE_8PSK: constellation_s0 = CONST_8PSK;
      MODE_16QAM: constellation_s0 = CONST_16QAM;
      MODE_64QAM: constellation_s0 = CONST_64QAM;
      default: constellation_s0 = CONST_QPSK;
    endcase

    if (frame_detector_flags_s0.frame_lock && frame_detector_flags_s0.pilot) begin
      decision_mode_s0 = DECISION_PILOT;
    end else if (derotator_detector_pass_s0.configuration.constellation_mode == MODE_BLIND) begin
      decision_mode_s0 = DECISION_BLIND;
    end else if (derotator_detector_pass_s0.configuration.hierarchical) begin
      decision_mode_s0 = DECISION_HIERARCHICAL;
    end else begin
      decision_mode_s0 = DECISION_FULL;
    end
  end

  jd_phase_decision u_decision (
      .detector_decision_symbol_s0       (derotator_detector_pass_s0.symbol),
      .detector_decision_mode_s0         (decision_mode_s0),
      .detector_decision_constellation_s0(constellation_s0),
      .detector_decision_pilot_label_s0  (frame_detector_flags_s0.pilot_label),
      .decision_detector_point_s0        (decision_s0)
  );

  assign info_s0 = '{
          channel: derotator_detector_pass_s0.channel,
          symbol_count: derotator_detector_pass_s0.symbol_count,
          loop_hold: derotator_detector_pass_s0.loop_hold
      };

  // Carry the report fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update <= '0;
    end else begin
      update <= {update[3:1], update_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (update_s0) begin
      info[1] <= info_s0;
      freq[1] <= derotator_detector_freq_s0;
      symbol_s1 <= derotator_detector_pass_s0.symbol;
      decision_s1 <= decision_s0;
      detector_s1 <= derotator_detector_pass_s0.configuration.detector;
    end
  end

  for (genvar stage = 2; stage <= 4; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (update[stage-1]) begin
        info[stage] <= info[stage-1];
        freq[stage] <= freq[stage-1];
      end
    end
  end

  // Form the two terms of the selected detector and the signs they take
  assign difference_i_s1 = difference_t'(symbol_s1.i) - difference_t'(decision_s1.i);
  assign difference_q_s1 = difference_t'(symbol_s1.q) - difference_t'(decision_s1.q);

  always_comb begin
    unique case (detector_s1)
      DETECTOR_E1: begin
        term_first_s1 = scale_by_level(symbol_s1.q, level_code(decision_s1.i));
        term_second_s1 = scale_by_level(symbol_s1.i, level_code(decision_s1.q));
        negate_first_s1 = decision_s1.i[SIGNAL_WIDTH-1];
        negate_second_s1 = decision_s1.q[SIGNAL_WIDTH-1];
      end
      DETECTOR_E2: begin
        term_first_s1 = (difference_q_s1 == '0) ? '0 : term_t'(symbol_s1.i) <<< SIGNAL_FRAC_BITS;
        term_second_s1 = (difference_i_s1 == '0) ? '0 : term_t'(symbol_s1.q) <<< SIGNAL_FRAC_BITS;
        negate_first_s1 = difference_q_s1[DIFFERENCE_WIDTH-1];
        negate_second_s1 = difference_i_s1[DIFFERENCE_WIDTH-1];
      end
      DETECTOR_E4: begin
        term_first_s1 = (difference_q_s1 == '0) ? '0 : term_t'(decision_s1.i) <<< SIGNAL_FRAC_BITS;
        term_second_s1 = (difference_i_s1 == '0) ? '0 : term_t'(decision_s1.q) <<< SIGNAL_FRAC_BITS;
        negate_first_s1 = difference_q_s1[DIFFERENCE_WIDTH-1];
        negate_second_s1 = difference_i_s1[DIFFERENCE_WIDTH-1];
      end
      DETECTOR_E5: begin
        term_first_s1 = (symbol_s1.i == '0 || difference_q_s1 == '0) ? '0
            : term_t'(1) <<< TERM_FRAC_BITS;
        term_second_s1 = (symbol_s1.q == '0 || difference_i_s1 == '0) ? '0
            : term_t'(1) <<< TERM_FRAC_BITS;
        negate_first_s1 = symbol_s1.i[SIGNAL_WIDTH-1] ^ difference_q_s1[DIFFERENCE_WIDTH-1];
        negate_second_s1 = symbol_s1.q[SIGNAL_WIDTH-1] ^ difference_i_s1[DIFFERENCE_WIDTH-1];
      end
      default: begin
        term_first_s1 = (symbol_s1.i == '0) ? '0 : term_t'(difference_q_s1) <<< SIGNAL_FRAC_BITS;
        term_second_s1 = (symbol_s1.q == '0) ? '0 : term_t'(difference_i_s1) <<< SIGNAL_FRAC_BITS;
        negate_first_s1 = symbol_s1.i[SIGNAL_WIDTH-1];
        negate_second_s1 = symbol_s1.q[SIGNAL_WIDTH-1];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (update[1]) begin
      term_first_s2 <= term_first_s1;
      term_second_s2 <= term_second_s1;
      negate_first_s2 <= negate_first_s1;
      negate_second_s2 <= negate_second_s1;
    end
  end

  // Subtract the terms and add half an error LSB
  assign sum_s2 = (negate_first_s2 ? -sum_t'(term_first_s2) : sum_t'(term_first_s2))
      - (negate_second_s2 ? -sum_t'(term_second_s2) : sum_t'(term_second_s2)) + ROUNDING;

  always_ff @(posedge clk) begin
    if (update[2]) begin
      sum_s3 <= sum_s2;
    end
  end

  // Drop to the error word and clamp
  assign shifted_s3 = shifted_t'(sum_s3 >>> ERROR_SHIFT);

  always_comb begin
    error_s3 = phase_error_t'(shifted_s3);
    if (shifted_s3 > ERROR_MAX) begin
      error_s3 = phase_error_t'(ERROR_MAX);
    end else if (shifted_s3 < ERROR_MIN) begin
      error_s3 = phase_error_t'(ERROR_MIN);
    end
  end

  always_ff @(posedge clk) begin
    if (update[3]) begin
      error_s4 <= error_s3;
    end
  end

  assign detector_derotator_error_s4 = '{
          valid: update[4],
          channel: info[4].channel,
          symbol_count: info[4].symbol_count,
          error: error_s4
      };

  assign detector_registers_status_s4 = '{
          valid: update[4],
          channel: info[4].channel,
          loop_hold: info[4].loop_hold,
          error: error_s4,
          freq: FREQ_STATUS_WIDTH'(freq[4])
      };

  // Report no phase lock until a lock detector exists
  assign detector_output_phase_lock_s4 = 1'b0;

endmodule
