// Constellation classifier
module jd_classifier
  import jd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // Only the channel and the symbol of the pass are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  rotated_pass_t     derotator_class_pass_s10,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              frame_class_window_s10,
    input  logic              frame_class_first_s10,
    input  logic              frame_class_verdict_s10,
    input  constellation_e    frame_class_kept_s10,
    input  logic              frame_class_known_s10,
    input  union_classifier_t bank_class_data_s10,
    output logic              class_bank_write_s14,
    output union_classifier_t class_bank_data_s14,
    output class_event_t      class_regs_event_s14
);

  localparam int unsigned TURN_WIDTH = SIGNAL_WIDTH + 14;
  localparam int unsigned TURN_SHIFT = SIGNAL_FRAC_BITS;
  localparam int unsigned DIFFERENCE_WIDTH = SIGNAL_WIDTH + 1;
  localparam int unsigned NUMERATOR_WIDTH = DIFFERENCE_WIDTH + 1;
  localparam int unsigned ERROR_SHIFT = 7;
  localparam int unsigned MAGNITUDE_WIDTH = CLASS_ERROR_WIDTH - 1;
  localparam int unsigned SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;
  localparam int unsigned SQUARE_TABLE_SIZE = 1 << MAGNITUDE_WIDTH;

  typedef logic signed [TURN_WIDTH-1:0] turn_t;
  typedef logic signed [DIFFERENCE_WIDTH-1:0] difference_t;
  typedef logic signed [NUMERATOR_WIDTH-1:0] numerator_t;
  typedef logic [SQUARE_WIDTH-1:0] square_t;
  typedef square_t square_table_t[SQUARE_TABLE_SIZE];

  typedef struct packed {
    difference_t i;
    difference_t q;
  } difference_pair_t;

  typedef struct packed {
    logic negative;
    logic zero;
  } sign_t;

  typedef struct packed {
    numerator_t q;
    numerator_t i;
  } term_pair_t;

  localparam turn_t TURN_ROUNDING = turn_t'(1) <<< (TURN_SHIFT - 1);
  localparam turn_t SIGNAL_MAX = turn_t'((1 << (SIGNAL_WIDTH - 1)) - 1);
  localparam turn_t SIGNAL_MIN = -SIGNAL_MAX - turn_t'(1);
  localparam numerator_t NUMERATOR_ROUNDING = numerator_t'(1) <<< (ERROR_SHIFT - 1);
  localparam numerator_t ERROR_MAX = numerator_t'(CLASS_ERROR_LIMIT);
  localparam numerator_t ERROR_MIN = -ERROR_MAX;

  // Squares of the error magnitudes, built at elaboration
  function automatic square_table_t square_table();
    square_table_t table_value;
    for (int magnitude = 0; magnitude < SQUARE_TABLE_SIZE; magnitude++) begin
      table_value[magnitude] = square_t'(magnitude * magnitude);
    end
    return table_value;
  endfunction

  localparam square_table_t SQUARES = square_table();

  logic [13:11] window_pipe;
  logic [13:11] first_pipe;

  turn_t cos_i_s10;
  turn_t sin_q_s10;
  turn_t sin_i_s10;
  turn_t cos_q_s10;
  turn_t turned_i_s10;
  turn_t turned_q_s10;
  complex_t turned_s10;
  complex_t turned_s11;

  complex_t [CLASS_CANDIDATES-1:0] decision_s11;
  difference_pair_t [CLASS_CANDIDATES-1:0] difference_s11;
  sign_t sign_i_s11;
  sign_t sign_q_s11;
  term_pair_t [CLASS_CANDIDATES-1:0] term_s11;
  numerator_t carry_s11;
  term_pair_t [CLASS_CANDIDATES-1:0] term_s12;
  numerator_t carry_s12;

  numerator_t [CLASS_CANDIDATES-1:0] numerator_rounded_s12;
  numerator_t [CLASS_CANDIDATES-1:0] shifted_s12;
  class_error_t [CLASS_CANDIDATES-1:0] error_s12;
  class_error_t [CLASS_CANDIDATES-1:0] error_s13;

  class_sums_t [CLASS_CANDIDATES-1:0] sums_s11;
  class_sums_t [CLASS_CANDIDATES-1:0] sums_s12;
  class_sums_t [CLASS_CANDIDATES-1:0] sums_s13;
  class_sums_t [CLASS_CANDIDATES-1:0] sums_next_s13;
  class_sums_t [CLASS_CANDIDATES-1:0] sums_s14;
  logic window_write_s14;

  logic verdict_write_s14;
  class_verdict_word_t verdict_s14;

  // Multiply by cos and sin of 6 degrees (4074 and 428) with shifts and adds
  function automatic turn_t times_cos(input signal_t value);
    turn_t wide;
    wide = turn_t'(value);
    return (wide <<< 12) - (wide <<< 4) - (wide <<< 2) - (wide <<< 1);
  endfunction

  function automatic turn_t times_sin(input signal_t value);
    turn_t wide;
    wide = turn_t'(value);
    return (wide <<< 9) - (wide <<< 6) - (wide <<< 4) - (wide <<< 2);
  endfunction

  function automatic signal_t round_turn(input turn_t value);
    turn_t shifted;
    shifted = (value + TURN_ROUNDING) >>> TURN_SHIFT;
    if (shifted > SIGNAL_MAX) return signal_t'(SIGNAL_MAX);
    if (shifted < SIGNAL_MIN) return signal_t'(SIGNAL_MIN);
    return signal_t'(shifted);
  endfunction

  function automatic sign_t sign_of(input signal_t value);
    return '{negative: value[SIGNAL_WIDTH-1], zero: value == '0};
  endfunction

  // Apply sgn(s) to a difference as a one's complement, leaving the +1 to the carry
  function automatic numerator_t signed_term(input sign_t sign, input difference_t value);
    if (sign.zero) return '0;
    return numerator_t'(value) ^ {NUMERATOR_WIDTH{sign.negative}};
  endfunction

  function automatic numerator_t sign_carry(input sign_t sign);
    logic carry;
    carry = sign.negative & !sign.zero;
    return numerator_t'(carry);
  endfunction

  function automatic logic [MAGNITUDE_WIDTH-1:0] error_magnitude(input class_error_t value);
    return value[CLASS_ERROR_WIDTH-1] ? MAGNITUDE_WIDTH'(-value) : MAGNITUDE_WIDTH'(value);
  endfunction

  // Carry the window passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pipe <= '0;
      first_pipe  <= '0;
    end else begin
      window_pipe <= {window_pipe[12:11], frame_class_window_s10};
      first_pipe  <= {first_pipe[12:11], frame_class_window_s10 & frame_class_first_s10};
    end
  end

  // Turn the symbol by +6 degrees
  assign cos_i_s10 = times_cos(derotator_class_pass_s10.symbol.i);
  assign sin_q_s10 = times_sin(derotator_class_pass_s10.symbol.q);
  assign sin_i_s10 = times_sin(derotator_class_pass_s10.symbol.i);
  assign cos_q_s10 = times_cos(derotator_class_pass_s10.symbol.q);
  assign turned_i_s10 = cos_i_s10 - sin_q_s10;
  assign turned_q_s10 = sin_i_s10 + cos_q_s10;
  assign turned_s10.i = round_turn(turned_i_s10);
  assign turned_s10.q = round_turn(turned_q_s10);

  always_ff @(posedge clk) begin
    if (frame_class_window_s10) begin
      turned_s11 <= turned_s10;
      sums_s11   <= bank_class_data_s10.sums;
    end
  end

  // Decide each candidate with the phase detector's full decisions
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_decision
    jd_phase_decision u_decision (
        .detector_decision_symbol_s0       (turned_s11),
        .detector_decision_mode_s0         (DECISION_FULL),
        .detector_decision_constellation_s0(constellation_e'(k)),
        .detector_decision_pilot_label_s0  (2'd0),
        .decision_detector_point_s0        (decision_s11[k])
    );

    assign difference_s11[k].i = difference_t'(turned_s11.i) - difference_t'(decision_s11[k].i);
    assign difference_s11[k].q = difference_t'(turned_s11.q) - difference_t'(decision_s11[k].q);
  end

  // Take the signs of the turned symbol for e3
  assign sign_i_s11 = sign_of(turned_s11.i);
  assign sign_q_s11 = sign_of(turned_s11.q);
  assign carry_s11  = NUMERATOR_ROUNDING + sign_carry(sign_i_s11) - sign_carry(sign_q_s11);

  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_term
    assign term_s11[k].q = signed_term(sign_i_s11, difference_s11[k].q);
    assign term_s11[k].i = signed_term(sign_q_s11, difference_s11[k].i);
  end

  always_ff @(posedge clk) begin
    if (window_pipe[11]) begin
      term_s12  <= term_s11;
      carry_s12 <= carry_s11;
      sums_s12  <= sums_s11;
    end
  end

  // Form the e3 errors in units of 1/32, rounded and clamped
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_error
    assign numerator_rounded_s12[k] = term_s12[k].q - term_s12[k].i + carry_s12;
    assign shifted_s12[k] = numerator_rounded_s12[k] >>> ERROR_SHIFT;
    assign error_s12[k] = (shifted_s12[k] > ERROR_MAX) ? class_error_t'(ERROR_MAX)
        : (shifted_s12[k] < ERROR_MIN) ? class_error_t'(ERROR_MIN)
        : class_error_t'(shifted_s12[k]);
  end

  always_ff @(posedge clk) begin
    if (window_pipe[12]) begin
      error_s13 <= error_s12;
      sums_s13  <= sums_s12;
    end
  end

  // Add the errors and their squares, loading the sums on the first pass
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_sum
    always_comb begin
      class_sums_t base;
      base = first_pipe[13] ? '0 : sums_s13[k];
      sums_next_s13[k].error_sum = base.error_sum + CLASS_SUM_WIDTH'(error_s13[k]);
      sums_next_s13[k].square_sum = base.square_sum +
          CLASS_SQUARE_WIDTH'(SQUARES[error_magnitude(error_s13[k])]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_write_s14 <= 1'b0;
    end else begin
      window_write_s14 <= window_pipe[13];
    end
  end

  always_ff @(posedge clk) begin
    if (window_pipe[13]) begin
      sums_s14 <= sums_next_s13;
    end
  end

  // Score the final sums on the verdict pass
  jd_classifier_score u_score (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .class_score_verdict_s10(frame_class_verdict_s10),
      .class_score_channel_s10(derotator_class_pass_s10.channel),
      .class_score_kept_s10   (frame_class_kept_s10),
      .class_score_known_s10  (frame_class_known_s10),
      .class_score_sums_s10   (bank_class_data_s10.sums),
      .score_class_write_s14  (verdict_write_s14),
      .score_class_verdict_s14(verdict_s14),
      .score_class_event_s14  (class_regs_event_s14)
  );

  // Write the sums or the verdict
  assign class_bank_write_s14 = window_write_s14 | verdict_write_s14;

  always_comb begin
    class_bank_data_s14 = '0;
    if (verdict_write_s14) begin
      class_bank_data_s14.verdict = verdict_s14;
    end else begin
      class_bank_data_s14.sums = sums_s14;
    end
  end

endmodule
