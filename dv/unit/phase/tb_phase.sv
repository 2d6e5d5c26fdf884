// Phase detector unit testbench
module tb_phase;
  import jd_pkg::*;

  localparam real PI = 3.141592653589793;
  localparam real ONE = 4096.0;
  localparam real ERROR_SCALE = 128.0;
  // Points closer than this to a decision boundary or a sign change are not compared one by one
  localparam real MARGIN = 3.0 / 4096.0;
  localparam int OUTPUT_DELAY = 4;
  localparam int ROTATION_DELAY = 10;
  localparam real LOCK_TOLERANCE_DEGREES = 1.0;
  localparam real CORDIC_GAIN = 1.6467602540312922;
  localparam real BOUNDARIES[4] = '{0.0, 1264.0, 2528.0, 2591.0};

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
  } expect_t;

  typedef struct {
    real i;
    real q;
  } point_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;

  // Open-loop detector
  rotated_pass_t open_pass;
  freq_integrator_t open_freq;
  frame_flags_t open_flags;
  phase_error_write_t open_error;
  phase_status_t open_status;
  logic open_lock;
  expect_t expect_queue[$];
  int group_sum[360];

  // Closed loop through the real derotator
  symbol_pass_t loop_pass;
  rotated_pass_t loop_rotated;
  freq_integrator_t loop_freq;
  frame_flags_t loop_flags;
  phase_error_write_t loop_error;
  phase_status_t loop_status;
  logic loop_lock;
  channel_clear_t loop_clear;
  phase_step_write_t no_step;
  freq_handoff_write_t no_handoff;

  jd_phase_detector u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (open_pass),
      .derotator_detector_freq_s0   (open_freq),
      .frame_detector_flags_s0      (open_flags),
      .detector_derotator_error_s4  (open_error),
      .detector_registers_status_s4 (open_status),
      .detector_output_phase_lock_s4(open_lock)
  );

  jd_derotator u_loop_derotator (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .timing_derotator_pass_s0   (loop_pass),
      .derotator_symbol_pass_s10  (loop_rotated),
      .derotator_detector_freq_s10(loop_freq),
      .detector_derotator_error   (loop_error),
      .frame_derotator_step       (no_step),
      .freq_derotator_handoff     (no_handoff),
      .ingress_ctx_clear          (loop_clear)
  );

  jd_phase_detector u_loop_detector (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (loop_rotated),
      .derotator_detector_freq_s0   (loop_freq),
      .frame_detector_flags_s0      (loop_flags),
      .detector_derotator_error_s4  (loop_error),
      .detector_registers_status_s4 (loop_status),
      .detector_output_phase_lock_s4(loop_lock)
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
      default: begin
        out_i = (in_i >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
        out_q = (in_q >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
        distance = absolute(in_i) < absolute(in_q) ? absolute(in_i) : absolute(in_q);
      end
    endcase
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

  function automatic int error_word(input real value);
    int word;
    word = int'($floor(value * ERROR_SCALE + 0.5));
    return word > 511 ? 511 : (word < -512 ? -512 : word);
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

  function automatic int integer_sign(input longint value);
    return value > 0 ? 1 : (value < 0 ? -1 : 0);
  endfunction

  function automatic int axis_level(input int value, input int mode);
    int magnitude;
    magnitude = value < 0 ? -value : value;
    if (mode == 2) return magnitude < 2591 ? 1295 : 3886;
    if (mode == 3) begin
      if (magnitude < 1264) return 632;
      if (magnitude < 2528) return 1896;
      if (magnitude < 3792) return 3160;
      return 4424;
    end
    return 2896;
  endfunction

  // Error word from the integer constants and rules of the specification
  function automatic int exact_error(input rotated_pass_t pass, input frame_flags_t flags);
    int mode;
    int w_i;
    int w_q;
    int a_i;
    int a_q;
    int magnitude_i;
    int magnitude_q;
    longint d_i;
    longint d_q;
    longint sum;
    int word;
    w_i = int'(pass.symbol.i);
    w_q = int'(pass.symbol.q);
    magnitude_i = w_i < 0 ? -w_i : w_i;
    magnitude_q = w_q < 0 ? -w_q : w_q;
    unique case (int'(pass.configuration.constellation_mode))
      2: mode = 1;
      3: mode = 2;
      4: mode = 3;
      default: mode = 0;
    endcase
    if (flags.frame_lock && flags.pilot) begin
      a_i = flags.pilot_label[0] ? -2896 : 2896;
      a_q = flags.pilot_label[1] ? -2896 : 2896;
    end else if (mode == 1) begin
      if (128 * magnitude_q < 53 * magnitude_i) begin
        a_i = w_i < 0 ? -4096 : 4096;
        a_q = 0;
      end else if (128 * magnitude_i < 53 * magnitude_q) begin
        a_i = 0;
        a_q = w_q < 0 ? -4096 : 4096;
      end else begin
        a_i = w_i < 0 ? -2896 : 2896;
        a_q = w_q < 0 ? -2896 : 2896;
      end
    end else begin
      a_i = w_i < 0 ? -axis_level(w_i, mode) : axis_level(w_i, mode);
      a_q = w_q < 0 ? -axis_level(w_q, mode) : axis_level(w_q, mode);
    end
    d_i = w_i - a_i;
    d_q = w_q - a_q;
    unique case (int'(pass.configuration.detector))
      0: return clamp_word((longint'(a_i) * w_q - longint'(a_q) * w_i + 65536) >>> 17);
      1: sum = w_i * integer_sign(d_q) - w_q * integer_sign(d_i);
      3: sum = a_i * integer_sign(d_q) - a_q * integer_sign(d_i);
      4:
      return 128 * (integer_sign(w_i) * integer_sign(d_q) - integer_sign(w_q) * integer_sign(d_i));
      default: sum = integer_sign(w_i) * d_q - integer_sign(w_q) * d_i;
    endcase
    return clamp_word((sum + 16) >>> 5);
  endfunction

  function automatic int clamp_word(input longint value);
    return value > 511 ? 511 : (value < -512 ? -512 : int'(value));
  endfunction

  // Check the open-loop outputs of this cycle
  task automatic monitor();
    expect_t head;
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
              && open_status.error == open_error.error && open_status.loop_hold == head.loop_hold
              && open_status.freq == FREQ_STATUS_WIDTH'(head.freq),
            "status report differs from the pass");
        check(int'(open_error.error) == head.exact, $sformatf(
              "error word %0d, integer model of the specification gives %0d",
              open_error.error,
              head.exact
              ));
        if (head.compare) begin
          check(
              int'(open_error.error) - head.expected <= 1
                && head.expected - int'(open_error.error) <= 1,
              $sformatf("error word %0d, real arithmetic gives %0d", open_error.error, head.expected
              ));
        end
        if (head.group >= 0) begin
          group_sum[head.group] += int'(open_error.error);
        end
      end
    end else begin
      check(!open_status.valid, "status report without an error write");
      check(expect_queue.size() == 0 || expect_queue[0].cycle + OUTPUT_DELAY != cycle,
            "error write missing");
    end
    check(!open_lock && !loop_lock, "phase lock reported without a lock detector");
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      monitor();
    end
    open_pass  = '0;
    open_flags = '0;
  endtask

  // Drive one pass into the open-loop detector
  task automatic drive_open(input int mode_code, input int detector, input bit hierarchical,
                            input real in_i, input real in_q, input frame_flags_t flags,
                            input bit strobe, input bit drain, input bit compare,
                            input int expected, input int group);
    rotated_pass_t pass;
    next_cycle();
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = strobe;
    pass.drain = drain;
    pass.channel = channel_t'(cycle);
    pass.symbol_count = symbol_count_t'(cycle >> 6);
    pass.loop_hold = 1'($urandom);
    pass.commit_pending = 1'($urandom);
    pass.configuration = CONFIG_RESET;
    pass.configuration.constellation_mode = constellation_mode_e'(mode_code);
    pass.configuration.detector = detector_e'(detector);
    pass.configuration.hierarchical = hierarchical;
    pass.symbol.i = quantize(in_i);
    pass.symbol.q = quantize(in_q);
    open_pass = pass;
    open_flags = flags;
    open_freq = freq_integrator_t'($urandom);
    if (strobe && !drain) begin
      expect_queue.push_back('{cycle: cycle, channel: pass.channel,
                             symbol_count: pass.symbol_count, loop_hold: pass.loop_hold,
                             freq: open_freq, compare: compare, expected: expected,
                             exact: exact_error(pass, flags), group: group});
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
    string sets[4] = '{"QPSK", "8PSK", "16-QAM", "64-QAM"};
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
    int hierarchical;
    for (int mode = 0; mode < 4; mode++) begin
      constellation(mode, points);
      for (int detector = 0; detector < 5; detector++) begin
        compared = 0;
        skipped = 0;
        hierarchical = 0;
        for (int index = 0; index < 360; index++) begin
          angle = -180.0 + index + 0.25;
          curve_real[index] = 0.0;
          curve_near[index] = 1'b0;
          group_sum[index] = 0;
          foreach (points[point]) begin
            rotate(points[point], angle, rotated_i, rotated_q);
            decide(mode, rotated_i, rotated_q, decision_i, decision_q, distance);
            value = detect(detector, rotated_i, rotated_q, decision_i, decision_q, sign_margin);
            curve_real[index] += value;
            if (distance >= MARGIN && sign_margin >= MARGIN) begin
              compared++;
            end else begin
              skipped++;
              curve_near[index] = 1'b1;
            end
            // Hierarchical decisions fall back to full ones until they are built
            drive_open(mode + 1, detector, 1'(hierarchical), rotated_i, rotated_q, '0, 1'b1, 1'b0,
                       distance >= MARGIN && sign_margin >= MARGIN, error_word(value), index);
            hierarchical = 1 - hierarchical;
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
        check(angles >= 180, "too few S-curve angles compared");
      end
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

    $display("tb_phase: blind mode takes the QPSK decision");
    constellation(2, points);
    for (int count = 0; count < 4000; count++) begin
      angle = real'($urandom_range(3599)) / 10.0 - 180.0;
      rotate(points[$urandom_range(15)], angle, rotated_i, rotated_q);
      decide(0, rotated_i, rotated_q, decision_i, decision_q, distance);
      value = detect(2, rotated_i, rotated_q, decision_i, decision_q, sign_margin);
      flags = '0;
      flags.pilot = 1'($urandom);
      drive_open(0, 2, 1'b0, rotated_i, rotated_q, flags, 1'b1, 1'b0,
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

    $display("tb_phase: error words around both clamp limits");
    for (int detector = 0; detector < 5; detector++) begin
      for (int value = 16300; value <= 16500; value++) begin
        drive_open(1, detector, 1'b0, 100.0 / ONE, value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        drive_open(1, detector, 1'b0, 100.0 / ONE, -value / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
        drive_open(1, detector, 1'b0, -value / ONE, 2000.0 / ONE, '0, 1'b1, 1'b0, 1'b0, 0, -1);
      end
    end

    $display("tb_phase: unused constellation codes take the QPSK decision");
    for (int count = 0; count < 600; count++) begin
      drive_open(5 + int'($urandom_range(2)), int'($urandom_range(4)), 1'b0, real'($urandom_range(
                 8000)) / ONE - 1.0, real'($urandom_range(8000)) / ONE - 1.0, '0, 1'b1, 1'b0, 1'b0,
                 0, -1);
    end

    $display("tb_phase: drain and non-strobe passes give no error");
    for (int count = 0; count < 1000; count++) begin
      drive_open(1, int'($urandom_range(4)), 1'b0, 0.5, -0.5, '0, 1'($urandom), 1'b1, 1'b0, 0, -1);
      drive_open(1, int'($urandom_range(4)), 1'b0, 0.5, -0.5, '0, 1'b0, 1'($urandom), 1'b0, 0, -1);
    end
    drain_open();
  endtask

  // Send symbols of one channel through the real derotator and detector
  task automatic run_loop(input int mode, input real start_degrees, input real cycles_per_symbol,
                          input int symbols, output real worst);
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
        pass.configuration = CONFIG_RESET;
        pass.configuration.constellation_mode = constellation_mode_e'(mode + 1);
        pass.configuration.detector = DETECTOR_E3;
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
    end
  endtask

  task automatic test_loop();
    string sets[4] = '{"QPSK", "8PSK", "16-QAM", "64-QAM"};
    int modes[10] = '{0, 0, 0, 0, 0, 1, 1, 2, 2, 3};
    real starts[10] = '{10.0, -35.0, 60.0, 135.0, 40.0, 15.0, -18.0, 8.0, -12.0, 4.0};
    real offsets[10] = '{0.0, 0.0, 2.0e-4, 0.0, -1.0e-4, 0.0, 1.0e-4, 0.0, 1.0e-4, 0.0};
    real worst;
    foreach (modes[index]) begin
      run_loop(modes[index], starts[index], offsets[index], 1500, worst);
      $display(
          "tb_phase: closed loop, %s from %.0f degrees at %.1e cycles per symbol, last 300 symbols within %.3f degrees",
          sets[modes[index]], starts[index], offsets[index], worst);
      check(worst <= LOCK_TOLERANCE_DEGREES, $sformatf(
            "%s loop from %.0f degrees did not lock", sets[modes[index]], starts[index]));
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    open_pass = '0;
    open_flags = '0;
    open_freq = '0;
    loop_pass = '0;
    loop_flags = '0;
    loop_clear = '0;
    no_step = '0;
    no_handoff = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_phase: S-curves of e1 to e5 under full decisions");
    test_scurves();
    test_modes();
    $display("tb_phase: closed-loop acquisition through the derotator");
    test_loop();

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
