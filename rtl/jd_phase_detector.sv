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
    output logic               detector_output_phase_lock_s4,
    output lock_event_t        detector_registers_lock_s5,
    output iq_signs_t          detector_frame_iq_s2,
    output logic               detector_frame_settled_s4,
    input  channel_clear_t     ingress_ctx_clear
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

  localparam int unsigned SCALE_SHIFT = 3;
  localparam int unsigned SCALED_ERROR_SHIFT = ERROR_SHIFT + SCALE_SHIFT;
  localparam sum_t ROUNDING = sum_t'(1) <<< (ERROR_SHIFT - 1);
  localparam sum_t SCALED_ROUNDING = sum_t'(1) <<< (SCALED_ERROR_SHIFT - 1);
  localparam shifted_t ERROR_MAX = shifted_t'((1 << (PHASE_ERROR_WIDTH - 1)) - 1);
  localparam shifted_t ERROR_MIN = -ERROR_MAX - 1;
  localparam shifted_t LOOP_ERROR_MAX = shifted_t'(LOOP_ERROR_LIMIT);

  typedef struct packed {
    channel_t      channel;
    symbol_count_t symbol_count;
    logic          loop_hold;
    logic          coast;
    logic          locked;
  } report_info_t;

  typedef struct packed {
    term_t first;
    term_t second;
    logic  negate_first;
    logic  negate_second;
  } terms_t;

  typedef struct packed {
    logic zero;
    logic negative;
  } sign_t;

  typedef struct packed {
    iq_pair_t real_part;
    iq_pair_t imaginary_part;
  } sign_pair_t;

  // Name the decision magnitudes that e1 multiplies by
  typedef enum logic [4:0] {
    LEVEL_ZERO = 5'd0,
    LEVEL_632  = 5'd1,
    LEVEL_1295 = 5'd2,
    LEVEL_1896 = 5'd3,
    LEVEL_2896 = 5'd4,
    LEVEL_3160 = 5'd5,
    LEVEL_3886 = 5'd6,
    LEVEL_4096 = 5'd7,
    LEVEL_4424 = 5'd8,
    LEVEL_1264 = 5'd9,
    LEVEL_2528 = 5'd10,
    LEVEL_2591 = 5'd11,
    LEVEL_3792 = 5'd12,
    LEVEL_1999 = 5'd13,
    LEVEL_3223 = 5'd14,
    LEVEL_3685 = 5'd15,
    LEVEL_4469 = 5'd16,
    LEVEL_4813 = 5'd17,
    LEVEL_5437 = 5'd18
  } level_e;

  logic update_s0;
  decision_mode_e decision_mode_s0;
  constellation_e constellation_s0;
  constellation_e constellation_full_s0;
  complex_t decision_s0;
  complex_t decision_full_s0;
  logic hierarchical_s0;
  logic pilot_s0;
  logic blind_s0;
  logic classified_s0;
  logic coast_s0;
  logic unlocked_blind_s0;
  detector_e detector_s0;
  logic scaled_s0;
  logic psk8_s0;
  signal_t axis_level_s0;
  report_info_t info_s0;
  logic locked_s1;

  logic [4:1] update;
  report_info_t info[4:1];
  freq_integrator_t freq[4:1];

  complex_t symbol_s1;
  complex_t decision_s1;
  complex_t decision_e3_s1;
  complex_t decision_full_s1;
  logic psk8_s1;
  signal_t axis_level_s1;
  signal_t axis_negative_s1;
  logic hierarchical_s1;
  detector_e detector_s1;
  logic scaled_s1;
  terms_t terms_s1;
  terms_t terms_full_s1;
  terms_t terms_e3_s1;
  terms_t terms_e3_full_s1;
  sign_pair_t pair_s1;
  sign_pair_t pair_s2;

  terms_t terms_s2;
  terms_t terms_e3_s2;
  logic scaled_s2;
  sum_t sum_s2;
  sum_t sum_e3_s2;

  sum_t sum_s3;
  sum_t sum_e3_s3;
  logic scaled_s3;
  shifted_t shifted_s3;
  shifted_t shifted_e3_s3;
  phase_error_t error_s3;
  phase_error_t error_e3_s3;
  loop_error_t loop_error_s3;

  phase_error_t error_s4;
  loop_error_t loop_error_s4;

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
      16'sd1264, -16'sd1264: return LEVEL_1264;
      16'sd2528, -16'sd2528: return LEVEL_2528;
      16'sd2591, -16'sd2591: return LEVEL_2591;
      16'sd3792, -16'sd3792: return LEVEL_3792;
      16'sd1999, -16'sd1999: return LEVEL_1999;
      16'sd3223, -16'sd3223: return LEVEL_3223;
      16'sd3685, -16'sd3685: return LEVEL_3685;
      16'sd4469, -16'sd4469: return LEVEL_4469;
      16'sd4813, -16'sd4813: return LEVEL_4813;
      16'sd5437, -16'sd5437: return LEVEL_5437;
      default: return LEVEL_ZERO;
    endcase
  endfunction

  // Round 4096 x 2^(k/4) for the power target's half octaves k
  function automatic signal_t axis_level(input power_level_t level);
    signal_t value;
    unique case (level)
      -5'sd8:  value = 16'sd1024;
      -5'sd7:  value = 16'sd1218;
      -5'sd6:  value = 16'sd1448;
      -5'sd5:  value = 16'sd1722;
      -5'sd4:  value = 16'sd2048;
      -5'sd3:  value = 16'sd2435;
      -5'sd2:  value = 16'sd2896;
      -5'sd1:  value = 16'sd3444;
      5'sd1:   value = 16'sd4871;
      5'sd2:   value = 16'sd5793;
      5'sd3:   value = 16'sd6889;
      5'sd4:   value = 16'sd8192;
      5'sd5:   value = 16'sd9742;
      5'sd6:   value = 16'sd11585;
      5'sd7:   value = 16'sd13777;
      5'sd8:   value = 16'sd16384;
      default: value = 16'sd4096;
    endcase
    return value;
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
      LEVEL_1264: return (wide <<< 10) + (wide <<< 8) - (wide <<< 4);
      LEVEL_2528: return (wide <<< 11) + (wide <<< 9) - (wide <<< 5);
      LEVEL_2591: return (wide <<< 11) + (wide <<< 9) + (wide <<< 5) - wide;
      LEVEL_3792: return (wide <<< 12) - (wide <<< 8) - (wide <<< 5) - (wide <<< 4);
      LEVEL_1999: return (wide <<< 11) - (wide <<< 5) - (wide <<< 4) - wide;
      LEVEL_3223:
      return (wide <<< 11) + (wide <<< 10) + (wide <<< 7) + (wide <<< 4) + (wide <<< 3) - wide;
      LEVEL_3685:
      return (wide <<< 12) - (wide <<< 9) + (wide <<< 6) + (wide <<< 5) + (wide <<< 2) + wide;
      LEVEL_4469:
      return (wide <<< 12) + (wide <<< 8) + (wide <<< 7) - (wide <<< 4) + (wide <<< 2) + wide;
      LEVEL_4813:
      return (wide <<< 12) + (wide <<< 9) + (wide <<< 8) - (wide <<< 6) + (wide <<< 4) - (wide <<< 1) - wide;
      LEVEL_5437:
      return (wide <<< 12) + (wide <<< 10) + (wide <<< 8) + (wide <<< 6) - (wide <<< 1) - wide;
      default: return '0;
    endcase
  endfunction

  // Choose the decision set
  assign update_s0 = derotator_detector_pass_s0.valid && derotator_detector_pass_s0.strobe
      && !derotator_detector_pass_s0.drain;
  assign pilot_s0 = frame_detector_flags_s0.frame_lock && frame_detector_flags_s0.pilot;
  assign blind_s0 = derotator_detector_pass_s0.configuration.constellation_mode == MODE_BLIND;
  assign classified_s0 = blind_s0 && !pilot_s0 && frame_detector_flags_s0.class_applied;

  // Coast over the classification window, so that no decision can pull the loop to a false
  // phase while the classifier scores the frame, and over a held payload. Other blind payload
  // symbols track.
  assign coast_s0 = pilot_s0 || (blind_s0 && frame_detector_flags_s0.frame_lock
      && (frame_detector_flags_s0.class_window || frame_detector_flags_s0.coast));

  // Hold the lock statistics of a blind channel at the default until frame lock
  assign unlocked_blind_s0 = blind_s0 && !frame_detector_flags_s0.frame_lock;

  // Track a blind channel with e3 in place of the detectors on sgn of the difference,
  // because their decisions may belong to another constellation than the payload's
  always_comb begin
    detector_s0 = derotator_detector_pass_s0.configuration.detector;
    scaled_s0   = 1'b0;
    if (detector_s0 == DETECTOR_E2 || detector_s0 == DETECTOR_E4
        || detector_s0 == DETECTOR_E5) begin
      if (blind_s0) begin
        detector_s0 = DETECTOR_E3;
      end else begin
        scaled_s0 = 1'b1;
      end
    end
  end

  always_comb begin
    constellation_s0 =
        mode_constellation(derotator_detector_pass_s0.configuration.constellation_mode);
    if (classified_s0) begin
      constellation_s0 = frame_detector_flags_s0.class_constellation;
    end

    hierarchical_s0 = 1'b0;
    if (pilot_s0) begin
      decision_mode_s0 = DECISION_PILOT;
    end else if (blind_s0 && !classified_s0) begin
      decision_mode_s0 = DECISION_BLIND;
    end else if (derotator_detector_pass_s0.configuration.hierarchical
                 && (constellation_s0 == CONST_16QAM || constellation_s0 == CONST_64QAM)) begin
      decision_mode_s0 = DECISION_HIERARCHICAL;
      hierarchical_s0  = 1'b1;
    end else begin
      decision_mode_s0 = DECISION_FULL;
    end
  end

  // Form the level of the 8PSK axis decisions early, from the configuration alone
  assign psk8_s0 = decision_mode_s0 == DECISION_FULL && constellation_s0 == CONST_8PSK;
  assign axis_level_s0 = axis_level(
      power_level(derotator_detector_pass_s0.configuration.gain_target)
  );

  // Give the full decision the class constellation on every blind pass, as the sign pair needs.
  // A blind pass that tracks with the full decision is classified, so its set is unchanged.
  always_comb begin
    constellation_full_s0 =
        mode_constellation(derotator_detector_pass_s0.configuration.constellation_mode);
    if (blind_s0) begin
      constellation_full_s0 = frame_detector_flags_s0.class_constellation;
    end
  end

  // Decide for acquisition and for lock, and let the lock state choose at s1
  jd_phase_decision u_decision (
      .detector_decision_symbol_s0       (derotator_detector_pass_s0.symbol),
      .detector_decision_mode_s0         (decision_mode_s0),
      .detector_decision_constellation_s0(constellation_s0),
      .detector_decision_pilot_label_s0  (frame_detector_flags_s0.pilot_label),
      .decision_detector_point_s0        (decision_s0)
  );

  jd_phase_decision u_decision_full (
      .detector_decision_symbol_s0       (derotator_detector_pass_s0.symbol),
      .detector_decision_mode_s0         (DECISION_FULL),
      .detector_decision_constellation_s0(constellation_full_s0),
      .detector_decision_pilot_label_s0  (frame_detector_flags_s0.pilot_label),
      .decision_detector_point_s0        (decision_full_s0)
  );

  jd_lock_detector u_lock (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .detector_lock_symbol_s0       (update_s0),
      .detector_lock_channel_s0      (derotator_detector_pass_s0.channel),
      .detector_lock_symbol_count_s0 (derotator_detector_pass_s0.symbol_count),
      .detector_lock_constellation_s0(constellation_s0),
      .detector_lock_blind_s0        (unlocked_blind_s0),
      .detector_lock_hierarchical_s0 (hierarchical_s0),
      .detector_lock_hold_s0         (coast_s0 || derotator_detector_pass_s0.loop_hold),
      .detector_lock_gain_target_s0  (derotator_detector_pass_s0.configuration.gain_target),
      .lock_detector_locked_s1       (locked_s1),
      .detector_lock_error_s3        (error_e3_s3),
      .lock_detector_settled_s4      (detector_frame_settled_s4),
      .lock_registers_event_s5       (detector_registers_lock_s5),
      .ingress_ctx_clear             (ingress_ctx_clear)
  );

  assign info_s0 = '{
          channel: derotator_detector_pass_s0.channel,
          symbol_count: derotator_detector_pass_s0.symbol_count,
          loop_hold: derotator_detector_pass_s0.loop_hold,
          coast: coast_s0,
          locked: 1'b0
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
      decision_full_s1 <= decision_full_s0;
      psk8_s1 <= psk8_s0;
      axis_level_s1 <= axis_level_s0;
      axis_negative_s1 <= -axis_level_s0;
      hierarchical_s1 <= hierarchical_s0;
      detector_s1 <= detector_s0;
      scaled_s1 <= scaled_s0;
    end
  end

  // Record the lock state that chose the decision
  always_ff @(posedge clk) begin
    if (update[1]) begin
      info[2] <= '{
          channel: info[1].channel,
          symbol_count: info[1].symbol_count,
          loop_hold: info[1].loop_hold,
          coast: info[1].coast,
          locked: locked_s1
      };
      freq[2] <= freq[1];
    end
  end

  for (genvar stage = 3; stage <= 4; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (update[stage-1]) begin
        info[stage] <= info[stage-1];
        freq[stage] <= freq[stage-1];
      end
    end
  end

  // Form the two terms of the selected detector and the signs they take. The e3 row takes its
  // differences against its own point.
  function automatic terms_t detector_terms(input complex_t symbol, input complex_t point,
                                            input complex_t e3_point, input detector_e detector);
    difference_t difference_i;
    difference_t difference_q;
    difference_t e3_difference_i;
    difference_t e3_difference_q;
    terms_t terms;
    difference_i = difference_t'(symbol.i) - difference_t'(point.i);
    difference_q = difference_t'(symbol.q) - difference_t'(point.q);
    e3_difference_i = difference_t'(symbol.i) - difference_t'(e3_point.i);
    e3_difference_q = difference_t'(symbol.q) - difference_t'(e3_point.q);
    unique case (detector)
      DETECTOR_E1: begin
        terms.first = scale_by_level(symbol.q, level_code(point.i));
        terms.second = scale_by_level(symbol.i, level_code(point.q));
        terms.negate_first = point.i[SIGNAL_WIDTH-1];
        terms.negate_second = point.q[SIGNAL_WIDTH-1];
      end
      DETECTOR_E2: begin
        terms.first = (difference_q == '0) ? '0 : term_t'(symbol.i) <<< SIGNAL_FRAC_BITS;
        terms.second = (difference_i == '0) ? '0 : term_t'(symbol.q) <<< SIGNAL_FRAC_BITS;
        terms.negate_first = difference_q[DIFFERENCE_WIDTH-1];
        terms.negate_second = difference_i[DIFFERENCE_WIDTH-1];
      end
      DETECTOR_E4: begin
        terms.first = (difference_q == '0) ? '0 : term_t'(point.i) <<< SIGNAL_FRAC_BITS;
        terms.second = (difference_i == '0) ? '0 : term_t'(point.q) <<< SIGNAL_FRAC_BITS;
        terms.negate_first = difference_q[DIFFERENCE_WIDTH-1];
        terms.negate_second = difference_i[DIFFERENCE_WIDTH-1];
      end
      DETECTOR_E5: begin
        terms.first = (symbol.i == '0 || difference_q == '0) ? '0 : term_t'(1) <<< TERM_FRAC_BITS;
        terms.second = (symbol.q == '0 || difference_i == '0) ? '0 : term_t'(1) <<< TERM_FRAC_BITS;
        terms.negate_first = symbol.i[SIGNAL_WIDTH-1] ^ difference_q[DIFFERENCE_WIDTH-1];
        terms.negate_second = symbol.q[SIGNAL_WIDTH-1] ^ difference_i[DIFFERENCE_WIDTH-1];
      end
      default: begin
        terms.first = (symbol.i == '0) ? '0 : term_t'(e3_difference_q) <<< SIGNAL_FRAC_BITS;
        terms.second = (symbol.q == '0) ? '0 : term_t'(e3_difference_i) <<< SIGNAL_FRAC_BITS;
        terms.negate_first = symbol.i[SIGNAL_WIDTH-1];
        terms.negate_second = symbol.q[SIGNAL_WIDTH-1];
      end
    endcase
    return terms;
  endfunction

  // Difference an 8PSK axis decision against the level of the power target in e3 alone. The
  // decision keeps 4096 for the other rows and the sign pair. An 8PSK decision is on an axis
  // exactly when one component is zero.
  always_comb begin
    decision_e3_s1 = decision_s1;
    if (psk8_s1 && decision_s1.q == '0) begin
      decision_e3_s1.i = decision_s1.i[SIGNAL_WIDTH-1] ? axis_negative_s1 : axis_level_s1;
    end
    if (psk8_s1 && decision_s1.i == '0) begin
      decision_e3_s1.q = decision_s1.q[SIGNAL_WIDTH-1] ? axis_negative_s1 : axis_level_s1;
    end
  end

  // Form the terms of both decisions, because the lock state arrives late in s1
  assign terms_s1 = detector_terms(symbol_s1, decision_s1, decision_e3_s1, detector_s1);
  assign terms_full_s1 = detector_terms(symbol_s1, decision_full_s1, decision_full_s1, detector_s1);

  // Form e3 beside the detector in use, for the lock detector
  assign terms_e3_s1 = detector_terms(symbol_s1, decision_s1, decision_e3_s1, DETECTOR_E3);
  assign terms_e3_full_s1 = detector_terms(
      symbol_s1, decision_full_s1, decision_full_s1, DETECTOR_E3
  );

  // Split a value into its sign of -1, 0 or 1
  function automatic sign_t sign_of(input difference_t value);
    return '{zero: value == '0, negative: value[DIFFERENCE_WIDTH-1]};
  endfunction

  // Multiply two signs
  function automatic iq_pair_t sign_product(input sign_t first, input sign_t second);
    iq_pair_t product;
    product = iq_pair_t'(1);
    if (first.zero || second.zero) begin
      product = '0;
    end else if (first.negative ^ second.negative) begin
      product = -iq_pair_t'(1);
    end
    return product;
  endfunction

  // Form the sign pair of the full decision s and the difference y - s for the I/Q corrector
  function automatic sign_pair_t sign_pair(input complex_t symbol, input complex_t point);
    sign_t error_i;
    sign_t error_q;
    sign_t point_i;
    sign_t point_q;
    sign_pair_t pair;
    error_i = sign_of(difference_t'(symbol.i) - difference_t'(point.i));
    error_q = sign_of(difference_t'(symbol.q) - difference_t'(point.q));
    point_i = sign_of(difference_t'(point.i));
    point_q = sign_of(difference_t'(point.q));
    pair.real_part = sign_product(error_i, point_i) - sign_product(error_q, point_q);
    pair.imaginary_part = sign_product(error_i, point_q) + sign_product(error_q, point_i);
    return pair;
  endfunction

  assign pair_s1 = sign_pair(symbol_s1, decision_full_s1);

  always_ff @(posedge clk) begin
    if (update[1]) begin
      pair_s2     <= pair_s1;
      scaled_s2   <= scaled_s1;
      terms_s2    <= (hierarchical_s1 && locked_s1) ? terms_full_s1 : terms_s1;
      terms_e3_s2 <= (hierarchical_s1 && locked_s1) ? terms_e3_full_s1 : terms_e3_s1;
    end
  end

  // Subtract the signed terms and add half an error LSB
  function automatic sum_t rounded_sum(input terms_t terms, input sum_t rounding);
    sum_t first;
    sum_t second;
    first  = terms.negate_first ? -sum_t'(terms.first) : sum_t'(terms.first);
    second = terms.negate_second ? -sum_t'(terms.second) : sum_t'(terms.second);
    return first - second + rounding;
  endfunction

  assign sum_s2 = rounded_sum(terms_s2, scaled_s2 ? SCALED_ROUNDING : ROUNDING);
  assign sum_e3_s2 = rounded_sum(terms_e3_s2, ROUNDING);

  always_ff @(posedge clk) begin
    if (update[2]) begin
      sum_s3 <= sum_s2;
      sum_e3_s3 <= sum_e3_s2;
      scaled_s3 <= scaled_s2;
    end
  end

  // Drop to the error words and clamp
  assign shifted_s3 = scaled_s3 ? shifted_t'(sum_s3 >>> SCALED_ERROR_SHIFT)
                                : shifted_t'(sum_s3 >>> ERROR_SHIFT);
  assign shifted_e3_s3 = shifted_t'(sum_e3_s3 >>> ERROR_SHIFT);

  // Assign a result rather than return from each branch, so that coverage counts every branch
  function automatic phase_error_t clamp_error(input shifted_t value);
    phase_error_t clamped;
    clamped = phase_error_t'(value);
    if (value > ERROR_MAX) begin
      clamped = phase_error_t'(ERROR_MAX);
    end else if (value < ERROR_MIN) begin
      clamped = phase_error_t'(ERROR_MIN);
    end
    return clamped;
  endfunction

  assign error_s3 = clamp_error(shifted_s3);
  assign error_e3_s3 = clamp_error(shifted_e3_s3);

  // Clamp the loop's queue word to a symmetric range
  function automatic loop_error_t clamp_loop_error(input shifted_t value);
    loop_error_t clamped;
    clamped = loop_error_t'(value);
    if (value > LOOP_ERROR_MAX) begin
      clamped = loop_error_t'(LOOP_ERROR_MAX);
    end else if (value < -LOOP_ERROR_MAX) begin
      clamped = loop_error_t'(-LOOP_ERROR_MAX);
    end
    return clamped;
  endfunction

  assign loop_error_s3 = clamp_loop_error(shifted_s3);

  // Write a zero error while the loop coasts. Frame sync resolves the rotation
  // and the frequency from the pilots on the assumption that the loop does not
  // move there.
  always_ff @(posedge clk) begin
    if (update[3]) begin
      error_s4 <= info[3].coast ? '0 : error_s3;
      loop_error_s4 <= info[3].coast ? '0 : loop_error_s3;
    end
  end

  assign detector_derotator_error_s4 = '{
          valid: update[4],
          channel: info[4].channel,
          symbol_count: info[4].symbol_count,
          error: loop_error_s4
      };

  assign detector_registers_status_s4 = '{
          valid: update[4],
          channel: info[4].channel,
          loop_hold: info[4].loop_hold,
          error: error_s4,
          freq: FREQ_STATUS_WIDTH'(freq[4])
      };

  assign detector_output_phase_lock_s4 = update[4] && info[4].locked;

  // Hand the sign pair to the frame sync with the lock state that the pass read
  assign detector_frame_iq_s2 = '{
          valid: update[2],
          channel: info[2].channel,
          locked: info[2].locked,
          pair_re: pair_s2.real_part,
          pair_im: pair_s2.imaginary_part
      };

endmodule
