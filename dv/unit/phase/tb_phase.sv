// Phase detector unit testbench
module tb_phase;
  import jd_pkg::*;
  import tb_lock_model_pkg::lock_state_t;
  import tb_lock_model_pkg::lock_default;
  import tb_lock_model_pkg::lock_update;

  localparam real PI = 3.141592653589793;
  localparam real ONE = 4096.0;
  localparam real ERROR_SCALE = 128.0;
  // Points closer than this to a decision boundary or a sign change are not compared one by one
  localparam real MARGIN = 3.0 / 4096.0;
  localparam int OUTPUT_DELAY = 4;
  localparam int PAIR_DELAY = 2;
  localparam int ROTATION_DELAY = 10;
  // The banks sweep their rows in the first NUM_CHANNELS cycles after reset and take no access
  localparam int SWEEP_CYCLES = NUM_CHANNELS;
  // An open-loop pass is in flight until its lock bank write and lock event at s5
  localparam int IN_FLIGHT_CYCLES = OUTPUT_DELAY + 1;
  localparam int CLEAR_TO_PASS = 2;
  localparam real LOCK_TOLERANCE_DEGREES = 1.0;
  localparam real CORDIC_GAIN = 1.6467602540312922;
  localparam real BOUNDARIES[4] = '{0.0, 1264.0, 2528.0, 2591.0};
  localparam real HIERARCHICAL_BOUNDARIES[3] = '{2591.0, 2888.0, 4274.0};
  localparam real NESTED_LIMITS[8] = '{
      1432.0,
      2318.0,
      2924.0,
      3421.0,
      4038.0,
      4597.0,
      5076.0,
      5791.0
  };
  localparam real NESTED_SECONDS[3] = '{0.0, 100.0, 250.0};

  // Points on the nested sector lines, 4S = 3L, 32S = L and 2S = L, one per ring with a sector
  localparam real NESTED_SECTOR_LARGER[5] = '{1600.0, 2400.0, 3712.0, 3800.0, 4800.0};
  localparam real NESTED_SECTOR_SMALLER[5] = '{1200.0, 1800.0, 116.0, 1900.0, 150.0};
  localparam real SECOND_COMPONENTS[6] = '{600.0, 1300.0, 2000.0, 2700.0, 3300.0, 4500.0};
  localparam real FINE_STEP = 0.02;
  // A step of the mean e3 output larger than this, in signal units, counts as a discontinuity.
  // It lies above one error LSB per point, because symmetric points round together.
  localparam real FINE_JUMP = 0.01;
  localparam int BLIND_FRAME = 300;

  typedef struct {
    longint           cycle;
    channel_t         channel;
    symbol_count_t    symbol_count;
    logic             loop_hold;
    freq_integrator_t freq;
    bit               compare;
    int               expected;
    int               exact;
    int               group;
    bit               locked;
  } expect_t;

  typedef struct {
    longint   cycle;
    channel_t channel;
    bit       acquired;
  } lock_expect_t;

  // Sign pair of a symbol pass, and the group whose mean it joins
  typedef struct {
    longint   cycle;
    channel_t channel;
    bit       locked;
    int       real_part;
    int       imaginary_part;
    int       group;
    bit       compare;
    int       arithmetic_real;
    int       arithmetic_imaginary;
  } pair_expect_t;

  typedef struct {
    real i;
    real q;
  } point_t;

  // Frame of a blind channel: its payload, whether it is classified, the verdict and the
  // position at which it applies, and the constellation known before the frame
  typedef struct {
    int  position;
    bit  locked;
    int  payload;
    bit  classified;
    bit  winner;
    bit  held;
    int  apply;
    bit  known;
    int  previous;
    real phase;
    bit  burst;
  } blind_frame_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;
  int acquired_events;
  int lost_events;

  // Open-loop detector
  rotated_pass_t open_pass;
  freq_integrator_t open_freq;
  frame_flags_t open_flags;
  phase_error_write_t open_error;
  phase_status_t open_status;
  logic open_lock;
  lock_event_t open_event;
  channel_clear_t open_clear;
  expect_t expect_queue[$];
  int group_sum[360];
  int fine_sum[2000];
  lock_state_t open_model[NUM_CHANNELS];
  lock_expect_t event_queue[$];
  iq_signs_t open_iq;
  pair_expect_t pair_queue[$];
  int pair_group;
  bit pair_compare;
  int pair_arithmetic_real;
  int pair_arithmetic_imaginary;
  int pair_sum_real[64];
  int pair_sum_imaginary[64];
  int pair_hits[2][5];
  int pairs_checked;
  bit clear_sweep;
  bit rare_hold;
  longint open_last_pass[NUM_CHANNELS];
  longint open_last_clear[NUM_CHANNELS];
  longint open_last_clear_any;

  // Cover bins: detector, decision set and error sign, clamp hits, and the decision magnitudes e1
  // multiplies by
  localparam int DECISION_SETS = 7;
  localparam string SET_NAMES[DECISION_SETS] = '{
      "QPSK",
      "8PSK",
      "16-QAM",
      "64-QAM",
      "hierarchical 16-QAM",
      "nested 64-QAM",
      "blind"
  };
  int sign_hits[5][DECISION_SETS][2];
  int clamp_hits[5][2];
  int queue_clamp_hits[2];
  int e1_levels[int];

  // Closed loop through the real derotator
  symbol_pass_t loop_pass;
  rotated_pass_t loop_rotated;
  freq_integrator_t loop_freq;
  frame_flags_t loop_flags;
  phase_error_write_t loop_error;
  phase_status_t loop_status;
  logic loop_lock;
  lock_event_t loop_event;
  channel_clear_t loop_clear;
  update_write_t no_update;
  freq_handoff_write_t no_handoff;
  derotator_status_t loop_derotator_status;
  iq_signs_t loop_iq;

  jd_phase_detector u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (open_pass),
      .derotator_detector_freq_s0   (open_freq),
      .frame_detector_flags_s0      (open_flags),
      .detector_derotator_error_s4  (open_error),
      .detector_registers_status_s4 (open_status),
      .detector_output_phase_lock_s4(open_lock),
      .detector_registers_lock_s5   (open_event),
      .detector_frame_iq_s2         (open_iq),
      .ingress_ctx_clear            (open_clear)
  );

  jd_derotator u_loop_derotator (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .timing_derotator_pass_s0      (loop_pass),
      .derotator_symbol_pass_s10     (loop_rotated),
      .derotator_detector_freq_s10   (loop_freq),
      .detector_derotator_error      (loop_error),
      .frame_derotator_update        (no_update),
      .freq_derotator_handoff        (no_handoff),
      .derotator_registers_status_s10(loop_derotator_status),
      .ingress_ctx_clear             (loop_clear)
  );

  jd_phase_detector u_loop_detector (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (loop_rotated),
      .derotator_detector_freq_s0   (loop_freq),
      .frame_detector_flags_s0      (loop_flags),
      .detector_derotator_error_s4  (loop_error),
      .detector_registers_status_s4 (loop_status),
      .detector_output_phase_lock_s4(loop_lock),
      .detector_registers_lock_s5   (loop_event),
      .detector_frame_iq_s2         (loop_iq),
      .ingress_ctx_clear            (loop_clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  function automatic real sign(input real value);
    return value > 0.0 ? 1.0 : (value < 0.0 ? -1.0 : 0.0);
  endfunction

  function automatic real absolute(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Nearest odd level of a square QAM axis with 2 * half levels
  function automatic real qam_axis(input real value, input int half, input real unit,
                                   output real boundary);
    real level;
    int  index;
    index = int'($floor(absolute(value) / (2.0 * unit)));
    if (index > half - 1) index = half - 1;
    level = (2.0 * index + 1.0) * unit;
    boundary =
        absolute(absolute(value) - 2.0 * unit * $floor(absolute(value) / (2.0 * unit) + 0.5));
    if (absolute(value) > 2.0 * unit * (half - 1)) begin
      boundary = absolute(value) - 2.0 * unit * (half - 1);
    end
    if (boundary > absolute(value)) boundary = absolute(value);
    return value < 0.0 ? -level : level;
  endfunction

  // Decision of the exact constellation, and the distance to the nearest boundary
  function automatic void decide(input int mode, input real in_i, input real in_q,
                                 output real out_i, output real out_q, output real distance);
    real boundary_i;
    real boundary_q;
    real angle;
    real sector;
    real magnitude;
    unique case (mode)
      1: begin
        angle = $atan2(in_q, in_i);
        sector = $floor(angle / (PI / 4.0) + 0.5);
        out_i = $cos(sector * PI / 4.0);
        out_q = $sin(sector * PI / 4.0);
        magnitude = $sqrt(in_i * in_i + in_q * in_q);
        distance = magnitude * absolute($sin(angle - (sector + 0.5) * PI / 4.0));
        if (magnitude * absolute($sin(angle - (sector - 0.5) * PI / 4.0)) < distance) begin
          distance = magnitude * absolute($sin(angle - (sector - 0.5) * PI / 4.0));
        end
      end
      2: begin
        out_i = qam_axis(in_i, 2, 1.0 / $sqrt(10.0), boundary_i);
        out_q = qam_axis(in_q, 2, 1.0 / $sqrt(10.0), boundary_q);
        distance = boundary_i < boundary_q ? boundary_i : boundary_q;
      end
      3: begin
        out_i = qam_axis(in_i, 4, 1.0 / $sqrt(42.0), boundary_i);
        out_q = qam_axis(in_q, 4, 1.0 / $sqrt(42.0), boundary_q);
        distance = boundary_i < boundary_q ? boundary_i : boundary_q;
      end
      4: decide_hierarchical(in_i, in_q, out_i, out_q, distance);
      5: decide_nested(in_i, in_q, out_i, out_q, distance);
      default: begin
        out_i = (in_i >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
        out_q = (in_q >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
        distance = absolute(in_i) < absolute(in_q) ? absolute(in_i) : absolute(in_q);
      end
    endcase
  endfunction

  // Distance of both magnitudes to a list of thresholds and to the axes
  function automatic real threshold_distance(input real a, input real b, input real thresholds[],
                                             input real unit);
    real distance;
    distance = a < b ? a * unit : b * unit;
    foreach (thresholds[k]) begin
      if (absolute(a - thresholds[k]) * unit < distance)
        distance = absolute(a - thresholds[k]) * unit;
      if (absolute(b - thresholds[k]) * unit < distance)
        distance = absolute(b - thresholds[k]) * unit;
    end
    return distance;
  endfunction

  // Hierarchical 16-QAM regions of the thesis with alpha = 0.7, zeta = 2, alpha2 = alpha3 = 0.23
  function automatic void decide_hierarchical(input real in_i, input real in_q, output real out_i,
                                              output real out_q, output real distance);
    real unit;
    real a;
    real b;
    real level_i;
    real level_q;
    real thresholds[] = '{2.0, 2.23, 3.3};
    unit = 1.0 / $sqrt(10.0);
    a = absolute(in_i) / unit;
    b = absolute(in_q) / unit;
    if (a < 2.0 && b < 2.0) begin
      level_i = 1.0;
      level_q = 1.0;
    end else if ((a >= 3.3 && b < 2.0) || (a < 2.0 && b >= 3.3)) begin
      level_i = 2.0;
      level_q = 2.0;
    end else if (a >= 2.0 && a < 3.3 && b < 2.23) begin
      level_i = $sqrt(10.0);
      level_q = 0.0;
    end else if ((a < 2.0 && b >= 2.0 && b < 3.3) || (a >= 2.0 && a < 2.23 && b >= 2.23 && b < 3.3))
    begin
      level_i = 0.0;
      level_q = $sqrt(10.0);
    end else begin
      level_i = 3.0;
      level_q = 3.0;
    end
    out_i = (in_i < 0.0 ? -level_i : level_i) * unit;
    out_q = (in_q < 0.0 ? -level_q : level_q) * unit;
    distance = threshold_distance(a, b, thresholds, unit);
  endfunction

  // Nested 64-QAM rings from the radius estimate, with the axis sector of each ring
  function automatic void decide_nested(input real in_i, input real in_q, output real out_i,
                                        output real out_q, output real distance);
    real unit;
    real a;
    real b;
    real larger;
    real smaller;
    real radius;
    real radii[9] = '{2.0, 10.0, 18.0, 26.0, 34.0, 50.0, 58.0, 74.0, 98.0};
    real slopes[9] = '{0.0, 0.75, 0.0, 0.75, 1.0 / 32.0, 0.5, 1.0 / 32.0, 1.0 / 32.0, 0.0};
    real diagonals[9] = '{1.0, 2.0, 3.0, 3.0, 4.0, 5.0, 5.0, 6.0, 7.0};
    real limit;
    real level_large;
    real level_small;
    int ring;
    unit = 1.0 / $sqrt(42.0);
    a = absolute(in_i) / unit;
    b = absolute(in_q) / unit;
    larger = a >= b ? a : b;
    smaller = a >= b ? b : a;
    radius = larger;
    if ($cos(PI / 8.0) * larger + $sin(PI / 8.0) * smaller > radius)
      radius = $cos(PI / 8.0) * larger + $sin(PI / 8.0) * smaller;
    if ((larger + smaller) / $sqrt(2.0) > radius) radius = (larger + smaller) / $sqrt(2.0);
    ring = 0;
    distance = smaller * unit;
    for (int k = 0; k < 8; k++) begin
      limit = ($sqrt(radii[k]) + $sqrt(radii[k+1])) / 2.0 * (1.0 + $cos(PI / 16.0)) / 2.0;
      if (radius >= limit) ring = k + 1;
      if (absolute(radius - limit) * unit < distance) distance = absolute(radius - limit) * unit;
    end
    if (absolute(smaller - slopes[ring] * larger) * unit < distance)
      distance = absolute(smaller - slopes[ring] * larger) * unit;
    if (smaller < slopes[ring] * larger) begin
      level_large = $sqrt(radii[ring]);
      level_small = 0.0;
    end else begin
      level_large = diagonals[ring];
      level_small = diagonals[ring];
    end
    out_i = (in_i < 0.0 ? -1.0 : 1.0) * (a >= b ? level_large : level_small) * unit;
    out_q = (in_q < 0.0 ? -1.0 : 1.0) * (a >= b ? level_small : level_large) * unit;
  endfunction

  // Detectors of Table 3.1 in real arithmetic, and the smallest sign argument they use
  function automatic real detect(input int detector, input real w_i, input real w_q, input real a_i,
                                 input real a_q, output real sign_margin);
    real d_i;
    real d_q;
    d_i = w_i - a_i;
    d_q = w_q - a_q;
    sign_margin = 1.0;
    unique case (detector)
      0: return a_i * w_q - a_q * w_i;
      1: begin
        sign_margin = absolute(d_i) < absolute(d_q) ? absolute(d_i) : absolute(d_q);
        return w_i * sign(d_q) - w_q * sign(d_i);
      end
      3: begin
        sign_margin = absolute(d_i) < absolute(d_q) ? absolute(d_i) : absolute(d_q);
        return a_i * sign(d_q) - a_q * sign(d_i);
      end
      4: begin
        sign_margin = absolute(d_i) < absolute(d_q) ? absolute(d_i) : absolute(d_q);
        if (absolute(w_i) < sign_margin) sign_margin = absolute(w_i);
        if (absolute(w_q) < sign_margin) sign_margin = absolute(w_q);
        return sign(w_i) * sign(d_q) - sign(w_q) * sign(d_i);
      end
      default: begin
        sign_margin = absolute(w_i) < absolute(w_q) ? absolute(w_i) : absolute(w_q);
        return sign(w_i) * d_q - sign(w_q) * d_i;
      end
    endcase
  endfunction

  // Scale of a detector row in the error word, 1/8 for e2, e4 and e5
  function automatic real detector_scale(input int detector);
    return detector == 1 || detector == 3 || detector == 4 ? 0.125 : 1.0;
  endfunction

  function automatic int error_word(input real value);
    int word;
    word = int'($floor(value * ERROR_SCALE + 0.5));
    return word > 511 ? 511 : (word < -512 ? -512 : word);
  endfunction

  // Clamp an error word to the range of the loop's queue word
  function automatic int queue_word(input int error);
    if (error > int'(LOOP_ERROR_LIMIT)) return int'(LOOP_ERROR_LIMIT);
    if (error < -int'(LOOP_ERROR_LIMIT)) return -int'(LOOP_ERROR_LIMIT);
    return error;
  endfunction

  function automatic void constellation(input int mode, output point_t points[$]);
    real unit;
    points.delete();
    unique case (mode)
      1:
      for (int k = 0; k < 8; k++)
      points.push_back('{i: $cos(k * PI / 4.0), q: $sin(k * PI / 4.0)});
      2, 3: begin
        unit = mode == 2 ? 1.0 / $sqrt(10.0) : 1.0 / $sqrt(42.0);
        for (int x = 0; x < (mode == 2 ? 4 : 8); x++) begin
          for (int y = 0; y < (mode == 2 ? 4 : 8); y++) begin
            points.push_back('{i: (2 * x - (mode == 2 ? 3 : 7)) * unit,
                             q: (2 * y - (mode == 2 ? 3 : 7)) * unit});
          end
        end
      end
      default: begin
        for (int k = 0; k < 4; k++) begin
          points.push_back('{i: (k % 2 == 0 ? 1.0 : -1.0) / $sqrt(2.0),
                           q: (k / 2 == 0 ? 1.0 : -1.0) / $sqrt(2.0)});
        end
      end
    endcase
  endfunction

  function automatic signal_t quantize(input real value);
    real scaled;
    scaled = $floor(value * ONE + 0.5);
    if (scaled > 32767.0) scaled = 32767.0;
    if (scaled < -32768.0) scaled = -32768.0;
    return signal_t'($rtoi(scaled));
  endfunction

  // Constellation code whose decisions a pass uses, the winner for a classified blind pass
  function automatic int decision_code(input rotated_pass_t pass, input frame_flags_t flags);
    if (pass.configuration.constellation_mode == MODE_BLIND && flags.class_applied
        && !(flags.frame_lock && flags.pilot)) begin
      return int'(flags.class_constellation) + 1;
    end
    return int'(pass.configuration.constellation_mode);
  endfunction

  // Constellation code whose lock thresholds a pass uses, QPSK for a locked blind pass without a
  // known constellation and the blind default without frame lock
  function automatic int lock_code(input rotated_pass_t pass, input frame_flags_t flags);
    if (pass.configuration.constellation_mode == MODE_BLIND && flags.frame_lock
        && !flags.class_applied) begin
      return tb_lock_model_pkg::MODEL_QPSK;
    end
    return decision_code(pass, flags);
  endfunction

  // Pilots under frame lock, the blind classification window and a held payload leave the loop
  // alone
  function automatic bit coasts(input rotated_pass_t pass, input frame_flags_t flags);
    return flags.frame_lock && (flags.pilot
        || (pass.configuration.constellation_mode == MODE_BLIND
        && (flags.class_window || flags.coast)));
  endfunction

  // Error word from the integer rules, with the lock state of the channel, and the e3 word of the
  // same decision that the lock detector takes
  function automatic int exact_error(input rotated_pass_t pass, input frame_flags_t flags,
                                     input bit locked, output int exact_e3);
    int mode;
    int a_i;
    int a_q;
    int e3_i;
    int e3_q;
    int detector;
    bit pilot;
    mode  = decision_code(pass, flags);
    pilot = flags.frame_lock && flags.pilot;
    tb_lock_model_pkg::decide(mode, pass.configuration.hierarchical && !locked, pilot,
                              int'(flags.pilot_label), int'(pass.symbol.i), int'(pass.symbol.q),
                              a_i, a_q);
    detector = tb_lock_model_pkg::detector_in_use(
        int'(pass.configuration.detector), pass.configuration.constellation_mode == MODE_BLIND);

    // Take the e3 row against the 8PSK axis level of the power target
    e3_i = a_i;
    e3_q = a_q;
    tb_lock_model_pkg::e3_point(mode, pilot, int'($signed(pass.configuration.gain_target)), e3_i,
                                e3_q);
    exact_e3 =
        tb_lock_model_pkg::error_word(2, int'(pass.symbol.i), int'(pass.symbol.q), e3_i, e3_q);
    if (detector == 2) return exact_e3;
    return tb_lock_model_pkg::error_word(
        detector, int'(pass.symbol.i), int'(pass.symbol.q), a_i, a_q
    );
  endfunction

  // Sign pair of the I/Q corrector chapter, from the full decision of the configured constellation,
  // or of the flags' class constellation on a blind channel, and the difference from it
  function automatic void reference_pair(input rotated_pass_t pass, input frame_flags_t flags,
                                         output int real_part, output int imaginary_part);
    int code;
    int point_i;
    int point_q;
    int sign_error_i;
    int sign_error_q;
    int sign_point_i;
    int sign_point_q;
    code = int'(pass.configuration.constellation_mode);
    if (code == tb_lock_model_pkg::MODEL_BLIND) code = int'(flags.class_constellation) + 1;
    tb_lock_model_pkg::decide(code, 1'b0, 1'b0, 0, int'(pass.symbol.i), int'(pass.symbol.q),
                              point_i, point_q);
    sign_error_i = tb_lock_model_pkg::integer_sign(longint'(pass.symbol.i) - point_i);
    sign_error_q = tb_lock_model_pkg::integer_sign(longint'(pass.symbol.q) - point_q);
    sign_point_i = tb_lock_model_pkg::integer_sign(point_i);
    sign_point_q = tb_lock_model_pkg::integer_sign(point_q);
    real_part = sign_error_i * sign_point_i - sign_error_q * sign_point_q;
    imaginary_part = sign_error_i * sign_point_q + sign_error_q * sign_point_i;
  endfunction

  // Decision set of a pass that updates the loop, or -1 for pilots and unused codes
  function automatic int decision_set(input rotated_pass_t pass, input frame_flags_t flags,
                                      input bit locked);
    int code;
    if (flags.frame_lock && flags.pilot) return -1;
    code = decision_code(pass, flags);
    if (code == 0) return 6;
    if (code > 4) return -1;
    if (pass.configuration.hierarchical && !locked && code >= 3) return code + 1;
    return code - 1;
  endfunction

  // Record the cover bins of one pass from the model's decision and error word
  function automatic void note_bins(input rotated_pass_t pass, input frame_flags_t flags,
                                    input bit locked, input int exact);
    int set;
    int detector;
    int a_i;
    int a_q;
    bit pilot;
    detector = int'(pass.configuration.detector);
    if (detector > 4) return;
    if (exact == 511) clamp_hits[detector][0]++;
    if (exact == -512) clamp_hits[detector][1]++;
    set = decision_set(pass, flags, locked);
    if (set >= 0 && exact != 0) sign_hits[detector][set][int'(exact<0)]++;
    if (detector == 0) begin
      pilot = flags.frame_lock && flags.pilot;
      tb_lock_model_pkg::decide(
          decision_code(pass, flags), pass.configuration.hierarchical && !locked, pilot,
          int'(flags.pilot_label), int'(pass.symbol.i), int'(pass.symbol.q), a_i, a_q);
      e1_levels[tb_lock_model_pkg::magnitude(a_i)]++;
      e1_levels[tb_lock_model_pkg::magnitude(a_q)]++;
    end
  endfunction

  // Every magnitude that a decision set of the model can give, from a grid over the plane
  function automatic void model_levels(output int levels[int]);
    int a_i;
    int a_q;
    levels.delete();
    for (int mode = 0; mode <= 4; mode++) begin
      for (int hierarchical = 0; hierarchical <= 1; hierarchical++) begin
        for (int w_i = -8000; w_i <= 8000; w_i += 25) begin
          for (int w_q = -8000; w_q <= 8000; w_q += 25) begin
            tb_lock_model_pkg::decide(mode, 1'(hierarchical), 1'b0, 0, w_i, w_q, a_i, a_q);
            levels[tb_lock_model_pkg::magnitude(a_i)] = 1;
            levels[tb_lock_model_pkg::magnitude(a_q)] = 1;
          end
        end
      end
    end
    for (int label = 0; label < 4; label++) begin
      tb_lock_model_pkg::decide(1, 1'b0, 1'b1, label, 0, 0, a_i, a_q);
      levels[tb_lock_model_pkg::magnitude(a_i)] = 1;
      levels[tb_lock_model_pkg::magnitude(a_q)] = 1;
    end
  endfunction

  // Fail on any cover bin that the run did not reach
  function automatic void check_bins();
    int levels[int];
    int missed;
    string names[5] = '{"e1", "e2", "e3", "e4", "e5"};
    missed = 0;
    for (int detector = 0; detector < 5; detector++) begin
      for (int set = 0; set < DECISION_SETS; set++) begin
        for (int sign = 0; sign < 2; sign++) begin
          if (sign_hits[detector][set][sign] == 0) begin
            missed++;
            check(1'b0, $sformatf(
                  "no %s error of %s under %s decisions",
                  sign == 0 ? "positive" : "negative",
                  names[detector],
                  SET_NAMES[set]
                  ));
          end
        end
      end
    end

    // Only e1 and e3 can reach the clamp, the scaled e2 and e4 stay within 256 and e5 within 32
    for (int detector = 0; detector < 3; detector += 2) begin
      check(clamp_hits[detector][0] > 0 && clamp_hits[detector][1] > 0, $sformatf(
            "%s clamped %0d times at 511 and %0d times at -512",
            names[detector],
            clamp_hits[detector][0],
            clamp_hits[detector][1]
            ));
    end
    check(queue_clamp_hits[0] > 0 && queue_clamp_hits[1] > 0, $sformatf(
          "queue word clamped %0d times at 255 and %0d times at -255",
          queue_clamp_hits[0],
          queue_clamp_hits[1]
          ));
    model_levels(levels);
    foreach (levels[level]) begin
      if (!e1_levels.exists(level)) begin
        missed++;
        check(1'b0, $sformatf("e1 never multiplied by the decision magnitude %0d", level));
      end
    end
    foreach (e1_levels[level]) begin
      check(levels.exists(level), $sformatf(
            "e1 used the magnitude %0d, which no decision set gives", level));
    end
    for (int part = 0; part < 2; part++) begin
      for (int value = -2; value <= 2; value++) begin
        if (pair_hits[part][value+2] == 0) begin
          missed++;
          check(1'b0, $sformatf(
                "no sign pair with %s part %0d", part == 0 ? "real" : "imaginary", value));
        end
      end
    end
    $display(
        "tb_phase: %0d sign bins of 5 detectors and %0d decision sets, %0d e1 magnitudes, 10 sign pair values, %0d missed",
        5 * DECISION_SETS * 2, DECISION_SETS, levels.num(), missed);
    $display("tb_phase: %0d sign pairs checked against the corrector chapter", pairs_checked);
    $display("tb_phase: queue word clamped %0d times at 255 and %0d times at -255",
             queue_clamp_hits[0], queue_clamp_hits[1]);
  endfunction

  // Check the open-loop outputs of this cycle
  task automatic monitor();
    expect_t head;
    pair_expect_t pair;
    if (open_error.valid) begin
      if (expect_queue.size() == 0) begin
        check(1'b0, "error write without a symbol pass");
      end else begin
        head = expect_queue.pop_front();
        check(head.cycle + OUTPUT_DELAY == cycle, "error write out of time");
        check(open_error.channel == head.channel && open_error.symbol_count == head.symbol_count,
              "error write for the wrong channel or symbol");
        check(
            open_status.valid && open_status.channel == head.channel
              && open_status.loop_hold == head.loop_hold
              && open_status.freq == FREQ_STATUS_WIDTH'(head.freq),
            "status report differs from the pass");
        check(int'(open_status.error) == head.exact, $sformatf(
              "error word %0d, integer model of the specification gives %0d",
              open_status.error,
              head.exact
              ));
        if (head.compare) begin
          check(
              int'(open_status.error) - head.expected <= 1
                && head.expected - int'(open_status.error) <= 1,
              $sformatf(
              "error word %0d, real arithmetic gives %0d", open_status.error, head.expected));
        end

        // The queue word is the error word clamped to plus and minus 255
        check(int'(open_error.error) == queue_word(head.exact), $sformatf(
              "queue word %0d for the error word %0d", open_error.error, head.exact));
        if (head.exact > int'(LOOP_ERROR_LIMIT)) queue_clamp_hits[0]++;
        if (head.exact < -int'(LOOP_ERROR_LIMIT)) queue_clamp_hits[1]++;
        if (head.group >= 2000) begin
          fine_sum[head.group-2000] += int'(open_status.error);
        end else if (head.group >= 0) begin
          group_sum[head.group] += int'(open_status.error);
        end
        check(open_lock == head.locked, $sformatf(
              "phase lock %0b, lock model gives %0b", open_lock, head.locked));
      end
    end else begin
      check(!open_status.valid, "status report without an error write");
      check(!open_lock, "phase lock without a symbol");
      check(expect_queue.size() == 0 || expect_queue[0].cycle + OUTPUT_DELAY != cycle,
            "error write missing");
    end

    // Check the sign pair two cycles after its pass
    if (open_iq.valid) begin
      if (pair_queue.size() == 0) begin
        check(1'b0, "sign pair without a symbol pass");
      end else begin
        pair = pair_queue.pop_front();
        check(pair.cycle + PAIR_DELAY == cycle, "sign pair out of time");
        check(open_iq.channel == pair.channel && open_iq.locked == pair.locked,
              "sign pair with the wrong channel or lock state");
        check(
            int'(open_iq.pair_re) == pair.real_part && int'(open_iq.pair_im) == pair.imaginary_part,
            $sformatf(
            "sign pair (%0d, %0d), the corrector chapter gives (%0d, %0d)",
            open_iq.pair_re,
            open_iq.pair_im,
            pair.real_part,
            pair.imaginary_part
            ));
        if (pair.compare) begin
          check(
              int'(open_iq.pair_re) == pair.arithmetic_real
                  && int'(open_iq.pair_im) == pair.arithmetic_imaginary,
              $sformatf(
              "sign pair (%0d, %0d), real arithmetic gives (%0d, %0d)",
              open_iq.pair_re,
              open_iq.pair_im,
              pair.arithmetic_real,
              pair.arithmetic_imaginary
              ));
        end
        pairs_checked++;
        if (open_iq.pair_re >= -3'sd2 && open_iq.pair_re <= 3'sd2) begin
          pair_hits[0][int'(open_iq.pair_re)+2]++;
        end
        if (open_iq.pair_im >= -3'sd2 && open_iq.pair_im <= 3'sd2) begin
          pair_hits[1][int'(open_iq.pair_im)+2]++;
        end
        cover_phase_pair(int'(open_iq.pair_re), int'(open_iq.pair_im));
        if (pair.group >= 0) begin
          pair_sum_real[pair.group] += int'(open_iq.pair_re);
          pair_sum_imaginary[pair.group] += int'(open_iq.pair_im);
        end
      end
    end else begin
      check(pair_queue.size() == 0 || pair_queue[0].cycle + PAIR_DELAY != cycle,
            "sign pair missing");
    end

    // Check lock events one cycle after the error write
    if (event_queue.size() > 0 && event_queue[0].cycle + OUTPUT_DELAY + 1 == cycle) begin
      check(
          open_event.valid && open_event.channel == event_queue[0].channel
              && open_event.acquired == event_queue[0].acquired
              && open_event.lost == !event_queue[0].acquired,
          "lock event missing or wrong");
      if (event_queue[0].acquired) acquired_events++;
      else lost_events++;
      void'(event_queue.pop_front());
    end else begin
      check(!open_event.valid, "lock event that the lock model does not give");
    end
  endtask

  task automatic advance();
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      monitor();
    end
    open_pass  = '0;
    open_flags = '0;
    open_clear = '0;
  endtask

  // Clear an open-loop channel as the ingress does, spaced for the wipe, in a cycle without a pass
  // and never with a pass of the channel in flight
  function automatic void drive_open_clear(input channel_t channel);
    check(cycle - open_last_clear_any > CLEAR_SPAN, "testbench cleared within the clear span");
    check(cycle - open_last_pass[channel] > IN_FLIGHT_CYCLES,
          "testbench cleared a channel with a pass in flight");
    check(!open_pass.valid, "testbench cleared in a cycle with a pass");
    open_clear = '{valid: 1'b1, channel: channel};
    open_model[channel] = lock_default();
    open_last_clear[channel] = cycle;
    open_last_clear_any = cycle;
  endfunction

  // Advance one cycle. While sweeping, clear the channel halfway between its passes whenever the
  // clear span allows, in a cycle of its own. A channel is then cleared at least once in 50 of
  // its passes, far fewer than the LOCK_TICKS ticks of 64 passes that a lock needs, so that
  // sweeps never reach lock.
  task automatic next_cycle();
    advance();
    if (clear_sweep && cycle - open_last_clear_any > CLEAR_SPAN) begin
      drive_open_clear(channel_t'(cycle + NUM_CHANNELS / 2));
      advance();
    end
  endtask

  // Clear every open-loop channel once, without passes, and leave the clear-to-pass gap
  task automatic clear_open_channels();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      advance();
      while (cycle - open_last_clear_any <= CLEAR_SPAN
             || cycle - open_last_pass[channel] <= IN_FLIGHT_CYCLES) begin
        advance();
      end
      drive_open_clear(channel_t'(channel));
    end
    advance();
  endtask

  // Start a sweep from the default state on every channel
  task automatic start_clear_sweep();
    clear_open_channels();
    clear_sweep = 1'b1;
  endtask

  // Drive one pass into the open-loop detector
  task automatic drive_open(input int mode_code, input int detector, input bit hierarchical,
                            input real in_i, input real in_q, input frame_flags_t flags,
                            input bit strobe, input bit drain, input bit compare,
                            input int expected, input int group, input int gain_target = 0);
    rotated_pass_t pass;
    bit locked;
    bit acquired;
    bit lost;
    int exact;
    int exact_e3;
    int lock_mode;
    int real_part;
    int imaginary_part;
    next_cycle();
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = strobe;
    pass.drain = drain;
    pass.channel = channel_t'(cycle);
    check(cycle - open_last_clear[pass.channel] >= CLEAR_TO_PASS,
          "testbench passed too soon after a clear");
    open_last_pass[pass.channel] = cycle;
    pass.symbol_count = symbol_count_t'(cycle >> 6);
    pass.loop_hold = rare_hold ? ($urandom_range(9) == 0) : 1'($urandom);
    pass.commit_pending = 1'($urandom);
    pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
    pass.configuration.constellation_mode = constellation_mode_e'(mode_code);
    pass.configuration.detector = detector_e'(detector);
    pass.configuration.hierarchical = hierarchical;
    pass.configuration.gain_target = 8'(gain_target);
    pass.symbol.i = quantize(in_i);
    pass.symbol.q = quantize(in_q);

    // Give the class fields of a pass that is not blind random values, which must not matter
    if (mode_code != 0) begin
      flags.class_window = 1'($urandom);
      flags.coast = 1'($urandom);
      flags.class_applied = 1'($urandom);
      flags.class_constellation = constellation_e'($urandom_range(3));
    end
    open_pass  = pass;
    open_flags = flags;
    open_freq  = freq_integrator_t'($urandom);
    if (strobe && !drain) begin
      locked = open_model[pass.channel].locked;
      exact  = exact_error(pass, flags, locked, exact_e3);
      reference_pair(pass, flags, real_part, imaginary_part);
      pair_queue.push_back('{cycle: cycle, channel: pass.channel, locked: locked,
                           real_part: real_part, imaginary_part: imaginary_part,
                           group: pair_group, compare: pair_compare,
                           arithmetic_real: pair_arithmetic_real,
                           arithmetic_imaginary: pair_arithmetic_imaginary});
      note_bins(pass, flags, locked, exact);
      lock_mode = lock_code(pass, flags);
      lock_update(open_model[pass.channel], exact_e3, int'(pass.symbol_count), lock_mode,
                  hierarchical, coasts(pass, flags) || pass.loop_hold, acquired, lost, int'($signed(
                  pass.configuration.gain_target)));
      cover_phase_pass(pass, flags, locked, acquired, lost);

      // Expect a zero error where the loop coasts
      if (coasts(pass, flags)) begin
        exact    = 0;
        expected = 0;
      end
      expect_queue.push_back('{cycle: cycle, channel: pass.channel,
                             symbol_count: pass.symbol_count, loop_hold: pass.loop_hold,
                             freq: open_freq, compare: compare, expected: expected,
                             exact: exact, group: group, locked: locked});
      if (acquired || lost) begin
        event_queue.push_back('{cycle: cycle, channel: pass.channel, acquired: acquired});
      end
    end
  endtask

  task automatic drain_open();
    repeat (OUTPUT_DELAY + 2) next_cycle();
  endtask

  function automatic void rotate(input point_t point, input real degrees, output real out_i,
                                 output real out_q);
    out_i = point.i * $cos(degrees * PI / 180.0) - point.q * $sin(degrees * PI / 180.0);
    out_q = point.i * $sin(degrees * PI / 180.0) + point.q * $cos(degrees * PI / 180.0);
  endfunction

  // Noiseless S-curves of every detector and full decision set
  task automatic test_scurves();
    string names[5] = '{"e1", "e2", "e3", "e4", "e5"};
    string sets[6] = '{"QPSK", "8PSK", "16-QAM", "64-QAM", "16-QAM hierarchical", "64-QAM nested"};
    int codes[6] = '{1, 2, 3, 4, 3, 4};
    point_t points[$];
    real rotated_i;
    real rotated_q;
    real decision_i;
    real decision_q;
    real distance;
    real sign_margin;
    real value;
    real curve_real[360];
    bit curve_near[360];
    real worst_point;
    real worst_curve;
    real peak;
    real measured;
    real angle;
    int compared;
    int skipped;
    int angles;
    start_clear_sweep();
    for (int mode = 0; mode < 6; mode++) begin
      constellation(mode < 4 ? mode : mode - 2, points);
      for (int detector = 0; detector < 5; detector++) begin
        compared = 0;
        skipped  = 0;
        for (int index = 0; index < 360; index++) begin
          angle = -180.0 + index + 0.25;
          curve_real[index] = 0.0;
          curve_near[index] = 1'b0;
          group_sum[index] = 0;
          foreach (points[point]) begin
            rotate(points[point], angle, rotated_i, rotated_q);
            decide(mode, rotated_i, rotated_q, decision_i, decision_q, distance);
            value = detect(detector, rotated_i, rotated_q, decision_i, decision_q, sign_margin) *
                detector_scale(detector);
            curve_real[index] += value;
            if (distance >= MARGIN && sign_margin >= MARGIN) begin
              compared++;
            end else begin
              skipped++;
              curve_near[index] = 1'b1;
            end
            drive_open(codes[mode], detector, mode >= 4, rotated_i, rotated_q, '0, 1'b1, 1'b0,
                       distance >= MARGIN && sign_margin >= MARGIN, error_word(value), index);
          end
          curve_real[index] = curve_real[index] / points.size();
        end
        drain_open();

        // Compare the mean error word with the real S-curve away from discontinuities
        worst_curve = 0.0;
        peak = 0.0;
        angles = 0;
        for (int index = 0; index < 360; index++) begin
          measured = real'(group_sum[index]) / ERROR_SCALE / points.size();
          if (absolute(curve_real[index]) > peak) peak = absolute(curve_real[index]);
          if (!curve_near[index]) begin
            angles++;
            if (absolute(measured - curve_real[index]) > worst_curve) begin
              worst_curve = absolute(measured - curve_real[index]);
            end
            check(absolute(measured - curve_real[index]) <= 1.0 / ERROR_SCALE, $sformatf(
                  "%s %s S-curve at %.2f degrees is %.5f, real %.5f",
                  sets[mode],
                  names[detector],
                  -180.0 + index + 0.25,
                  measured,
                  curve_real[index]
                  ));
          end
        end
        $display(
            "tb_phase: %s %s: %0d points compared, %0d near a boundary; S-curve at %0d angles within %.5f, peak %.4f",
            sets[mode], names[detector], compared, skipped, angles, worst_curve, peak);
        check(skipped * 10 < compared, "too many points near a decision boundary");
        // The axis decisions of the nested rule put many rotated points near a zero difference, where
        // e2, e4 and e5 take a sign, so fewer angles are free of them.
        check(angles >= (mode == 5 && detector != 0 && detector != 2 ? 120 : 180),
              "too few S-curve angles compared");
      end
    end
  endtask

  // Find the first S-curve step of e3 away from zero, in real arithmetic and in the design
  task automatic first_step(input int mode, input real start, input real direction, input int steps,
                            output real real_angle, output real design_angle);
    point_t points[$];
    real rotated_i;
    real rotated_q;
    real decision_i;
    real decision_q;
    real distance;
    real sign_margin;
    real curve[2000];
    real angle;
    constellation(mode < 4 ? mode : mode - 2, points);
    for (int index = 0; index < steps; index++) begin
      angle = direction * (start + FINE_STEP * index);
      curve[index] = 0.0;
      fine_sum[index] = 0;
      foreach (points[point]) begin
        rotate(points[point], angle, rotated_i, rotated_q);
        decide(mode, rotated_i, rotated_q, decision_i, decision_q, distance);
        curve[index] += detect(2, rotated_i, rotated_q, decision_i, decision_q, sign_margin);
        drive_open(mode == 2 || mode == 4 ? 3 : 4, 2, mode >= 4, rotated_i, rotated_q, '0, 1'b1,
                   1'b0, 1'b0, 0, 2000 + index);
      end
      curve[index] = curve[index] / points.size();
    end
    drain_open();
    real_angle   = -1.0;
    design_angle = -1.0;
    for (int index = 1; index < steps; index++) begin
      if (real_angle < 0.0 && absolute(curve[index] - curve[index-1]) >= FINE_JUMP) begin
        real_angle = start + FINE_STEP * index;
      end
      if (design_angle < 0.0 && absolute(
              real'(fine_sum[index] - fine_sum[index-1]) / ERROR_SCALE / points.size()
          ) >= FINE_JUMP) begin
        design_angle = start + FINE_STEP * index;
      end
    end
  endtask

  // First discontinuities of the full, hierarchical and nested decisions
  task automatic test_discontinuities();
    string sets[6] = '{"QPSK", "8PSK", "16-QAM", "64-QAM", "16-QAM hierarchical", "64-QAM nested"};
    int modes[4] = '{2, 4, 3, 5};
    real expected[4] = '{16.88, 26.41, 7.70, 18.43};
    int steps[4] = '{1500, 1500, 600, 1000};
    real directions[2] = '{1.0, -1.0};
    real real_angle;
    real design_angle;
    start_clear_sweep();
    foreach (modes[k]) begin
      foreach (directions[d]) begin
        first_step(modes[k], 0.1, directions[d], steps[k], real_angle, design_angle);
        $display("tb_phase: %s e3, first step beyond %.1f degrees at %.2f real, %.2f design",
                 sets[modes[k]], directions[d] * 0.1, directions[d] * real_angle,
                 directions[d] * design_angle);
        check(absolute(real_angle - expected[k]) <= 0.03, $sformatf(
              "%s real first step at %.2f degrees, the specification gives %.2f",
              sets[modes[k]],
              real_angle,
              expected[k]
              ));
        check(absolute(design_angle - real_angle) <= 1.5 * FINE_STEP, $sformatf(
              "%s first step at %.2f degrees, real arithmetic gives %.2f",
              sets[modes[k]],
              design_angle,
              real_angle
              ));
      end
    end

    // Check that the nested S-curve is odd and has no step between -1 and +1 degree
    first_step(5, -1.0, 1.0, 101, real_angle, design_angle);
    $display(
        "tb_phase: 64-QAM nested e3 from -1 to +1 degree, first step at %.2f real, %.2f design",
        real_angle, design_angle);
    check(real_angle < 0.0 && design_angle < 0.0, "64-QAM nested S-curve steps near zero");
    for (int offset = 0; offset <= 50; offset++) begin
      check(absolute(real'(fine_sum[50+offset] + fine_sum[50-offset])
            ) / ERROR_SCALE / 64.0 <= 1.0 / 128.0, $sformatf(
            "64-QAM nested S-curve is not odd at %.2f degrees", FINE_STEP * offset));
    end
  endtask

  // Pilot and blind decisions, and passes that carry no symbol
  task automatic test_modes();
    point_t points[$];
    point_t pilot;
    frame_flags_t flags;
    real rotated_i;
    real rotated_q;
    real decision_i;
    real decision_q;
    real distance;
    real sign_margin;
    real value;
    real angle;
    int label;
    int used;
    $display("tb_phase: pilot decisions under frame lock");
    for (int count = 0; count < 4000; count++) begin
      label = int'($urandom_range(3));
      // Quadrant index 2 * b1 + (b1 xor b0) at 45 + 90 m degrees
      pilot.i =
          $cos((45.0 + 90.0 * (2 * (label >> 1) + ((label >> 1) ^ (label & 1)))) * PI / 180.0);
      pilot.q =
          $sin((45.0 + 90.0 * (2 * (label >> 1) + ((label >> 1) ^ (label & 1)))) * PI / 180.0);
      angle = real'($urandom_range(3599)) / 10.0 - 180.0;
      rotate(pilot, angle, rotated_i, rotated_q);
      value = detect(2, rotated_i, rotated_q, pilot.i, pilot.q, sign_margin);
      flags = '0;
      flags.frame_lock = 1'b1;
      flags.pilot = 1'b1;
      flags.pilot_label = 2'(label);
      drive_open(int'($urandom_range(4)), 2, 1'($urandom), rotated_i, rotated_q, flags, 1'b1, 1'b0,
                 sign_margin >= MARGIN, error_word(value), -1);
    end

    $display(
        "tb_phase: blind mode without frame lock takes the QPSK decision, e1 and e3, and e3 for e2, e4 and e5");
    constellation(2, points);
    for (int count = 0; count < 4000; count++) begin
      angle = real'($urandom_range(3599)) / 10.0 - 180.0;
      rotate(points[$urandom_range(15)], angle, rotated_i, rotated_q);
      decide(0, rotated_i, rotated_q, decision_i, decision_q, distance);
      used = tb_lock_model_pkg::detector_in_use(count % 5, 1'b1);
      value = detect(used, rotated_i, rotated_q, decision_i, decision_q, sign_margin);
      flags = '0;
      flags.pilot = 1'($urandom);
      drive_open(0, count % 5, 1'b0, rotated_i, rotated_q, flags, 1'b1, 1'b0,
                 distance >= MARGIN && sign_margin >= MARGIN, error_word(value), -1);
    end

    $display("tb_phase: symbols on and beside every decision threshold");
    for (int detector = 0; detector < 5; detector++) begin
      foreach (BOUNDARIES[index]) begin
        for (int offset = -1; offset <= 1; offset++) begin
          for (int mode = 2; mode <= 4; mode++) begin
            drive_open(mode, detector, 1'b0, (BOUNDARIES[index] + offset) / ONE, 0.3, '0, 1'b1,
                       1'b0, 1'b0, 0, -1);
            drive_open(mode, detector, 1'b0, -0.7, -(BOUNDARIES[index] + offset) / ONE, '0, 1'b1,
                       1'b0, 1'b0, 0, -1);
          end
        end
      end
      for (int k = -3; k <= 3; k++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          drive_open(2, detector, 1'b0, (128.0 * k * 11 + offset) / ONE, 53.0 * 11 / ONE, '0, 1'b1,
                     1'b0, 1'b0, 0, -1);
          drive_open(2, detector, 1'b0, 53.0 * k * 13 / ONE, (-128.0 * 13 + offset) / ONE, '0, 1'b1,
                     1'b0, 1'b0, 0, -1);
        end
      end
    end

    $display("tb_phase: symbols on and beside every hierarchical and nested threshold");
    foreach (HIERARCHICAL_BOUNDARIES[index]) begin
      foreach (SECOND_COMPONENTS[second]) begin
        for (int offset = -1; offset <= 1; offset++) begin
          for (int mode = 3; mode <= 4; mode++) begin
            drive_open(mode, 2, 1'b1, (HIERARCHICAL_BOUNDARIES[index] + offset) / ONE,
                       SECOND_COMPONENTS[second] / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
            drive_open(mode, 0, 1'b1, -SECOND_COMPONENTS[second] / ONE,
                       -(HIERARCHICAL_BOUNDARIES[index] + offset) / ONE, '0, 1'b1, 1'b0, 1'b0, 0,
                       -1);
          end
        end
      end
    end

    $display("tb_phase: symbols on and beside every nested ring limit and sector line");
    foreach (NESTED_LIMITS[index]) begin
      foreach (NESTED_SECONDS[second]) begin
        for (int offset = -1; offset <= 1; offset++) begin
          drive_open(4, 2, 1'b1, (NESTED_LIMITS[index] + offset) / ONE,
                     NESTED_SECONDS[second] / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
          drive_open(4, 0, 1'b1, -NESTED_SECONDS[second] / ONE,
                     -(NESTED_LIMITS[index] + offset) / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        end
      end
    end
    foreach (NESTED_SECTOR_LARGER[index]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        drive_open(4, 2, 1'b1, NESTED_SECTOR_LARGER[index] / ONE,
                   (NESTED_SECTOR_SMALLER[index] + offset) / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        drive_open(4, 3, 1'b1, -(NESTED_SECTOR_SMALLER[index] + offset) / ONE,
                   NESTED_SECTOR_LARGER[index] / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
      end
    end

    $display("tb_phase: error words around both clamp limits");
    for (int detector = 0; detector < 5; detector++) begin
      for (int value = 16300; value <= 16500; value++) begin
        drive_open(1, detector, 1'b0, 100.0 / ONE, value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        drive_open(1, detector, 1'b0, 100.0 / ONE, -value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        drive_open(1, detector, 1'b0, -value / ONE, 2000.0 / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
      end
    end

    // Drive e1 past its limits, which a QPSK decision reaches near 23,300
    for (int value = 23100; value <= 23500; value++) begin
      drive_open(1, 0, 1'b0, 100.0 / ONE, value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
      drive_open(1, 0, 1'b0, 100.0 / ONE, -value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
    end

    $display("tb_phase: unused constellation codes take the QPSK decision");
    for (int count = 0; count < 600; count++) begin
      drive_open(5 + int'($urandom_range(2)), int'($urandom_range(4)), 1'b0, real'($urandom_range(
                 8000)) / ONE - 1.0, real'($urandom_range(8000)) / ONE - 1.0, '0, 1'b1, 1'b0, 1'b0,
                 0, -1);
    end

    $display("tb_phase: lock under hierarchical decisions with every detector, and its loss");
    lock_and_lose();

    $display("tb_phase: lock judged on the e3 word with every detector");
    lock_on_e3();

    $display("tb_phase: drain and non-strobe passes give no error");
    for (int count = 0; count < 1000; count++) begin
      drive_open(1, int'($urandom_range(4)), 1'b0, 0.5, -0.5, '0, 1'($urandom), 1'b1, 1'b0, 0, -1);
      drive_open(1, int'($urandom_range(4)), 1'b0, 0.5, -0.5, '0, 1'b0, 1'($urandom), 1'b0, 0, -1);
    end
    drain_open();
  endtask

  // Lock every channel on clean symbols, then give the odd channels random words so they lose
  // it. Even channels lock 16-QAM with e1, e2, e4 and e5 under full decisions and then go on
  // with the hierarchical bit set, which keeps full decisions while locked. Odd channels take
  // QPSK, 8PSK and 16-QAM with e3.
  task automatic lock_and_lose();
    int detectors[4] = '{0, 1, 3, 4};
    point_t points[3][$];
    point_t point;
    int channel;
    int mode;
    bit later;
    real symbol_i;
    real symbol_q;
    for (int index = 0; index < 3; index++) constellation(index, points[index]);
    for (int count = 0; count < 64 * 2000; count++) begin
      channel = int'((cycle + 1) % NUM_CHANNELS);
      mode = channel % 2 == 0 ? 2 : (channel / 2) % 3;
      later = count >= 64 * 1500;
      point = points[mode][$urandom_range(points[mode].size()-1)];
      symbol_i = point.i;
      symbol_q = point.q;
      if (channel % 2 == 1 && later) begin
        symbol_i = real'($urandom_range(8000)) / 1000.0 - 4.0;
        symbol_q = real'($urandom_range(8000)) / 1000.0 - 4.0;
      end
      if (channel % 2 == 0)
        drive_open(3, detectors[(channel/2)%4], later, symbol_i, symbol_q, '0, 1'b1, 1'b0, 1'b0, 0,
                   -1);
      else drive_open(mode + 1, 2, 1'b0, symbol_i, symbol_q, '0, 1'b1, 1'b0, 1'b0, 0, -1);
    end
  endtask

  // Hold noiseless QPSK at 8 degrees on half the channels and at 12 degrees on the other half, with
  // every detector. On the e3 word every channel locks at 8 degrees and none at 12, while e1, e2
  // and e4 would lock at 12 degrees on their own output and e5 never at 8.
  task automatic lock_on_e3();
    point_t points[$];
    int channel;
    int locked_near;
    int locked_far;
    real rotated_i;
    real rotated_q;
    constellation(0, points);
    drain_open();
    clear_open_channels();
    rare_hold = 1'b1;
    for (int count = 0; count < NUM_CHANNELS * 1200; count++) begin
      channel = int'((cycle + 1) % NUM_CHANNELS);
      rotate(points[$urandom_range(3)], channel < NUM_CHANNELS / 2 ? 8.0 : 12.0, rotated_i,
             rotated_q);
      drive_open(1, channel % 5, 1'b0, rotated_i, rotated_q, '0, 1'b1, 1'b0, 1'b0, 0, -1);
    end
    drain_open();
    rare_hold   = 1'b0;

    // Check that the model of the specification gives the intended split
    locked_near = 0;
    locked_far  = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (open_model[c].locked && c < NUM_CHANNELS / 2) locked_near++;
      if (open_model[c].locked && c >= NUM_CHANNELS / 2) locked_far++;
    end
    $display("tb_phase: %0d of %0d channels locked at 8 degrees and %0d of %0d at 12 degrees",
             locked_near, NUM_CHANNELS / 2, locked_far, NUM_CHANNELS / 2);
    check(locked_near == NUM_CHANNELS / 2 && locked_far == 0,
          "the lock model does not lock every channel at 8 degrees and none at 12");
  endtask

  // Start a blind frame, classified three times in four with a verdict that has a winner seven
  // times in eight
  function automatic void next_blind_frame(inout blind_frame_t frame, input bit first);
    if (!first && frame.classified && frame.winner) begin
      frame.known = 1'b1;
      frame.previous = frame.payload;
    end
    frame.payload = int'($urandom_range(3));
    frame.classified = $urandom_range(3) != 0;
    frame.winner = $urandom_range(7) != 0;
    frame.held = frame.classified && !frame.winner && frame.known && ($urandom_range(1) == 0);
    frame.apply = ($urandom_range(3) == 0) ? HOLD_DEPTH + PILOT_LENGTH :
        int'($urandom_range(HOLD_DEPTH + PILOT_LENGTH, PILOT_LENGTH));
    frame.locked = first || ($urandom_range(9) != 0);
    frame.phase = real'($urandom_range(40)) / 10.0 - 2.0;
    frame.burst = !first && ($urandom_range(4) == 0);
  endfunction

  // Blind channels under frame lock: coast over the window, track with the known constellation or
  // with QPSK everywhere else
  task automatic test_blind_frames();
    blind_frame_t frames[NUM_CHANNELS];
    bit hierarchical[NUM_CHANNELS];
    int detector[NUM_CHANNELS];
    point_t points[$];
    point_t point;
    frame_flags_t flags;
    real rotated_i;
    real rotated_q;
    int channel;
    int label;
    bit after_verdict;
    int coasted;
    int held;
    int tracked;
    int classified;
    int full_after_lock;
    int acquired_before;
    int lost_before;
    $display("tb_phase: blind frames, coasting over the window and tracking elsewhere");
    coasted = 0;
    held = 0;
    tracked = 0;
    classified = 0;
    full_after_lock = 0;
    acquired_before = acquired_events;
    lost_before = lost_events;
    rare_hold = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      frames[c] = '{
          position: int'($urandom_range(BLIND_FRAME - 1)),
          locked: 1'b1,
          payload: 0,
          classified: 1'b0,
          winner: 1'b0,
          held: 1'b0,
          apply: 0,
          known: 1'b0,
          previous: 0,
          phase: 0.0,
          burst: 1'b0
      };
      next_blind_frame(frames[c], 1'b1);
      hierarchical[c] = c % 2 == 1;
      detector[c] = (c % 4 == 0) ? int'($urandom_range(4)) : 2;
    end
    for (int count = 0; count < 3000 * NUM_CHANNELS; count++) begin
      channel = int'((cycle + 1) % NUM_CHANNELS);
      flags   = '0;

      // Set the class flags by the rules of the classifier chapter
      if (frames[channel].locked) begin
        after_verdict = frames[channel].classified
            && frames[channel].position >= frames[channel].apply;
        flags.frame_lock = 1'b1;
        flags.frame_start = frames[channel].position == 0;
        flags.pilot = frames[channel].position < PILOT_LENGTH;
        flags.first_payload = frames[channel].position == PILOT_LENGTH;
        flags.frame_position = FRAME_COUNT_WIDTH'(frames[channel].position);
        flags.class_window = frames[channel].classified && !after_verdict
            && frames[channel].position >= PILOT_LENGTH;
        flags.class_applied = !flags.class_window && (frames[channel].known
            || (after_verdict && frames[channel].winner));
        flags.class_constellation = constellation_e'((after_verdict && frames[channel].winner) ?
            frames[channel].payload : frames[channel].previous);
        flags.coast = after_verdict && frames[channel].held;
      end
      if (flags.pilot) begin
        label = int'(PILOT_LABELS[frames[channel].position]);
        flags.pilot_label = 2'(label);
        point.i = (label % 2 == 1 ? -1.0 : 1.0) / $sqrt(2.0);
        point.q = (label / 2 == 1 ? -1.0 : 1.0) / $sqrt(2.0);
      end else begin
        constellation(frames[channel].payload, points);
        point = points[$urandom_range(points.size()-1)];
      end
      rotate(point, frames[channel].burst ? real'($urandom_range(1200
             )) / 10.0 - 60.0 : frames[channel].phase, rotated_i, rotated_q);

      // Count the cases that the sweep must reach
      if (flags.frame_lock && !flags.pilot && flags.class_window) coasted++;
      if (flags.frame_lock && !flags.pilot && flags.coast) held++;
      if (flags.frame_lock && !flags.pilot && !flags.class_window && !flags.class_applied)
        tracked++;
      if (flags.class_applied && !flags.pilot) begin
        classified++;
        if (hierarchical[channel] && int'(flags.class_constellation) >= 2
            && open_model[channel].locked) begin
          full_after_lock++;
        end
      end
      drive_open(0, detector[channel], hierarchical[channel], rotated_i, rotated_q, flags, 1'b1,
                 1'b0, 1'b0, 0, -1);

      // Start a new frame, now and then without lock or with a phase burst
      frames[channel].position++;
      if (frames[channel].position == BLIND_FRAME) begin
        frames[channel].position = 0;
        next_blind_frame(frames[channel], 1'b0);
      end
    end
    drain_open();
    rare_hold = 1'b0;
    $display(
        "tb_phase: blind frames, %0d coasting in the window and %0d held, %0d tracked with QPSK and %0d classified symbols, %0d after lock with full decisions, %0d locks and %0d losses",
        coasted, held, tracked, classified, full_after_lock, acquired_events - acquired_before,
        lost_events - lost_before);
    check(coasted > 0 && held > 0 && tracked > 0 && classified > 0,
          "blind sweep missed coasting, held, tracked or classified symbols");
    check(full_after_lock > 0, "no classified QAM channel reached the full decisions");
    check(acquired_events > acquired_before && lost_events > lost_before,
          "blind sweep saw no lock acquired or no lock lost");
  endtask

  // Sign of a real value, zero within rounding of the trigonometric functions
  function automatic int sign_near(input real value);
    return value > 1.0e-9 ? 1 : (value < -1.0e-9 ? -1 : 0);
  endfunction

  // Angle from a to b in degrees, within -180 to 180
  function automatic real angle_between(input real a_i, input real a_q, input real b_i,
                                        input real b_q);
    return $atan2(a_i * b_q - a_q * b_i, a_i * b_i + a_q * b_q) * 180.0 / PI;
  endfunction

  // Symbols with a conjugate image, y = s + v conj(s), and no noise. The mean sign pair must point
  // within 45 degrees of v in real arithmetic and in the design, and every pair away from a sign
  // change must equal real arithmetic.
  task automatic test_image();
    string sets[4] = '{"QPSK", "8PSK", "16-QAM", "64-QAM"};
    real magnitudes[2] = '{0.01, 0.03};
    point_t points[$];
    frame_flags_t flags;
    real image_i;
    real image_q;
    real symbol_i;
    real symbol_q;
    real decision_i;
    real decision_q;
    real distance;
    real error_i;
    real error_q;
    real margin;
    real image_angle;
    real design_error;
    real arithmetic_error;
    real worst_design;
    real worst_arithmetic;
    int arithmetic_real[48];
    int arithmetic_imaginary[48];
    int group;
    int compared;
    int skipped;
    for (int mode = 0; mode < 4; mode++) begin
      for (int blind = 0; blind < 2; blind++) begin
        constellation(mode, points);
        compared = 0;
        skipped  = 0;
        for (int size = 0; size < 2; size++) begin
          for (int step = 0; step < 24; step++) begin
            group = size * 24 + step;
            image_angle = 7.5 + 15.0 * step;
            image_i = magnitudes[size] * $cos(image_angle * PI / 180.0);
            image_q = magnitudes[size] * $sin(image_angle * PI / 180.0);
            pair_sum_real[group] = 0;
            pair_sum_imaginary[group] = 0;
            arithmetic_real[group] = 0;
            arithmetic_imaginary[group] = 0;
            foreach (points[point]) begin
              symbol_i = points[point].i + image_i * points[point].i + image_q * points[point].q;
              symbol_q = points[point].q + image_q * points[point].i - image_i * points[point].q;
              decide(mode, symbol_i, symbol_q, decision_i, decision_q, distance);
              error_i = symbol_i - decision_i;
              error_q = symbol_q - decision_q;
              pair_arithmetic_real = sign_near(error_i) * sign_near(decision_i) -
                  sign_near(error_q) * sign_near(decision_q);
              pair_arithmetic_imaginary = sign_near(error_i) * sign_near(decision_q) +
                  sign_near(error_q) * sign_near(decision_i);
              arithmetic_real[group] += pair_arithmetic_real;
              arithmetic_imaginary[group] += pair_arithmetic_imaginary;
              margin = absolute(error_i) < absolute(error_q) ? absolute(error_i) :
                  absolute(error_q);
              if (distance < margin) margin = distance;
              pair_compare = margin >= MARGIN;
              if (pair_compare) compared++;
              else skipped++;

              // Decide a blind pass with the class constellation of a classified frame
              flags = '0;
              if (blind == 1) begin
                flags.frame_lock = 1'b1;
                flags.frame_position = FRAME_COUNT_WIDTH'(PILOT_LENGTH + 200);
                flags.class_applied = 1'b1;
                flags.class_constellation = constellation_e'(mode);
              end
              pair_group = group;
              drive_open(blind == 1 ? 0 : mode + 1, 2, 1'b0, symbol_i, symbol_q, flags, 1'b1, 1'b0,
                         1'b0, 0, -1);
            end
          end
        end
        pair_group   = -1;
        pair_compare = 1'b0;
        drain_open();

        // Compare the mean pairs with the direction of the image
        worst_design = 0.0;
        worst_arithmetic = 0.0;
        for (int size = 0; size < 2; size++) begin
          for (int step = 0; step < 24; step++) begin
            group = size * 24 + step;
            image_angle = 7.5 + 15.0 * step;
            image_i = $cos(image_angle * PI / 180.0);
            image_q = $sin(image_angle * PI / 180.0);
            design_error = angle_between(image_i, image_q, real'(pair_sum_real[group]),
                                         real'(pair_sum_imaginary[group]));
            arithmetic_error = angle_between(image_i, image_q, real'(arithmetic_real[group]),
                                             real'(arithmetic_imaginary[group]));
            if (absolute(design_error) > worst_design) worst_design = absolute(design_error);
            if (absolute(arithmetic_error) > worst_arithmetic) begin
              worst_arithmetic = absolute(arithmetic_error);
            end
            check(absolute(design_error) < 45.0 && absolute(arithmetic_error) < 45.0, $sformatf(
                  "%s image of %.2f at %.1f degrees: mean sign pair at %.1f degrees, real %.1f",
                  sets[mode],
                  magnitudes[size],
                  image_angle,
                  design_error,
                  arithmetic_error
                  ));
          end
        end
        $display(
            "tb_phase: %s%s image: %0d pairs compared with real arithmetic, %0d near a sign change; mean pair within %.1f degrees of the image, real %.1f",
            sets[mode], blind == 1 ? " blind" : "", compared, skipped, worst_design,
            worst_arithmetic);
        check(skipped * 10 < compared, "too many image points near a sign change");
      end
    end
  endtask

  // Send symbols of one channel through the real derotator and detector
  task automatic run_loop(input int mode, input bit hierarchical, input real start_degrees,
                          input real cycles_per_symbol, input int symbols, output real worst,
                          output int lock_symbol);
    point_t points[$];
    point_t sent[NUM_CHANNELS][$];
    point_t point;
    symbol_pass_t pass;
    real angle;
    real received_i;
    real received_q;
    real residual;
    real symmetry;
    int received;
    constellation(mode, points);
    symmetry = mode == 1 ? 45.0 : 90.0;
    worst = 0.0;
    received = 0;
    lock_symbol = -1;

    // Restart the channel once its last passes have left
    repeat (2 * ROTATION_DELAY) @(negedge clk);
    loop_clear = '{valid: 1'b1, channel: channel_t'(mode)};
    @(negedge clk);
    loop_clear = '0;

    for (int cycle_index = 0; received < symbols; cycle_index++) begin
      @(negedge clk);
      loop_pass = '0;
      if (cycle_index % MIN_SPACING == 0 && cycle_index / MIN_SPACING < symbols) begin
        point = points[$urandom_range(points.size()-1)];
        sent[mode].push_back(point);
        angle = start_degrees + 360.0 * cycles_per_symbol * (cycle_index / MIN_SPACING);
        rotate(point, angle, received_i, received_q);
        pass.valid = 1'b1;
        pass.drain = 1'b0;
        pass.strobe = 1'b1;
        pass.channel = channel_t'(mode);
        pass.sample_count = '0;
        pass.symbol_count = symbol_count_t'(cycle_index / MIN_SPACING);
        pass.loop_hold = 1'b0;
        pass.commit_pending = 1'b0;
        pass.configuration = symbol_config(gained_config(CONFIG_RESET));
        pass.configuration.constellation_mode = constellation_mode_e'(mode + 1);
        pass.configuration.detector = DETECTOR_E3;
        pass.configuration.hierarchical = hierarchical;
        pass.configuration.phase_alpha = '{mantissa: 3'd1, exponent: 5'd4};
        pass.configuration.phase_beta = '{mantissa: 3'd1, exponent: 5'd10};
        // Scale by the CORDIC gain so the derotated symbols have unit energy
        pass.symbol.i = quantize(received_i / CORDIC_GAIN);
        pass.symbol.q = quantize(received_q / CORDIC_GAIN);
        loop_pass = pass;
      end
      if (loop_rotated.valid && loop_rotated.strobe) begin
        point = sent[mode].pop_front();
        residual = $atan2(
            real'(loop_rotated.symbol.q) * point.i - real'(loop_rotated.symbol.i) * point.q,
            real'(loop_rotated.symbol.i) * point.i + real'(loop_rotated.symbol.q) * point.q
        ) * 180.0 / PI;
        residual = residual - symmetry * $floor(residual / symmetry + 0.5);
        received++;
        if (received > symbols - 300 && absolute(residual) > worst) worst = absolute(residual);
      end
      if (loop_lock && lock_symbol < 0) lock_symbol = received;
    end
  endtask

  task automatic test_loop();
    string sets[4] = '{"QPSK", "8PSK", "16-QAM", "64-QAM"};
    int modes[14] = '{0, 0, 0, 0, 0, 1, 1, 2, 2, 3, 2, 2, 3, 3};
    bit hierarchical[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1};
    real starts[14] = '{
        10.0,
        -35.0,
        60.0,
        135.0,
        40.0,
        15.0,
        -18.0,
        8.0,
        -12.0,
        4.0,
        25.0,
        -24.0,
        15.0,
        -20.0
    };
    real offsets[14] = '{
        0.0,
        0.0,
        2.0e-4,
        0.0,
        -1.0e-4,
        0.0,
        1.0e-4,
        0.0,
        1.0e-4,
        0.0,
        0.0,
        1.0e-4,
        0.0,
        0.0
    };
    real worst;
    int lock_symbol;
    foreach (modes[index]) begin
      run_loop(modes[index], hierarchical[index], starts[index], offsets[index],
               hierarchical[index] ? 3000 : 1500, worst, lock_symbol);
      $display(
          "tb_phase: closed loop, %s%s from %.0f degrees at %.1e cycles per symbol, last 300 symbols within %.3f degrees, phase lock at symbol %0d",
          sets[modes[index]], hierarchical[index] ? " hierarchical" : "", starts[index],
          offsets[index], worst, lock_symbol);
      check(worst <= LOCK_TOLERANCE_DEGREES, $sformatf(
            "%s loop from %.0f degrees did not lock", sets[modes[index]], starts[index]));
      check(lock_symbol >= 0, $sformatf(
            "%s loop from %.0f degrees never reports phase lock", sets[modes[index]], starts[index]
            ));
    end
  endtask

  // 8PSK symbols on and near the axes at the amplitude of the power target, announced and as a
  // classified blind pass, through every detector. The e3 row takes an axis decision against the
  // level D of the target, every other row against 4096. The hierarchical 16-QAM (4096, 0) point
  // and QPSK keep their levels.
  task automatic test_axis_level();
    int named_targets[7] = '{-8, -9, -24, -25, 8, 7, 127};
    int named_levels[7] = '{4096, 3444, 3444, 2896, 4871, 4096, 16384};
    int table_levels[17] = '{
        1024,
        1218,
        1448,
        1722,
        2048,
        2435,
        2896,
        3444,
        4096,
        4871,
        5793,
        6889,
        8192,
        9742,
        11585,
        13777,
        16384
    };
    real offsets[13] = '{0.0, 0.3, -0.3, 1.0, -1.0, 3.0, -3.0, 8.0, -8.0, 15.0, -15.0, 21.0, -21.0};
    real radii[5] = '{1.0, 0.9, 0.97, 1.03, 1.1};
    int targets[$];
    frame_flags_t flags;
    real amplitude;
    real level;
    real symbol_i;
    real symbol_q;
    real decision_i;
    real decision_q;
    real distance;
    real sign_margin;
    real value;
    int used;
    int first_errors;
    first_errors = errors;

    // Check the model's level against the table at every k and at the named targets
    for (int k = -8; k <= 8; k++) targets.push_back(16 * k > 127 ? 127 : 16 * k);
    foreach (named_targets[n]) targets.push_back(named_targets[n]);
    foreach (targets[t]) begin
      int model_level;
      int listed;
      model_level = tb_lock_model_pkg::axis_level(targets[t]);
      listed = t < 17 ? table_levels[t] : named_levels[t-17];
      check(model_level == listed, $sformatf(
            "model axis level %0d at gain_target %0d, the table gives %0d",
            model_level,
            targets[t],
            listed
            ));
    end

    drain_open();
    start_clear_sweep();
    foreach (targets[t]) begin
      int moved;
      int passes;
      amplitude = $pow(2.0, real'(targets[t]) / 64.0);
      level = $pow(2.0, real'(tb_lock_model_pkg::target_step(targets[t])) / 4.0);
      moved = 0;
      passes = 0;
      for (int axis = 0; axis < 4; axis++) begin
        foreach (offsets[o]) begin
          foreach (radii[r]) begin
            symbol_i = amplitude * radii[r] * $cos((90.0 * axis + offsets[o]) * PI / 180.0);
            symbol_q = amplitude * radii[r] * $sin((90.0 * axis + offsets[o]) * PI / 180.0);

            // Decide in real arithmetic and move an axis decision to the real level in e3
            decide(1, symbol_i, symbol_q, decision_i, decision_q, distance);
            for (int blind = 0; blind < 2; blind++) begin
              for (int detector = 0; detector < 5; detector++) begin
                real point_i;
                real point_q;
                int  e3_i;
                int  e3_q;
                int  a_i;
                int  a_q;
                used = tb_lock_model_pkg::detector_in_use(detector, 1'(blind));
                point_i = decision_i;
                point_q = decision_q;
                if (used == 2 && absolute(decision_q) < 1.0e-9) point_i = level * sign(decision_i);
                if (used == 2 && absolute(decision_i) < 1.0e-9) point_q = level * sign(decision_q);
                value = detect(used, symbol_i, symbol_q, point_i, point_q, sign_margin);
                flags = '0;
                if (blind == 1) begin
                  flags.frame_lock = 1'b1;
                  flags.class_applied = 1'b1;
                  flags.class_constellation = CONST_8PSK;
                end
                drive_open(blind == 1 ? 0 : 2, detector, 1'($urandom), symbol_i, symbol_q, flags,
                           1'b1, 1'b0, distance >= MARGIN && sign_margin >= MARGIN, error_word(
                           value * detector_scale(used)), -1, targets[t]);

                // Count the e3 words that the level moves, from the model with and without it
                tb_lock_model_pkg::decide(tb_lock_model_pkg::MODEL_8PSK, 1'b0, 1'b0, 0,
                                          int'(quantize(symbol_i)), int'(quantize(symbol_q)), a_i,
                                          a_q);
                e3_i = a_i;
                e3_q = a_q;
                tb_lock_model_pkg::e3_point(tb_lock_model_pkg::MODEL_8PSK, 1'b0, targets[t], e3_i,
                                            e3_q);
                if (used == 2) begin
                  passes++;
                  if (tb_lock_model_pkg::error_word(
                          2, int'(quantize(symbol_i)), int'(quantize(symbol_q)), e3_i, e3_q
                      ) != tb_lock_model_pkg::error_word(
                          2, int'(quantize(symbol_i)), int'(quantize(symbol_q)), a_i, a_q
                      ))
                    moved++;
                end
              end
            end
          end
        end
      end

      // Drive the hierarchical 16-QAM (4096, 0) region and QPSK at the same target
      for (int count = 0; count < 40; count++) begin
        real larger;
        real smaller;
        larger  = (2700.0 + 40.0 * count) / ONE;
        smaller = (real'($urandom_range(2800)) - 1400.0) / ONE;
        decide(4, larger, smaller, decision_i, decision_q, distance);
        value = detect(2, larger, smaller, decision_i, decision_q, sign_margin);
        drive_open(3, 2, 1'b1, larger, smaller, '0, 1'b1, 1'b0,
                   distance >= MARGIN && sign_margin >= MARGIN, error_word(value), -1, targets[t]);
        decide(4, -smaller, -larger, decision_i, decision_q, distance);
        value = detect(2, -smaller, -larger, decision_i, decision_q, sign_margin);
        drive_open(3, 2, 1'b1, -smaller, -larger, '0, 1'b1, 1'b0,
                   distance >= MARGIN && sign_margin >= MARGIN, error_word(value), -1, targets[t]);
        value = real'($urandom_range(3599)) * PI / 1800.0;
        symbol_i = amplitude * $cos(value);
        symbol_q = amplitude * $sin(value);
        decide(0, symbol_i, symbol_q, decision_i, decision_q, distance);
        value = detect(2, symbol_i, symbol_q, decision_i, decision_q, sign_margin);
        drive_open(1, 2, 1'b0, symbol_i, symbol_q, '0, 1'b1, 1'b0,
                   distance >= MARGIN && sign_margin >= MARGIN, error_word(value), -1, targets[t]);
      end
      $display("tb_phase: gain_target %0d (k %0d, D %0d): the level moves %0d of %0d e3 words",
               targets[t], tb_lock_model_pkg::target_step(targets[t]),
               tb_lock_model_pkg::axis_level(targets[t]), moved, passes);
      if (tb_lock_model_pkg::target_step(targets[t]) == 0)
        check(moved == 0, $sformatf(
              "gain_target %0d: the level moves %0d e3 words at D = 4096", targets[t], moved));
      else check(moved > 0, $sformatf("gain_target %0d: no e3 word tells D from 4096", targets[t]));
    end
    drain_open();
    clear_sweep = 1'b0;
    $display("tb_phase: 8PSK axis level: %0d checks failed", errors - first_errors);
  endtask

  `include "tb_phase_coverage.svh"

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    acquired_events = 0;
    lost_events = 0;
    rst_n = 1'b0;
    open_pass = '0;
    open_flags = '0;
    open_freq = '0;
    loop_pass = '0;
    loop_flags = '0;
    loop_clear = '0;
    open_clear = '0;
    clear_sweep = 1'b0;
    rare_hold = 1'b0;
    pair_group = -1;
    pair_compare = 1'b0;
    pairs_checked = 0;
    foreach (open_model[channel]) open_model[channel] = lock_default();
    foreach (open_last_pass[channel]) begin
      open_last_pass[channel]  = -100;
      open_last_clear[channel] = -100;
    end
    open_last_clear_any = -100;
    no_update = '0;
    no_handoff = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (SWEEP_CYCLES) advance();

    $display("tb_phase: S-curves of e1 to e5 under full, hierarchical and nested decisions");
    test_scurves();
    $display("tb_phase: first S-curve discontinuities of e3");
    test_discontinuities();
    clear_sweep = 1'b0;
    test_modes();
    $display("tb_phase: 8PSK axis level of e3 at the power target");
    test_axis_level();
    test_blind_frames();
    $display("tb_phase: sign pairs of symbols with a conjugate image");
    test_image();
    $display("tb_phase: closed-loop acquisition through the derotator");
    test_loop();
    check_bins();

    $display("tb_phase: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
