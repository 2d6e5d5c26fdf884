// Lock detector unit testbench
module tb_lock;
  import jd_pkg::*;
  import tb_lock_model_pkg::*;

  localparam real PI = 3.141592653589793;
  localparam real ONE = 4096.0;
  localparam int OUTPUT_DELAY = 4;
  localparam int WATCHDOG_CYCLES = 40_000_000;
  localparam int STREAMS = 2;
  localparam int HELD_CHANNELS = 48;
  localparam int CHANNELS = 3 + HELD_CHANNELS;
  localparam int HELD_SYMBOLS = 4000;
  localparam int HELD_LOCK_LIMIT = 2000;
  localparam int HELD_SETS = 6;
  localparam int OUTER_BASE = 6000;
  localparam int SCALED_SYMBOLS = 4000;
  localparam int TURNING_SYMBOLS = 4000;
  localparam real TURN_CYCLES = 0.022;
  // The bank sweeps its rows in the first NUM_CHANNELS cycles after reset and takes no access
  localparam int SWEEP_CYCLES = NUM_CHANNELS;
  // A pass is in flight until its bank write and lock event at s5
  localparam int IN_FLIGHT_CYCLES = OUTPUT_DELAY + 1;
  localparam int CLEAR_TO_PASS = 2;

  typedef struct {
    string       name;
    channel_t    channel;
    int          mode;
    bit          hierarchical;
    real         snr_db;
    real         phase;
    int          symbols;
    lock_state_t model;
    int          acquired_at[$];
    int          lost_at[$];
    int          full_after_lock;
    int          differing_after_lock;
    int          gain_target;
    real         turn;
    real         profile[3];
    lock_state_t unscaled;
    int          unscaled_acquired_at;
    int          model_acquired[$];
    int          model_lost[$];
    int          design_locked;
    int          design_first_lock;
    int          mismatches;
    string       first_mismatch;
    longint      variance_sum;
    int          variance_count;
  } channel_state_t;

  typedef struct {
    longint   cycle;
    int       index;
    int       symbol;
    channel_t channel;
    int       error;
    bit       locked;
    bit       acquired;
    bit       lost;
    bit       settled;
    int       required;
    int       kind;
    int       variance;
    int       mean;
  } expect_t;

  // Kinds of pass for the judgement counts
  localparam int PASS_WRITTEN = 0;
  localparam int PASS_HELD = 1;
  localparam int PASS_COASTING = 2;
  localparam int PASS_BLIND = 3;
  localparam int PASS_KINDS = 4;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;
  int judged[PASS_KINDS][2];
  int design_judged[PASS_KINDS][2];
  int judgement_errors[PASS_KINDS];

  rotated_pass_t pass;
  freq_integrator_t freq;
  frame_flags_t flags;
  phase_error_write_t error_write;
  phase_status_t status;
  logic phase_lock;
  logic settled;
  lock_event_t lock_event;
  channel_clear_t clear;
  longint last_pass[NUM_CHANNELS];
  longint last_clear[NUM_CHANNELS];
  longint last_clear_any;

  channel_state_t channels[CHANNELS];
  bit hold_loop;
  expect_t expect_queue[$];
  expect_t event_queue[$];

  jd_phase_detector u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (pass),
      .derotator_detector_freq_s0   (freq),
      .frame_detector_flags_s0      (flags),
      .detector_derotator_error_s4  (error_write),
      .detector_registers_status_s4 (status),
      .detector_output_phase_lock_s4(phase_lock),
      .detector_registers_lock_s5   (lock_event),
      .detector_frame_iq_s2         (),
      .detector_frame_settled_s4    (settled),
      .ingress_ctx_clear            (clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", WATCHDOG_CYCLES);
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

  // Check that reports every failure, for the few checks of a section's outcome
  function automatic void check_always(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic real gaussian();
    real first;
    real second;
    first  = (real'($urandom) + 1.0) / 4294967296.0;
    second = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(2.0 * PI * second);
  endfunction

  function automatic signal_t quantize(input real value);
    real scaled;
    scaled = $floor(value * ONE + 0.5);
    if (scaled > 32767.0) scaled = 32767.0;
    if (scaled < -32768.0) scaled = -32768.0;
    return signal_t'($rtoi(scaled));
  endfunction

  // Draw a constellation point of unit average energy
  function automatic void draw_point(input int mode, output real point_i, output real point_q);
    int  side;
    real unit;
    real angle;
    if (mode == MODEL_8PSK) begin
      angle   = real'($urandom_range(7)) * PI / 4.0;
      point_i = $cos(angle);
      point_q = $sin(angle);
      return;
    end
    side = mode == MODEL_16QAM ? 4 : (mode == MODEL_64QAM ? 8 : 2);
    unit = mode == MODEL_16QAM ?
        1.0 / $sqrt(10.0) : (mode == MODEL_64QAM ? 1.0 / $sqrt(42.0) : 1.0 / $sqrt(2.0));
    point_i = real'(2 * int'($urandom_range(side - 1)) - side + 1) * unit;
    point_q = real'(2 * int'($urandom_range(side - 1)) - side + 1) * unit;
  endfunction

  // Clamp an error word to the range of the loop's queue word
  function automatic int queue_word(input int error);
    if (error > int'(LOOP_ERROR_LIMIT)) return int'(LOOP_ERROR_LIMIT);
    if (error < -int'(LOOP_ERROR_LIMIT)) return -int'(LOOP_ERROR_LIMIT);
    return error;
  endfunction

  function automatic string kind_name(input int kind);
    string names[PASS_KINDS] = '{"written", "loop hold", "coasting", "blind"};
    return names[kind];
  endfunction

  // Compare the outputs of this cycle with the model
  task automatic monitor();
    expect_t head;
    if (error_write.valid) begin
      if (expect_queue.size() == 0) begin
        check(1'b0, "error write without a symbol");
      end else begin
        head = expect_queue.pop_front();
        check(head.cycle + OUTPUT_DELAY == cycle && error_write.channel == head.channel,
              "error write out of time or for the wrong channel");
        check(int'(status.error) == head.error, $sformatf(
              "%s symbol %0d: error word %0d, model gives %0d",
              channels[head.index].name,
              head.symbol,
              status.error,
              head.error
              ));
        check(int'(error_write.error) == queue_word(head.error), $sformatf(
              "%s symbol %0d: queue word %0d for the error word %0d",
              channels[head.index].name,
              head.symbol,
              error_write.error,
              head.error
              ));
        check(phase_lock == head.locked, $sformatf(
              "%s symbol %0d: phase lock %0b, model gives %0b",
              channels[head.index].name,
              head.symbol,
              phase_lock,
              head.locked
              ));
        check(settled == head.settled, $sformatf(
              "%s symbol %0d (%s): settled %0b, reference %0b for V %0d and M %0d",
              channels[head.index].name,
              head.symbol,
              kind_name(
                  head.kind
              ),
              settled,
              head.settled,
              head.variance,
              head.mean
              ));
        if (head.required >= 0)
          check_always(settled == head.required[0], $sformatf(
                       "%s symbol %0d (%s): settled %0b, the rule gives %0b",
                       channels[head.index].name,
                       head.symbol,
                       kind_name(
                           head.kind
                       ),
                       settled,
                       head.required[0]
                       ));
        judged[head.kind][head.settled]++;
        design_judged[head.kind][settled]++;
        if (settled != head.settled) judgement_errors[head.kind]++;
        if (phase_lock) begin
          channels[head.index].design_locked++;
          if (channels[head.index].design_first_lock < 0)
            channels[head.index].design_first_lock = head.symbol;
        end
        if (phase_lock != head.locked || int'(status.error) != head.error) begin
          if (channels[head.index].mismatches == 0)
            channels[head.index].first_mismatch = $sformatf(
                "symbol %0d: phase lock %0b error word %0d, reference %0b and %0d",
                head.symbol,
                phase_lock,
                status.error,
                head.locked,
                head.error
            );
          channels[head.index].mismatches++;
        end
      end
    end else begin
      check(!phase_lock, "phase lock without a symbol");
    end

    if (lock_event.valid) begin
      if (event_queue.size() == 0 || event_queue[0].cycle + OUTPUT_DELAY + 1 != cycle) begin
        check(1'b0, "lock event that the model does not give");
      end else begin
        head = event_queue.pop_front();
        check(
            lock_event.channel == head.channel && lock_event.acquired == head.acquired
                && lock_event.lost == head.lost,
            "lock event differs from the model");
        if (lock_event.acquired) channels[head.index].acquired_at.push_back(head.symbol);
        if (lock_event.lost) channels[head.index].lost_at.push_back(head.symbol);
      end
    end else begin
      check(event_queue.size() == 0 || event_queue[0].cycle + OUTPUT_DELAY + 1 != cycle,
            "lock event missing");
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    monitor();
    pass  = '0;
    flags = '0;
    clear = '0;
  endtask

  // Clear as the ingress does, spaced for the wipes, in a cycle without a pass and never with a
  // pass of the channel in flight
  task automatic clear_channel(input channel_t channel);
    while (pass.valid || cycle - last_clear_any <= CLEAR_SPAN
           || cycle - last_pass[channel] <= IN_FLIGHT_CYCLES) begin
      next_cycle();
    end
    clear = '{valid: 1'b1, channel: channel};
    last_clear[channel] = cycle;
    last_clear_any = cycle;
  endtask

  // Note a pass of a channel, which must come at least CLEAR_TO_PASS cycles after its clear
  function automatic void note_pass(input channel_t channel);
    check(cycle - last_clear[channel] >= CLEAR_TO_PASS, "testbench passed too soon after a clear");
    last_pass[channel] = cycle;
  endfunction

  // Send one symbol of a channel with its current phase error and noise
  task automatic send(input int index, input real snr_db, input bit pilot, input bit blind);
    real point_i;
    real point_q;
    real sample_i;
    real sample_q;
    real sigma;
    real angle;
    real amplitude;
    int  a_i;
    int  a_q;
    int  e3_i;
    int  e3_q;
    int  error;
    bit  locked;
    bit  acquired;
    bit  lost;
    bit  unscaled_acquired;
    bit  unscaled_lost;
    bit  judgement;
    int  kind;
    int  variance;
    int  mean;
    int  mode;
    next_cycle();
    mode = blind ? MODEL_BLIND : channels[index].mode;
    draw_point(pilot ? MODEL_QPSK : channels[index].mode, point_i, point_q);
    angle = (channels[index].phase + 360.0 * channels[index].turn * channels[index].symbols)
        * PI / 180.0;
    sigma = $sqrt($pow(10.0, -snr_db / 10.0) / 2.0);
    sample_i = point_i * $cos(angle) - point_q * $sin(angle) + sigma * gaussian();
    sample_q = point_i * $sin(angle) + point_q * $cos(angle) + sigma * gaussian();

    // Scale the symbol to the amplitude of the power target
    amplitude = $pow(2.0, real'(channels[index].gain_target) / 64.0);
    sample_i = amplitude * sample_i;
    sample_q = amplitude * sample_q;

    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channels[index].channel;
    note_pass(pass.channel);
    pass.symbol_count = symbol_count_t'(channels[index].symbols);
    pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
    pass.configuration.constellation_mode = constellation_mode_e'(mode);
    pass.configuration.detector = DETECTOR_E3;
    pass.configuration.hierarchical = channels[index].hierarchical;
    pass.configuration.gain_target = 8'(channels[index].gain_target);
    pass.loop_hold = hold_loop;
    pass.symbol.i = quantize(sample_i);
    pass.symbol.q = quantize(sample_q);
    flags = '0;
    flags.frame_lock = pilot;
    flags.pilot = pilot;
    flags.pilot_label = {point_q < 0.0, point_i < 0.0};
    freq = '0;

    // Predict the error word and the lock state from the model
    locked = channels[index].model.locked;
    judgement = lock_settled(
        channels[index].model,
        mode,
        channels[index].hierarchical,
        pilot,
        channels[index].gain_target
    );
    variance = variance_of(channels[index].model);
    mean = channels[index].model.mean;
    decide(mode, channels[index].hierarchical && !locked, pilot, int'(flags.pilot_label),
           int'(pass.symbol.i), int'(pass.symbol.q), a_i, a_q);
    e3_i = a_i;
    e3_q = a_q;
    e3_point(mode, pilot, channels[index].gain_target, e3_i, e3_q);
    error = error_word(2, int'(pass.symbol.i), int'(pass.symbol.q), e3_i, e3_q);
    if (locked && !pilot && !blind && channels[index].hierarchical) begin
      int hier_i;
      int hier_q;
      decide(mode, 1'b1, 1'b0, 0, int'(pass.symbol.i), int'(pass.symbol.q), hier_i, hier_q);
      channels[index].full_after_lock++;
      if (hier_i != a_i || hier_q != a_q) channels[index].differing_after_lock++;
    end
    lock_update(channels[index].model, error, channels[index].symbols, mode,
                channels[index].hierarchical, pilot || hold_loop, acquired, lost,
                channels[index].gain_target);
    lock_update(channels[index].unscaled, error, channels[index].symbols, mode,
                channels[index].hierarchical, pilot || hold_loop, unscaled_acquired, unscaled_lost);
    if (acquired) channels[index].model_acquired.push_back(channels[index].symbols);
    if (lost) channels[index].model_lost.push_back(channels[index].symbols);
    if (unscaled_acquired && channels[index].unscaled_acquired_at < 0)
      channels[index].unscaled_acquired_at = channels[index].symbols;
    if (!pilot && !hold_loop) begin
      channels[index].variance_sum += variance_of(channels[index].model);
      channels[index].variance_count++;
    end

    // Expect a zero error on the pilots of a frame-locked channel
    if (pilot) begin
      error = 0;
    end
    kind = pilot ? PASS_COASTING : (hold_loop ? PASS_HELD : (blind ? PASS_BLIND : PASS_WRITTEN));
    expect_queue.push_back('{cycle: cycle, index: index, symbol: channels[index].symbols,
                           channel: pass.channel, error: error, locked: locked,
                           acquired: acquired, lost: lost, settled: judgement, required: -1,
                           kind: kind, variance: variance, mean: mean});
    if (acquired || lost) begin
      event_queue.push_back('{cycle: cycle, index: index, symbol: channels[index].symbols,
                            channel: pass.channel, error: error, locked: locked,
                            acquired: acquired, lost: lost, settled: judgement, required: -1,
                            kind: kind, variance: variance, mean: mean});
    end
    channels[index].symbols++;
  endtask

  // Send a symbol whose e3 error word is exactly the given value, inside the inner 16-QAM square
  task automatic send_word(input int index, input int word, input int base = 1295,
                           input bit held = 1'b0, input bit coasting = 1'b0,
                           input int required = -1);
    int a_i;
    int a_q;
    int error;
    bit locked;
    bit acquired;
    bit lost;
    bit judgement;
    int kind;
    int variance;
    int mean;
    next_cycle();
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channels[index].channel;
    note_pass(pass.channel);
    pass.symbol_count = symbol_count_t'(channels[index].symbols);
    pass.configuration = rotated_config(symbol_config(gained_config(CONFIG_RESET)));
    pass.configuration.constellation_mode = constellation_mode_e'(channels[index].mode);
    pass.configuration.detector = DETECTOR_E3;
    pass.configuration.hierarchical = channels[index].hierarchical;
    pass.configuration.gain_target = 8'(channels[index].gain_target);
    pass.symbol.i = signal_t'(base - 16 * word);
    pass.symbol.q = signal_t'(base + 16 * word);
    pass.loop_hold = held;
    flags = '0;
    flags.frame_lock = coasting;
    flags.pilot = coasting;
    freq = '0;
    locked = channels[index].model.locked;
    judgement = lock_settled(
        channels[index].model,
        channels[index].mode,
        channels[index].hierarchical,
        coasting,
        channels[index].gain_target
    );
    variance = variance_of(channels[index].model);
    mean = channels[index].model.mean;
    decide(channels[index].mode, channels[index].hierarchical && !locked, 1'b0, 0,
           int'(pass.symbol.i), int'(pass.symbol.q), a_i, a_q);
    error = error_word(2, int'(pass.symbol.i), int'(pass.symbol.q), a_i, a_q);
    check(error == word, $sformatf("edge symbol gives error word %0d, not %0d", error, word));
    lock_update(channels[index].model, error, channels[index].symbols, channels[index].mode,
                channels[index].hierarchical, held || coasting, acquired, lost,
                channels[index].gain_target);

    // Expect a zero error on a pilot, whose label is that of the first quadrant
    if (coasting) error = 0;
    kind = coasting ? PASS_COASTING : (held ? PASS_HELD : PASS_WRITTEN);
    expect_queue.push_back('{cycle: cycle, index: index, symbol: channels[index].symbols,
                           channel: pass.channel, error: error, locked: locked,
                           acquired: acquired, lost: lost, settled: judgement,
                           required: required, kind: kind, variance: variance, mean: mean});
    if (acquired || lost) begin
      event_queue.push_back('{cycle: cycle, index: index, symbol: channels[index].symbols,
                            channel: pass.channel, error: error, locked: locked,
                            acquired: acquired, lost: lost, settled: judgement,
                            required: required, kind: kind, variance: variance, mean: mean});
    end
    channels[index].symbols++;
    repeat (MIN_SPACING - 1) next_cycle();
  endtask

  // Error word E3 whose clipped lock error is e at the channel's power target
  function automatic int word_for(input int index, input int e);
    return e * (4 >> lock_octaves(channels[index].gain_target));
  endfunction

  function automatic int variance_of(input lock_state_t state);
    return state.moment - floor_shift(longint'(state.mean) * state.mean, 8);
  endfunction

  // Pick the next error word that moves the model's variance toward a target. With side -1 the
  // variance read by the next symbol stays at or below the target, with +1 at or above it.
  function automatic int steer(input int index, input int target, input int side, output bit hit);
    lock_state_t trial;
    bit acquired;
    bit lost;
    int best;
    int best_distance;
    int variance;
    best = 0;
    best_distance = 1 << 30;
    hit = 1'b0;
    for (int e = -20; e <= 20; e++) begin
      trial = channels[index].model;
      lock_update(trial, word_for(index, e), 1, channels[index].mode, channels[index].hierarchical,
                  1'b0, acquired, lost, channels[index].gain_target);
      variance = variance_of(trial);
      if ((side < 0 && variance > target) || (side > 0 && variance < target)) continue;
      if (magnitude(variance - target) < best_distance) begin
        best_distance = magnitude(variance - target);
        best = word_for(index, e);
      end
    end
    hit = best_distance == 0;
    return best;
  endfunction

  // Hold the variance near a level for a number of symbols
  task automatic hold_variance(input int index, input int target, input int symbols);
    bit hit;
    for (int count = 0; count < symbols; count++) send_word(index, steer(index, target, 0, hit));
  endtask

  // Bring the variance exactly onto a threshold from one side, within a number of symbols
  task automatic land_on(input int index, input int target, input int side, input int limit,
                         output bit landed);
    bit hit;
    landed = 1'b0;
    for (int count = 0; count < limit && !landed; count++) begin
      send_word(index, steer(index, target, side, hit));
      landed = hit;
    end
  endtask

  // Put the variance exactly on both thresholds, where quiet and loud must still be decided
  task automatic test_threshold_edges();
    bit landed;
    int count_before;
    int most_ticks;
    channels[2] = new_channel("16-QAM edges", 6'd17, MODEL_16QAM, 20.0, 0.0);

    $display("tb_lock: variance exactly on the entry threshold while counting ticks");
    while (channels[2].model.count == 0) hold_variance(2, 700, 1);
    land_on(2, 901, -1, 200, landed);
    check(landed && channels[2].model.count > 0,
          "variance never landed on the entry threshold with ticks counted");
    check(magnitude(channels[2].model.mean) < 100,
          "the mean keeps the entry test from the variance");
    send_word(2, 0);
    check(channels[2].model.count == 0, "a variance on the entry threshold counts as quiet");
    while (!channels[2].model.locked) hold_variance(2, 700, 1);

    $display("tb_lock: variance above the exit threshold across two ticks keeps the lock");
    while (channels[2].symbols % TICK_PERIOD != 40) hold_variance(2, 200, 1);
    most_ticks = 0;
    for (int count = 0; count < 100; count++) begin
      hold_variance(2, 450, 1);
      if (channels[2].model.count > most_ticks) most_ticks = channels[2].model.count;
    end
    while (variance_of(channels[2].model) >= 328) hold_variance(2, 200, 1);
    hold_variance(2, 200, 1);
    check(
        most_ticks == LOSS_TICKS - 1 && channels[2].model.locked
          && channels[2].model.count == 0 && channels[2].lost_at.size() == 0,
        $sformatf(
        "loud run over two ticks: %0d loud ticks counted, locked %0b",
        most_ticks,
        channels[2].model.locked
        ));

    $display("tb_lock: variance exactly on the exit threshold at a tick with loud ticks counted");
    while (channels[2].model.count == 0) hold_variance(2, 600, 1);
    landed = 1'b0;
    for (int count = 0; count < 2 * TICK_PERIOD && !landed; count++) begin
      bit hit;
      send_word(2, steer(2, 328, 1, hit));
      landed = hit && channels[2].symbols % TICK_PERIOD == 0;
    end
    check(landed && channels[2].model.locked && channels[2].model.count > 0,
          "variance never landed on the exit threshold before a tick with loud ticks counted");
    count_before = channels[2].model.count;
    send_word(2, steer(2, 500, 1, landed));
    check(
        count_before == LOSS_TICKS - 1 ? !channels[2].model.locked
          : channels[2].model.count == count_before + 1,
        "a variance on the exit threshold is not loud at a tick");
    while (channels[2].model.locked) hold_variance(2, 500, 1);
    repeat (OUTPUT_DELAY + 4) next_cycle();
    $display("tb_lock: %s acquired at %0d, lost at %0d", channels[2].name,
             channels[2].acquired_at[0], channels[2].lost_at[0]);
  endtask

  // Pick the next error word that moves the model's mean toward a target from below
  function automatic int steer_mean(input int index, input int target, output bit hit);
    lock_state_t trial;
    bit acquired;
    bit lost;
    int best;
    int best_distance;
    best = 0;
    best_distance = 1 << 30;
    hit = 1'b0;
    for (int e = -31; e <= 31; e++) begin
      trial = channels[index].model;
      lock_update(trial, word_for(index, e), 1, channels[index].mode, channels[index].hierarchical,
                  1'b0, acquired, lost, channels[index].gain_target);
      if (trial.mean > target) continue;
      if (target - trial.mean < best_distance) begin
        best_distance = target - trial.mean;
        best = word_for(index, e);
      end
    end
    hit = best_distance == 0;
    return best;
  endfunction

  // Put the mean exactly on its entry threshold while the variance is low and ticks are counted
  task automatic test_mean_edge();
    bit hit;
    channels[2] = new_channel("16-QAM mean edge", 6'd17, MODEL_16QAM, 20.0, 0.0);
    clear_channel(channels[2].channel);
    next_cycle();
    $display("tb_lock: mean exactly on the entry threshold while counting ticks");
    while (channels[2].model.count == 0) hold_variance(2, 300, 1);
    hit = 1'b0;
    for (int count = 0; count < 2000 && !hit; count++) begin
      int target;
      bit step_hit;
      target = channels[2].model.mean + 1 < 100 ? channels[2].model.mean + 1 : 100;
      send_word(2, steer_mean(2, target, step_hit));
      hit = channels[2].model.mean == 100;
    end
    check(hit && channels[2].model.count > 0 && variance_of(channels[2].model) < 901,
          "mean never landed on its entry threshold with a low variance and ticks counted");
    send_word(2, 0);
    check(channels[2].model.count == 0, "a mean on the entry threshold counts as quiet");
    repeat (OUTPUT_DELAY + 4) next_cycle();
  endtask

  // One held-phase case
  typedef struct {
    int  set;
    real snr_db;
    real angle;
  } held_case_t;

  // Phase error held on many channels at once, each from the default context
  task automatic test_held();
    string set_names[HELD_SETS] = '{
        "QPSK",
        "8PSK",
        "16-QAM full",
        "16-QAM hierarchical",
        "64-QAM full",
        "64-QAM nested"
    };
    int set_modes[HELD_SETS] = '{
        MODEL_QPSK,
        MODEL_8PSK,
        MODEL_16QAM,
        MODEL_16QAM,
        MODEL_64QAM,
        MODEL_64QAM
    };
    bit set_hierarchical[HELD_SETS] = '{0, 0, 0, 1, 0, 1};
    real never_degrees[HELD_SETS] = '{15.0, 10.0, 10.0, 10.0, 6.0, 6.0};
    real always_degrees[HELD_SETS] = '{6.0, 4.0, 4.0, 2.0, 1.0, 1.0};
    real snrs[2] = '{20.0, 30.0};
    held_case_t cases[$];
    real angles[$];
    real hang_up;
    int first;
    int index;
    int id;

    // List the cases, one channel each
    for (int set = 0; set < HELD_SETS; set++) begin
      hang_up = set_modes[set] == MODEL_8PSK ? 22.5 : 45.0;
      angles = '{
          0.0,
          1.0,
          always_degrees[set],
          never_degrees[set] - 1.0,
          never_degrees[set],
          never_degrees[set] + 5.0,
          hang_up - 10.0,
          hang_up
      };
      foreach (angles[k]) begin
        bit repeated;
        repeated = 1'b0;
        for (int j = 0; j < k; j++) if (angles[j] == angles[k]) repeated = 1'b1;
        if (repeated) continue;
        foreach (snrs[n]) cases.push_back('{set: set, snr_db: snrs[n], angle: angles[k]});
      end
    end
    $display("tb_lock: held phase error, %0d cases of %0d symbols from the default context",
             cases.size(), HELD_SYMBOLS);

    // Run them in groups on the held channels
    for (first = 0; first < cases.size(); first += HELD_CHANNELS) begin
      id = 0;
      for (int k = 0; k < HELD_CHANNELS && first + k < cases.size(); k++) begin
        held_case_t entry;
        entry = cases[first+k];
        while (id == 5 || id == 17 || id == 42) id++;
        index = 3 + k;
        channels[index] = new_channel(
            $sformatf(
                "%s %.0f dB %.1f deg", set_names[entry.set], entry.snr_db, entry.angle
            ),
            channel_t'(id),
            set_modes[entry.set],
            entry.snr_db,
            entry.angle,
            set_hierarchical[entry.set]
        );
        clear_channel(channel_t'(id));
        next_cycle();
        id++;
      end
      repeat (OUTPUT_DELAY + 4) next_cycle();
      for (int symbol = 0; symbol < HELD_SYMBOLS; symbol++) begin
        for (int k = 0; k < HELD_CHANNELS && first + k < cases.size(); k++) begin
          send(3 + k, channels[3+k].snr_db, 1'b0, 1'b0);
        end
      end
      repeat (OUTPUT_DELAY + 4) next_cycle();

      // Judge each channel against the lock angles
      for (int k = 0; k < HELD_CHANNELS && first + k < cases.size(); k++) begin
        held_case_t entry;
        bit acquired;
        int at;
        entry = cases[first+k];
        index = 3 + k;
        acquired = channels[index].acquired_at.size() > 0;
        at = acquired ? channels[index].acquired_at[0] : -1;
        $display("tb_lock: %s: lock acquired at %0d", channels[index].name, at);
        if (entry.angle >= never_degrees[entry.set] && entry.angle <= hang_up_of(entry.set))
          check(!acquired, $sformatf("%s: lock acquired at %0d", channels[index].name, at));
        if (entry.angle <= always_degrees[entry.set])
          check(
              acquired && at <= HELD_LOCK_LIMIT, $sformatf(
              "%s: lock acquired at %0d, later than %0d", channels[index].name, at, HELD_LOCK_LIMIT
              ));
      end
    end
  endtask

  function automatic real hang_up_of(input int set);
    return set == 1 ? 22.5 : 45.0;
  endfunction

  // Interleave both channels, each at the minimum spacing, for a number of symbol pairs
  task automatic run(input int pairs, input real decay, input real burst_db[STREAMS]);
    for (int count = 0; count < pairs; count++) begin
      for (int index = 0; index < STREAMS; index++) begin
        channels[index].phase = channels[index].phase * decay;
        send(index, burst_db[index] > -100.0 ? burst_db[index] : channels[index].snr_db,
             channels[index].symbols % 700 >= 650 && channels[index].symbols % 700 < 660, 1'b0);
        next_cycle();
      end
    end
  endtask

  function automatic channel_state_t new_channel(
      input string name, input channel_t channel, input int mode, input real snr_db,
      input real phase, input bit hierarchical = 1'b1, input int gain_target = 0);
    channel_state_t state;
    state.name = name;
    state.channel = channel;
    state.mode = mode;
    state.hierarchical = hierarchical;
    state.snr_db = snr_db;
    state.phase = phase;
    state.symbols = 0;
    state.model = lock_default();
    state.full_after_lock = 0;
    state.differing_after_lock = 0;
    state.gain_target = gain_target;
    state.turn = 0.0;
    state.profile = '{phase, phase, phase};
    state.unscaled = lock_default();
    state.unscaled_acquired_at = -1;
    state.model_acquired = {};
    state.model_lost = {};
    state.design_locked = 0;
    state.design_first_lock = -1;
    state.mismatches = 0;
    state.first_mismatch = "";
    state.variance_sum = 0;
    state.variance_count = 0;
    return state;
  endfunction

  // Check that an event fell in a window of symbols
  function automatic void expect_within(input int index, input string what, input int values[$],
                                        input int count, input int first, input int latest);
    int found;
    found = -1;
    foreach (values[k]) begin
      if (values[k] >= first && values[k] <= latest) found = values[k];
    end
    $display("tb_lock: %s %s at symbol %0d, window %0d to %0d", channels[index].name, what, found,
             first, latest);
    check(found >= 0, $sformatf(
          "%s: %s not within symbols %0d to %0d", channels[index].name, what, first, latest));
    check(values.size() == count, $sformatf(
          "%s: %0d %s events, expected %0d", channels[index].name, values.size(), what, count));
  endfunction

  // Decision sets of the threshold table
  localparam int SET_MODES[HELD_SETS] = '{
      MODEL_QPSK,
      MODEL_8PSK,
      MODEL_16QAM,
      MODEL_16QAM,
      MODEL_64QAM,
      MODEL_64QAM
  };
  localparam bit SET_HIERARCHICAL[HELD_SETS] = '{0, 0, 0, 1, 0, 1};
  localparam real SET_NEVER[HELD_SETS] = '{15.0, 10.0, 10.0, 10.0, 6.0, 6.0};
  localparam real SET_ALWAYS[HELD_SETS] = '{6.0, 4.0, 4.0, 2.0, 1.0, 1.0};

  // Edges of the scaled compare
  localparam int EDGE_ENTER = 0;
  localparam int EDGE_MEAN = 1;
  localparam int EDGE_LEAVE = 2;
  localparam int EDGE_KINDS = 3;
  localparam int VARIANCE_REACH = 3700;
  localparam int MOMENT_FLOOR = 32;
  localparam int UNBOUNDED = 1 << 20;

  // Power targets of the scaled passes: both ends of every half octave and the named ones
  int scaled_targets[$];
  int edge_targets[$] = '{
      -128,
      -120,
      -104,
      -88,
      -72,
      -48,
      -32,
      -24,
      0,
      8,
      24,
      40,
      56,
      72,
      88,
      104,
      127
  };
  int edge_hits[int][EDGE_KINDS][2];
  int edge_skips;

  function automatic string set_name(input int set);
    string names[HELD_SETS] = '{
        "QPSK",
        "8PSK",
        "16-QAM full",
        "16-QAM hierarchical",
        "64-QAM full",
        "64-QAM nested"
    };
    return names[set];
  endfunction

  function automatic string edge_name(input int kind, input int offset);
    string names[EDGE_KINDS] = '{"entry variance", "mean", "exit variance"};
    return $sformatf("%s %s", names[kind], offset < 0 ? "one below" : "on");
  endfunction

  function automatic thresholds_t channel_thresholds(input int index);
    return target_thresholds(
        channels[index].mode,
        channels[index].hierarchical
            && (channels[index].mode == MODEL_16QAM || channels[index].mode == MODEL_64QAM),
        channels[index].gain_target
    );
  endfunction

  // Check the rule against the tables of the scaled thresholds
  task automatic test_scaled_rule();
    int variance_base[9] = '{819, 1434, 287, 389, 102, 328, 901, 48, 900};
    int variance_root[9] = '{1158, 2028, 406, 550, 144, 464, 1274, 68, 1273};
    int mean_base[4] = '{200, 130, 100, 48};
    int mean_root[3][4] = '{'{238, 155, 119, 57}, '{283, 184, 141, 68}, '{336, 219, 168, 81}};
    thresholds_t limits;
    $display("tb_lock: scaled thresholds from the power target");
    foreach (variance_base[n]) begin
      check_always(scaled_variance(variance_base[n], 1) == variance_root[n], $sformatf(
                   "variance threshold %0d scales to %0d at k = 1, the table gives %0d",
                   variance_base[n],
                   scaled_variance(
                       variance_base[n], 1
                   ),
                   variance_root[n]
                   ));
      check_always(scaled_variance(variance_base[n], 0) == variance_base[n],
                   "variance threshold moves at k = 0");
    end
    foreach (mean_base[n]) begin
      for (int q = 1; q <= 3; q++) begin
        check_always(scaled_mean(mean_base[n], q) == mean_root[q-1][n], $sformatf(
                     "mean threshold %0d scales to %0d at k = %0d, the table gives %0d",
                     mean_base[n],
                     scaled_mean(
                         mean_base[n], q
                     ),
                     q,
                     mean_root[q-1][n]
                     ));
      end
      check_always(scaled_mean(mean_base[n], 0) == mean_base[n], "mean threshold moves at k = 0");
    end
    check_always(target_step(-128) == -8 && target_step(-48) == -3 && target_step(-32
                 ) == -2 && target_step(-24) == -1 && target_step(-9) == -1 && target_step(-8
                 ) == 0 && target_step(0) == 0 && target_step(7) == 0 && target_step(8
                 ) == 1 && target_step(24) == 2 && target_step(40) == 3 && target_step(127) == 8,
                 "half octaves of the power target");

    // Check that the lock thresholds scale only below unit energy, over every power target
    for (int target = -128; target <= 127; target++) begin
      check_always(lock_step(target) == (target_step(target) < 0 ? target_step(target) : 0),
                   $sformatf("gain_target %0d: lock step %0d", target, lock_step(target)));
      if (target >= 120)
        check_always(target_step(target) == 8, $sformatf(
                     "gain_target %0d gives k %0d, not 8", target, target_step(target)));
      for (int set = 0; set < HELD_SETS; set++) begin
        thresholds_t listed;
        thresholds_t expected;
        listed   = lock_thresholds(SET_MODES[set], SET_HIERARCHICAL[set]);
        limits   = target_thresholds(SET_MODES[set], SET_HIERARCHICAL[set], target);
        expected = listed;

        // Scale by the half octaves left over whole octaves, the remainder of kL / 4
        if (target < -8)
          expected = '{
              enter: scaled_variance(listed.enter, target_step(target) % 4),
              mean: scaled_mean(listed.mean, target_step(target) % 4),
              leave: scaled_variance(listed.leave, target_step(target) % 4)
          };
        check_always(limits == expected, $sformatf(
                     "%s gain_target %0d: thresholds %0d/%0d/%0d, expected %0d/%0d/%0d",
                     set_name(
                         set
                     ),
                     target,
                     limits.enter,
                     limits.mean,
                     limits.leave,
                     expected.enter,
                     expected.mean,
                     expected.leave
                     ));
      end
    end
    for (int step = -8; step <= 8; step++) begin
      string line;
      line = "";
      for (int set = 0; set < HELD_SETS; set++) begin
        limits = target_thresholds(SET_MODES[set], SET_HIERARCHICAL[set], 16 * step);
        line   = {line, $sformatf(" %0d/%0d/%0d", limits.enter, limits.mean, limits.leave)};
      end
      $display("tb_lock: k %2d enter/mean/exit:%s", step, line);
    end
  endtask

  // Cost of one error word from a state: distance to the steered targets, to the limits and to a
  // held mean, and whether the targets are met exactly within the limits
  function automatic void steer_cost(input lock_state_t state, input int index, input int symbol,
                                     input int e, input int variance_low, input int variance_high,
                                     input int mean_limit, input int variance_target,
                                     input int mean_target, input int mean_hold,
                                     output lock_state_t trial, output int cost, output bit exact);
    bit acquired;
    bit lost;
    int variance;
    int miss;
    trial = state;
    lock_update(trial, word_for(index, e), symbol, channels[index].mode,
                channels[index].hierarchical, 1'b0, acquired, lost, channels[index].gain_target);
    variance = variance_of(trial);
    miss = 0;
    if (variance_target >= 0) miss += magnitude(variance - variance_target);
    if (mean_target >= 0) miss += magnitude(magnitude(trial.mean) - mean_target);
    cost = miss;
    if (variance < variance_low) cost += 1_000_000 + variance_low - variance;
    if (variance > variance_high) cost += 1_000_000 + variance - variance_high;
    if (magnitude(trial.mean) > mean_limit) cost += 1_000_000 + magnitude(trial.mean) - mean_limit;
    if (trial.locked != state.locked) cost += 100_000_000;
    exact = cost == miss && miss == 0;
    if (mean_hold >= 0) cost += magnitude(magnitude(trial.mean) - mean_hold);
  endfunction

  function automatic int word_of_step(input int step);
    return step % 2 == 1 ? -(step + 1) / 2 : step / 2;
  endfunction

  // Pick the error word whose next state lands nearest a target within limits on the variance
  // and the mean; a negative target is not steered, and a held mean pulls the mean along. Near
  // the target, look two words ahead, because a large word moves the moment only in coarse steps.
  function automatic int steer_within(
      input int index, input int variance_low, input int variance_high, input int mean_limit,
      input int variance_target, input int mean_target, output bit hit, input int mean_hold = -1);
    lock_state_t trial;
    lock_state_t second;
    int best;
    int best_cost;
    int cost;
    bit exact;
    best = 0;
    best_cost = 1 << 30;
    hit = 1'b0;
    for (int step = 0; step <= 62; step++) begin
      steer_cost(channels[index].model, index, channels[index].symbols, word_of_step(step),
                 variance_low, variance_high, mean_limit, variance_target, mean_target, mean_hold,
                 trial, cost, exact);
      if (exact) begin
        hit = 1'b1;
        return word_for(index, word_of_step(step));
      end
      if (cost < best_cost) begin
        best_cost = cost;
        best = word_for(index, word_of_step(step));
      end
    end
    if (best_cost > 400) return best;
    for (int step = 0; step <= 62; step++) begin
      steer_cost(channels[index].model, index, channels[index].symbols, word_of_step(step),
                 variance_low, variance_high, mean_limit, -1, -1, -1, trial, cost, exact);
      if (!exact) continue;
      for (int next = 0; next <= 62; next++) begin
        steer_cost(trial, index, channels[index].symbols + 1, word_of_step(next), variance_low,
                   variance_high, mean_limit, variance_target, mean_target, -1, second, cost,
                   exact);
        if (exact) return word_for(index, word_of_step(step));
      end
    end
    return best;
  endfunction

  task automatic restart_channel(input int index);
    repeat (OUTPUT_DELAY + 4) next_cycle();
    clear_channel(channels[index].channel);
    channels[index].model = lock_default();
    next_cycle();
  endtask

  // Land one scaled threshold exactly with ticks counted, judge it, then run on to the next lock
  // event. A design that judges the edge otherwise counts differently and moves that event.
  task automatic land_scaled_edge(input int index, input int kind, input int offset,
                                  output bit landed);
    thresholds_t limits;
    int target;
    int loud_level;
    int mean_hold;
    int count_before;
    bit hit;
    bit judged;
    limits = channel_thresholds(index);
    target = (kind == EDGE_ENTER ? limits.enter : (kind == EDGE_MEAN ? limits.mean : limits.leave))
        + offset;
    loud_level = limits.leave + (limits.leave / 8 > 8 ? limits.leave / 8 : 8);
    mean_hold = limits.leave < 4 * MOMENT_FLOOR ? 112 : -1;
    landed = 1'b0;
    for (int attempt = 0; attempt < 6 && !landed; attempt++) begin
      restart_channel(index);

      // Count quiet ticks from the default context
      for (int count = 0; count < 1000 && channels[index].model.count == 0; count++)
      send_word(index, 0, OUTER_BASE);
      if (channels[index].model.count == 0) continue;

      // Approach the edge without crossing it
      hit = 1'b0;
      if (kind == EDGE_LEAVE) begin
        for (int count = 0; count < 1000 && !channels[index].model.locked; count++)
        send_word(index, 0, OUTER_BASE);
        if (!channels[index].model.locked) continue;

        // Raise the mean first where the moment floor keeps the exit threshold out of reach
        for (
            int count = 0;
            count < 200 && mean_hold >= 0 && channels[index].model.locked && magnitude(
                channels[index].model.mean
            ) < mean_hold - 4;
            count++
        )
        send_word(index, steer_within(
                  index, -UNBOUNDED, limits.leave - 1, UNBOUNDED, -1, mean_hold, judged),
                  OUTER_BASE);
        for (
            int count = 0;
            count < 300 && channels[index].model.locked && channels[index].model.count == 0;
            count++
        )
        send_word(index, steer_within(
                  index, limits.leave, UNBOUNDED, UNBOUNDED, loud_level, -1, judged, mean_hold),
                  OUTER_BASE);
        for (
            int count = 0;
            count < 120 && !hit && channels[index].model.locked && channels[index].model.count > 0;
            count++
        )
        send_word(index, steer_within(
                  index, target, UNBOUNDED, UNBOUNDED, target, -1, hit, mean_hold), OUTER_BASE);
        landed = hit && channels[index].model.locked && channels[index].model.count > 0;
      end else begin
        for (
            int count = 0;
            count < 300 && !hit && !channels[index].model.locked && channels[index].model.count > 0;
            count++
        ) begin
          if (kind == EDGE_ENTER)
            send_word(index, steer_within(
                      index,
                      -UNBOUNDED,
                      target,
                      limits.mean - 1,
                      target,
                      -1,
                      hit,
                      target > 1024 ? limits.mean / 4 : -1
                      ), OUTER_BASE);
          else
            send_word(index, steer_within(
                      index, -UNBOUNDED, limits.enter - 1, target, -1, target, hit), OUTER_BASE);
        end
        landed = hit && !channels[index].model.locked && channels[index].model.count > 0;
      end
    end
    if (!landed) return;

    // Judge the landed state and check the rule's verdict in the reference
    count_before = channels[index].model.count;
    if (kind == EDGE_LEAVE) begin
      send_word(index, steer_within(
                index, limits.leave, UNBOUNDED, UNBOUNDED, loud_level, -1, judged), OUTER_BASE);
      judged = offset < 0 ? channels[index].model.locked && channels[index].model.count == 0
          : !channels[index].model.locked || channels[index].model.count >= count_before;
    end else begin
      send_word(index, steer_within(index, -UNBOUNDED, limits.enter - 1, limits.mean - 1, -1, 0, hit
                ), OUTER_BASE);
      judged = offset < 0 ? channels[index].model.locked || channels[index].model.count > 0
          : channels[index].model.count == 0;
    end
    check_always(judged, $sformatf(
                 "%s: the reference judges the %s edge %0d against the rule",
                 channels[index].name,
                 edge_name(
                     kind, offset
                 ),
                 target
                 ));

    // Run on to the event that shows the count
    if (kind == EDGE_LEAVE) begin
      for (int count = 0; count < 400 && channels[index].model.locked; count++)
      send_word(index, steer_within(
                index, limits.leave, UNBOUNDED, UNBOUNDED, loud_level, -1, judged), OUTER_BASE);
      check_always(!channels[index].model.locked, $sformatf(
                   "%s: no loss after the %s edge", channels[index].name, edge_name(kind, offset)));
    end else begin
      for (int count = 0; count < 1000 && !channels[index].model.locked; count++)
      send_word(index, steer_within(index, -UNBOUNDED, limits.enter - 1, limits.mean - 1, -1, 0, hit
                ), OUTER_BASE);
      check_always(channels[index].model.locked, $sformatf(
                   "%s: no lock after the %s edge", channels[index].name, edge_name(kind, offset)));
    end
  endtask

  // Hold the variance and the mean exactly on and one below every scaled threshold
  task automatic test_scaled_edges();
    thresholds_t limits;
    int first_errors;
    first_errors = errors;
    edge_skips   = 0;
    $display("tb_lock: scaled thresholds met exactly at %0d power targets", edge_targets.size());
    foreach (edge_targets[n]) begin
      for (int kind = 0; kind < EDGE_KINDS; kind++) edge_hits[edge_targets[n]][kind] = '{0, 0};
      for (int set = 0; set < HELD_SETS; set++) begin
        bit quiet_possible;
        channels[2] = new_channel(
            $sformatf(
                "%s edges gain_target %0d (k %0d)",
                set_name(
                    set
                ),
                edge_targets[n],
                target_step(
                    edge_targets[n]
                )
            ),
            6'd17,
            SET_MODES[set],
            20.0,
            0.0,
            SET_HIERARCHICAL[set],
            edge_targets[n]
        );
        limits = channel_thresholds(2);

        // Skip a set that is never quiet after a clear with a small mean: S stays at or above its
        // floor, so only a mean near its own threshold, or none at all, brings V under the entry
        quiet_possible = limits.enter >
            MOMENT_FLOOR - floor_shift(longint'(limits.mean - 1) * (limits.mean - 1), 8);
        if (limits.enter <= MOMENT_FLOOR) begin
          $display(
              "tb_lock: %s: %s after a clear (entry %0d, mean %0d, moment floor %0d), not steered",
              channels[2].name,
              quiet_possible ? "quiet only with a mean near its threshold" : "never quiet",
              limits.enter, limits.mean, MOMENT_FLOOR);
          edge_skips++;
          continue;
        end
        for (int kind = 0; kind < EDGE_KINDS; kind++) begin
          for (int offset = -1; offset <= 0; offset++) begin
            int target;
            bit landed;
            target = (kind == EDGE_ENTER ? limits.enter : (kind == EDGE_MEAN ? limits.mean
                : limits.leave)) + offset;
            if (kind != EDGE_MEAN && target > VARIANCE_REACH) begin
              $display("tb_lock: %s: %s edge %0d beyond the reach of a clipped error",
                       channels[2].name, edge_name(kind, offset), target);
              edge_skips++;
              continue;
            end
            land_scaled_edge(2, kind, offset, landed);

            // Report a variance under the moment floor that the steering misses
            if (!landed && kind != EDGE_MEAN && target < MOMENT_FLOOR) begin
              $display("tb_lock: %s: %s edge %0d under the moment floor, not reached by steering",
                       channels[2].name, edge_name(kind, offset), target);
              edge_skips++;
              continue;
            end
            check_always(landed, $sformatf(
                         "%s: the %s edge %0d never landed",
                         channels[2].name,
                         edge_name(
                             kind, offset
                         ),
                         target
                         ));
            if (landed) edge_hits[edge_targets[n]][kind][offset+1]++;
          end
        end
        repeat (OUTPUT_DELAY + 4) next_cycle();
        if (channels[2].mismatches > 0)
          $display(
              "tb_lock: %s: %0d passes differ, first at %s",
              channels[2].name,
              channels[2].mismatches,
              channels[2].first_mismatch
          );
      end
      $display(
          "tb_lock: gain_target %0d (k %0d): sets landed on entry %0d/%0d, mean %0d/%0d, exit %0d/%0d (one below/on)",
          edge_targets[n], target_step(edge_targets[n]), edge_hits[edge_targets[n]][EDGE_ENTER][0],
          edge_hits[edge_targets[n]][EDGE_ENTER][1], edge_hits[edge_targets[n]][EDGE_MEAN][0],
          edge_hits[edge_targets[n]][EDGE_MEAN][1], edge_hits[edge_targets[n]][EDGE_LEAVE][0],
          edge_hits[edge_targets[n]][EDGE_LEAVE][1]);
      for (int kind = 0; kind < EDGE_KINDS; kind++)
      check_always(
          edge_hits[edge_targets[n]][kind][0] > 0 && edge_hits[edge_targets[n]][kind][1] > 0,
          $sformatf(
          "gain_target %0d: no set lands on both sides of the %s edge",
          edge_targets[n],
          edge_name(
              kind, 0
          )
          ));
    end
    $display("tb_lock: scaled edges: %0d edges or sets out of reach, %0d checks failed",
             edge_skips, errors - first_errors);
  endtask

  // Judge one word settled by a held and by a coasting pass, and give the rule's answer for the
  // held one
  task automatic judge_settled(input int index, input int required);
    send_word(index, 0, 1295, 1'b1, 1'b0, required);
    send_word(index, 0, 1295, 1'b0, 1'b1);
  endtask

  // A quiet word is settled at once under a full decision set, and under the hierarchical set
  // only from four quiet ticks on
  task automatic test_settled();
    int first_errors;
    first_errors = errors;
    $display("tb_lock: settled judgement under a full and under the hierarchical decision set");
    for (int set = 0; set < 2; set++) begin
      bit hierarchical;
      hierarchical = set == 1;
      channels[2] = new_channel(
          hierarchical ? "16-QAM hierarchical settled" : "16-QAM full settled",
          6'd17,
          MODEL_16QAM,
          20.0,
          0.0,
          hierarchical
      );
      restart_channel(2);

      // Bring the word down to the first quiet read, where C is still 0
      for (
          int count = 0;
          count < 1000 && !lock_quiet(channels[2].model, MODEL_16QAM, hierarchical, 1'b0);
          count++
      )
      send_word(2, 0);
      check_always(lock_quiet(channels[2].model, MODEL_16QAM, hierarchical, 1'b0
                   ) && channels[2].model.count == 0, $sformatf(
                   "%s: no quiet word with C = 0", channels[2].name));
      $display("tb_lock: %s: quiet with C = 0 at symbol %0d, the rule gives settled %0b",
               channels[2].name, channels[2].symbols, !hierarchical);
      judge_settled(2, hierarchical ? 0 : 1);
      if (!hierarchical) continue;

      // Count quiet ticks up to C = 7, judging the word at each
      for (int ticks = 1; ticks <= 7; ticks++) begin
        for (int count = 0; count < 200 && channels[2].model.count < ticks; count++)
        send_word(2, 0);
        check_always(channels[2].model.count == ticks && !channels[2].model.locked, $sformatf(
                     "%s: C = %0d not reached", channels[2].name, ticks));
        $display("tb_lock: %s: quiet with C = %0d at symbol %0d, the rule gives settled %0b",
                 channels[2].name, ticks, channels[2].symbols, ticks >= 4);
        judge_settled(2, ticks >= 4 ? 1 : 0);
      end

      // Leave the acquisition set at lock, after which the pass judges with the full set
      for (int count = 0; count < 200 && !channels[2].model.locked; count++) send_word(2, 0);
      check_always(channels[2].model.locked, $sformatf("%s: no lock", channels[2].name));
      send_word(2, 0);
      judge_settled(2, -1);
    end
    repeat (OUTPUT_DELAY + 4) next_cycle();
    $display("tb_lock: settled judgement: %0d checks failed", errors - first_errors);
  endtask

  // One case of the clipped error: a power target, a word of alternating sign and the outcome
  typedef struct {
    int target;
    int word;
    bit locks;
  } clip_case_t;

  // Alternate the sign of one E3 word on QPSK channels either side of the octave steps of the
  // error. Each word gives e = +-7, or 7 and -8, which is quiet, or e = +-15, which is not, so the
  // lock tells the octaves n that the pass used.
  task automatic test_normalized_clip();
    clip_case_t cases[9] = '{
        '{target: -56, word: 30, locks: 1'b1},
        '{target: -57, word: 30, locks: 1'b0},
        '{target: -57, word: 14, locks: 1'b1},
        '{target: -120, word: 15, locks: 1'b1},
        '{target: -120, word: 30, locks: 1'b0},
        '{target: -121, word: 15, locks: 1'b0},
        '{target: -121, word: 7, locks: 1'b1},
        '{target: -128, word: 15, locks: 1'b0},
        '{target: -128, word: 7, locks: 1'b1}
    };
    int octave_targets[5] = '{-56, -57, -120, -121, -128};
    int expected_octaves[5] = '{0, 1, 1, 2, 2};
    int expected_levels[5] = '{-3, 0, -3, 0, 0};
    int clip_words[8] = '{100, 100, -7, -7, -7, -40, 30, -30};
    int clip_targets[8] = '{-56, -57, -56, -57, -121, -128, 0, 0};
    int clip_values[8] = '{25, 31, -2, -4, -7, -31, 7, -8};
    int first_errors;
    first_errors = errors;
    $display("tb_lock: error taken whole octaves larger at targets -56 to -128");

    // Check the reference's octaves, remaining half octaves and clip
    foreach (octave_targets[n]) begin
      int octaves;
      int level;
      octaves = lock_octaves(octave_targets[n]);
      level   = threshold_step(octave_targets[n]);
      check_always(octaves == expected_octaves[n] && level == expected_levels[n], $sformatf(
                   "gain_target %0d: n %0d and k %0d in the reference, expected %0d and %0d",
                   octave_targets[n],
                   octaves,
                   level,
                   expected_octaves[n],
                   expected_levels[n]
                   ));
    end
    foreach (clip_words[n]) begin
      int clipped;
      clipped = clipped_error(clip_words[n], clip_targets[n]);
      check_always(clipped == clip_values[n], $sformatf(
                   "E3 %0d at gain_target %0d clips to %0d in the reference, expected %0d",
                   clip_words[n],
                   clip_targets[n],
                   clipped,
                   clip_values[n]
                   ));
    end

    // Run every case on its own channel from a clear
    foreach (cases[k]) begin
      channels[3+k] = new_channel(
          $sformatf(
              "QPSK words of +-%0d at gain_target %0d", cases[k].word, cases[k].target
          ),
          channel_t'(20 + k),
          MODEL_QPSK,
          20.0,
          0.0,
          1'b0,
          cases[k].target
      );
      clear_channel(channel_t'(20 + k));
      next_cycle();
    end
    repeat (OUTPUT_DELAY + 4) next_cycle();
    for (int symbol = 0; symbol < 1200; symbol++) begin
      foreach (cases[k]) send_word(3 + k, symbol % 2 == 0 ? cases[k].word : -cases[k].word, 2896);
    end
    repeat (OUTPUT_DELAY + 4) next_cycle();
    foreach (cases[k]) begin
      $display("tb_lock: %s (n %0d): reference locked %0b, design lock event at %0d",
               channels[3+k].name, lock_octaves(cases[k].target), channels[3+k].model.locked,
               channels[3+k].acquired_at.size() > 0 ? channels[3+k].acquired_at[0] : -1);
      check_always(
          channels[3+k].model.locked == cases[k].locks
            && (channels[3+k].acquired_at.size() > 0) == cases[k].locks
            && (channels[3+k].design_locked > 0) == cases[k].locks,
          $sformatf(
          "%s: %0d lock events, reference locked %0b, expected %s",
          channels[3+k].name,
          channels[3+k].acquired_at.size(),
          channels[3+k].model.locked,
          cases[k].locks ? "a lock" : "none"
          ));
    end
    $display("tb_lock: normalized clip: %0d checks failed", errors - first_errors);
  endtask

  // Send held and coasting passes on the word as it stands, counting those whose judgement would
  // differ under the table's thresholds or under thresholds scaled by the full k, and the
  // coasting pilots whose judgement would differ under the hierarchical set
  task automatic judge_still(input int index, inout int telling, inout int pilot_telling);
    thresholds_t listed;
    thresholds_t full;
    lock_state_t word;
    int step;
    bit coasting;
    bit acquisition;
    bit judgement;
    bit table_settled;
    bit full_settled;
    step = target_step(channels[index].gain_target);
    for (int count = 0; count < 6; count++) begin
      coasting = count >= 3;
      listed = lock_thresholds(channels[index].mode, channels[index].hierarchical && !coasting);
      full = '{
          enter: scaled_variance(listed.enter, step),
          mean: scaled_mean(listed.mean, step),
          leave: scaled_variance(listed.leave, step)
      };
      word = channels[index].model;
      acquisition = channels[index].hierarchical && !coasting && !word.locked;
      judgement = lock_settled(
          word,
          channels[index].mode,
          channels[index].hierarchical,
          coasting,
          channels[index].gain_target
      );
      table_settled = variance_of(word) < listed.enter && magnitude(word.mean) < listed.mean &&
          (!acquisition || word.count >= SETTLED_TICKS);
      full_settled = variance_of(word) < full.enter && magnitude(word.mean) < full.mean &&
          (!acquisition || word.count >= SETTLED_TICKS);
      if (judgement != table_settled || judgement != full_settled) telling++;
      if (coasting && judgement != lock_settled(
              word,
              channels[index].mode,
              channels[index].hierarchical,
              1'b0,
              channels[index].gain_target
          ))
        pilot_telling++;
      send_word(index, 0, 1295, !coasting, coasting);
    end
  endtask

  // Judge the word read by held and coasting passes with the scaled entry thresholds
  task automatic test_quiet_judgement();
    int targets[4] = '{-48, 0, 40, 127};
    int levels[3] = '{1200, 600, 200};
    int first_errors;
    int telling;
    int pilot_telling;
    first_errors  = errors;
    pilot_telling = 0;
    $display("tb_lock: settled judgement of held and coasting passes at %0d power targets",
             $size(targets));
    foreach (targets[t]) begin
      channels[2] = new_channel(
          $sformatf(
              "16-QAM hierarchical judged at gain_target %0d (k %0d)",
              targets[t],
              target_step(
                  targets[t]
              )
          ),
          6'd17,
          MODEL_16QAM,
          20.0,
          0.0,
          1'b1,
          targets[t]
      );
      restart_channel(2);
      telling = 0;
      judge_still(2, telling, pilot_telling);
      foreach (levels[n]) begin
        hold_variance(2, levels[n], 150);
        $display("tb_lock: %s: variance %0d mean %0d, quiet %0b", channels[2].name, variance_of(
                 channels[2].model), channels[2].model.mean, lock_quiet(
                 channels[2].model, MODEL_16QAM, 1'b1, 1'b0, targets[t]));
        judge_still(2, telling, pilot_telling);
      end

      // Hold a low variance with a small mean, where the full set of the pilots tells the scaled
      // thresholds from the table's before the hierarchical set counts four quiet ticks
      for (int count = 0; count < 150; count++) begin
        bit hit;
        send_word(2, steer_within(2, -UNBOUNDED, UNBOUNDED, UNBOUNDED, 60, 0, hit));
      end
      $display("tb_lock: %s: variance %0d mean %0d, C %0d, settled %0b", channels[2].name,
               variance_of(channels[2].model), channels[2].model.mean, channels[2].model.count,
               lock_settled(channels[2].model, MODEL_16QAM, 1'b1, 1'b0, targets[t]));
      judge_still(2, telling, pilot_telling);
      repeat (OUTPUT_DELAY + 4) next_cycle();
      $display("tb_lock: %s: %0d held or coasting passes tell the lock thresholds from others",
               channels[2].name, telling);
      if (targets[t] != 0)
        check_always(
            telling > 0, $sformatf(
            "%s: no held or coasting pass tells the lock thresholds from others", channels[2].name
            ));
    end
    $display(
        "tb_lock: %0d coasting pilots judged with the full decision's thresholds tell them from the hierarchical ones",
        pilot_telling);
    check_always(
        pilot_telling > 0,
        "no coasting pilot tells the full decision's thresholds from the hierarchical ones");
    $display("tb_lock: held and coasting judgement: %0d checks failed", errors - first_errors);
  endtask

  // Run a list of channels together from the default context, with their profiles of phase
  task automatic run_together(input int first, input int total, input int symbols);
    int id;
    id = 0;
    for (int k = 0; k < total; k++) begin
      while (id == 5 || id == 17 || id == 42) id++;
      channels[first+k].channel = channel_t'(id);
      clear_channel(channel_t'(id));
      next_cycle();
      id++;
    end
    repeat (OUTPUT_DELAY + 4) next_cycle();
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int k = 0; k < total; k++) begin
        int part;
        part = symbol < 3 * symbols / 8 ? 0 : (symbol < 5 * symbols / 8 ? 1 : 2);
        channels[first+k].phase = channels[first+k].profile[part];
        send(first + k, channels[first+k].snr_db, 1'b0, 1'b0);
      end
    end
    repeat (OUTPUT_DELAY + 4) next_cycle();
  endtask

  // A QPSK carrier turning below unit energy must never lock, and the same carrier held still must
  task automatic test_turning();
    int targets[6] = '{-32, -48, -64, 24, 72, 127};
    int psk_targets[5] = '{0, -57, -105, -121, -128};
    real snrs[2] = '{100.0, 20.0};
    int total;
    int first_errors;
    first_errors = errors;
    total = 0;
    $display("tb_lock: turning QPSK carrier below and above unit energy, %0.3f cycle per symbol",
             TURN_CYCLES);
    foreach (targets[t]) begin
      foreach (snrs[s]) begin
        for (int turning = 1; turning >= 0; turning--) begin
          channels[3+total] = new_channel(
              $sformatf(
                  "QPSK %s gain_target %0d %s",
                  turning ? "turning" : "held at 3 deg",
                  targets[t],
                  snrs[s] > 50.0 ? "no noise" : "20 dB"
              ),
              6'd0,
              MODEL_QPSK,
              snrs[s] > 50.0 ? 200.0 : snrs[s],
              turning ? 10.0 : 3.0,
              1'b0,
              targets[t]
          );
          channels[3+total].turn = turning ? TURN_CYCLES : 0.0;
          channels[3+total].profile = '{
              channels[3+total].phase,
              channels[3+total].phase,
              channels[3+total].phase
          };
          total++;
        end
      end
    end

    // Hold an 8PSK carrier at 3 degrees, down to the targets where the thresholds scaled by the
    // whole level would lie under the floor of the second moment
    foreach (psk_targets[t]) begin
      channels[3+total] = new_channel(
          $sformatf(
              "8PSK held at 3 deg gain_target %0d 20 dB", psk_targets[t]
          ),
          6'd0,
          MODEL_8PSK,
          20.0,
          3.0,
          1'b0,
          psk_targets[t]
      );
      channels[3+total].profile = '{3.0, 3.0, 3.0};
      total++;
    end
    run_together(3, total, TURNING_SYMBOLS);
    for (int k = 0; k < total; k++) begin
      int index;
      thresholds_t limits;
      index  = 3 + k;
      limits = channel_thresholds(index);
      $display(
          "tb_lock: %s: design phase lock on %0d of %0d passes, first at %0d; reference %s; thresholds of target 0 lock at %0d; mean V %0d against entry %0d and exit %0d",
          channels[index].name, channels[index].design_locked, TURNING_SYMBOLS,
          channels[index].design_first_lock, channels[index].model_acquired.size() > 0 ? $sformatf
          ("locks at %0d", channels[index].model_acquired[0]) : "never locks",
          channels[index].unscaled_acquired_at,
          channels[index].variance_count > 0 ? int'(channels[index].variance_sum / channels[index].variance_count) : -1,
          limits.enter, limits.leave);

      // Leave a held carrier above unit energy unjudged, since it may lock late or never there
      if (channels[index].turn == 0.0 && target_step(channels[index].gain_target) > 0) begin
        $display("tb_lock: %s: above unit energy, lock time not checked", channels[index].name);
      end else if (channels[index].turn != 0.0) begin
        check_always(channels[index].design_locked == 0, $sformatf(
                     "%s: phase lock reported on %0d passes, first at symbol %0d",
                     channels[index].name,
                     channels[index].design_locked,
                     channels[index].design_first_lock
                     ));
      end else begin
        check_always(
            channels[index].design_first_lock >= 0
              && channels[index].design_first_lock <= HELD_LOCK_LIMIT,
            $sformatf(
            "%s: phase lock first reported at %0d, later than %0d",
            channels[index].name,
            channels[index].design_first_lock,
            HELD_LOCK_LIMIT
            ));
      end
    end
    $display("tb_lock: turning carrier: %0d checks failed", errors - first_errors);
  endtask

  // Random phase errors on every decision set at every half octave of the power target
  task automatic test_scaled_random();
    int cases[$];
    int acquired_by_step[int];
    int lost_by_step[int];
    int first_errors;
    first_errors = errors;
    for (int step = -8; step <= 8; step++) begin
      int low;
      int high;
      low  = 16 * step - 8 < -128 ? -128 : 16 * step - 8;
      high = 16 * step + 7 > 127 ? 127 : 16 * step + 7;
      scaled_targets.push_back(low);
      scaled_targets.push_back(high);
      acquired_by_step[step] = 0;
      lost_by_step[step] = 0;
    end
    foreach (edge_targets[n]) begin
      bit listed;
      listed = 1'b0;
      foreach (scaled_targets[m]) if (scaled_targets[m] == edge_targets[n]) listed = 1'b1;
      if (!listed) scaled_targets.push_back(edge_targets[n]);
    end
    scaled_targets.sort();

    // One channel per decision set and target, and a turning QPSK carrier
    foreach (scaled_targets[n])
      for (int set = 0; set <= HELD_SETS; set++)
        cases.push_back((scaled_targets[n] + 128) * 16 + set);
    $display("tb_lock: random phase errors at %0d power targets, %0d channels of %0d symbols",
             scaled_targets.size(), cases.size(), SCALED_SYMBOLS);
    for (int first = 0; first < cases.size(); first += HELD_CHANNELS) begin
      int total;
      total = cases.size() - first < HELD_CHANNELS ? cases.size() - first : HELD_CHANNELS;
      for (int k = 0; k < total; k++) begin
        int  set;
        int  target;
        int  mode;
        real snr_db;
        real near;
        real far;
        real hang_up;
        set = cases[first+k] % 16;
        target = cases[first+k] / 16 - 128;
        mode = set == HELD_SETS ? MODEL_QPSK : SET_MODES[set];
        snr_db = 20.0 + real'($urandom_range(150)) / 10.0;
        hang_up = mode == MODEL_8PSK ? 22.5 : 45.0;
        near = set == HELD_SETS ? 0.0 :
            SET_ALWAYS[set] * (real'($urandom_range(200)) / 100.0 - 1.0);
        far = set == HELD_SETS ? 0.0 :
            SET_NEVER[set] + (hang_up - SET_NEVER[set]) * real'($urandom_range(100)) / 100.0;
        if ($urandom_range(1)) far = -far;
        channels[3+k] = new_channel(
            $sformatf(
                "%s gain_target %0d (k %0d) %.1f dB",
                set == HELD_SETS ? "QPSK turning" : set_name(
                    set
                ),
                target,
                target_step(
                    target
                ),
                snr_db
            ),
            6'd0,
            mode,
            snr_db,
            near,
            set == HELD_SETS ? 1'b0 : SET_HIERARCHICAL[set],
            target
        );
        channels[3+k].profile = '{near, far, near};
        if (set == HELD_SETS) channels[3+k].turn = TURN_CYCLES;
      end
      run_together(3, total, SCALED_SYMBOLS);
      for (int k = 0; k < total; k++) begin
        int index;
        int step;
        index = 3 + k;
        step  = target_step(channels[index].gain_target);
        acquired_by_step[step] += channels[index].model_acquired.size();
        lost_by_step[step] += channels[index].model_lost.size();
        $display("tb_lock: %s: reference %0d acquired, %0d lost%s", channels[index].name,
                 channels[index].model_acquired.size(), channels[index].model_lost.size(),
                 channels[index].mismatches > 0 ? $sformatf("; %0d passes differ, first at %s",
                                                            channels[index].mismatches,
                                                            channels[index].first_mismatch) : "");
        if (channels[index].turn != 0.0) begin
          $display(
              "tb_lock: %s: mean V %0d against entry %0d and exit %0d", channels[index].name,
              channels[index].variance_count > 0 ? int'(channels[index].variance_sum / channels[index].variance_count) : -1,
              channel_thresholds(index).enter, channel_thresholds(index).leave);
          check_always(
              channels[index].design_locked == 0 && channels[index].model_acquired.size() == 0,
              $sformatf(
              "%s: turning carrier locks, design on %0d passes, reference %0d times",
              channels[index].name,
              channels[index].design_locked,
              channels[index].model_acquired.size()
              ));
        end
      end
    end
    for (int step = -8; step <= 8; step++) begin
      $display("tb_lock: k %0d: %0d locks acquired, %0d lost", step, acquired_by_step[step],
               lost_by_step[step]);

      // Expect locks only up to unit energy, where the thresholds follow the amplitude
      if (step <= 0)
        check_always(acquired_by_step[step] > 0, $sformatf("k %0d: no lock acquired", step));
    end
    $display("tb_lock: random scaled passes: %0d checks failed", errors - first_errors);
  endtask

  initial begin
    real quiet[STREAMS];
    real burst[STREAMS];
    int  mark;
    cycle = 0;
    checks = 0;
    errors = 0;
    pass = '0;
    flags = '0;
    freq = '0;
    clear = '0;
    hold_loop = 1'b0;
    rst_n = 1'b0;
    channels[0] = new_channel("16-QAM hierarchical", 6'd5, MODEL_16QAM, 20.0, 30.0);
    channels[1] = new_channel("64-QAM nested", 6'd42, MODEL_64QAM, 25.0, -15.0);
    quiet = '{-1000.0, -1000.0};
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      last_pass[channel]  = -100;
      last_clear[channel] = -100;
    end
    last_clear_any = -100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (SWEEP_CYCLES) next_cycle();

    $display("tb_lock: acquisition from 30 and -15 degrees");
    run(3000, 0.99, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      expect_within(index, "lock acquired", channels[index].acquired_at, 1, 448, 3000);
      check(channels[index].model.locked, "channel not locked after acquisition");
    end

    $display("tb_lock: tracking with full decisions for 3000 symbols");
    run(3000, 0.0, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      $display("tb_lock: %s, %0d symbols after lock, %0d where the full decision differs",
               channels[index].name, channels[index].full_after_lock,
               channels[index].differing_after_lock);
      check(channels[index].differing_after_lock > 0,
            "no symbol tells the full decision from the hierarchical one");
      check(channels[index].lost_at.size() == 0, "lock lost while tracking");
    end

    $display("tb_lock: a 4-symbol noise burst keeps the lock");
    burst = '{0.0, 0.0};
    run(4, 0.0, burst);
    for (int index = 0; index < STREAMS; index++) begin
      $display("tb_lock: %s variance %0d after the burst", channels[index].name, variance_of(
               channels[index].model));
    end
    run(500, 0.0, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      check(channels[index].lost_at.size() == 0, "short burst breaks the lock");
    end

    $display("tb_lock: a 300-symbol noise burst under loop hold leaves the lock state alone");
    hold_loop = 1'b1;
    burst = '{0.0, 0.0};
    run(300, 0.0, burst);
    hold_loop = 1'b0;
    run(200, 0.0, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      check(channels[index].lost_at.size() == 0 && channels[index].model.locked,
            "lock state moved under loop hold");
    end

    $display("tb_lock: a 45 degree phase jump on both channels");
    mark = channels[0].symbols;
    for (int index = 0; index < STREAMS; index++) channels[index].phase = 45.0;
    run(400, 1.0, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      expect_within(index, "lock lost", channels[index].lost_at, 1, mark + 128, mark + 400);
    end

    $display("tb_lock: the phase returns and the lock comes back");
    mark = channels[0].symbols;
    run(3000, 0.99, quiet);
    for (int index = 0; index < STREAMS; index++) begin
      expect_within(index, "lock acquired", channels[index].acquired_at, 2, mark + 448,
                    mark + 3000);
    end

    $display("tb_lock: a 300-symbol noise burst at 0 dB on the 16-QAM channel only");
    mark  = channels[0].symbols;
    burst = '{0.0, -1000.0};
    run(300, 0.0, burst);
    run(3000, 0.0, quiet);
    expect_within(0, "lock lost", channels[0].lost_at, 2, mark + 128, mark + 300);
    expect_within(0, "lock acquired", channels[0].acquired_at, 3, mark + 300 + 448,
                  mark + 300 + 3000);
    check(channels[1].lost_at.size() == 1, "burst on one channel moves the other");

    $display("tb_lock: a channel clear restarts the 16-QAM channel unlocked");
    repeat (8) next_cycle();
    clear_channel(channels[0].channel);
    channels[0].model = lock_default();
    next_cycle();
    mark = channels[0].symbols;
    run(2000, 0.0, quiet);
    expect_within(0, "lock acquired", channels[0].acquired_at, 4, mark + 448, mark + 2000);

    $display("tb_lock: blind mode holds the default state");
    for (int count = 0; count < 20; count++) begin
      send(1, 25.0, 1'b0, 1'b1);
      repeat (MIN_SPACING - 1) next_cycle();
    end
    run(10, 0.0, quiet);
    check(!channels[1].model.locked && channels[1].lost_at.size() == 1,
          "blind mode leaves a lock or an event behind");
    repeat (OUTPUT_DELAY + 4) next_cycle();

    test_threshold_edges();
    test_mean_edge();
    test_quiet_judgement();
    test_settled();
    test_normalized_clip();
    test_held();
    test_scaled_rule();
    test_turning();
    test_scaled_edges();
    test_scaled_random();

    check(expect_queue.size() == 0 && event_queue.size() == 0, "outputs still expected");

    // Show the judgements seen on every kind of pass, and fail a kind that never saw both
    for (int kind = 0; kind < PASS_KINDS; kind++) begin
      $display(
          "tb_lock: %s passes judged settled %0d, not settled %0d; the design %0d and %0d; %0d differ",
          kind_name(kind), judged[kind][1], judged[kind][0], design_judged[kind][1],
          design_judged[kind][0], judgement_errors[kind]);
      check_always(judged[kind][0] > 0 && (kind == PASS_BLIND || judged[kind][1] > 0), $sformatf(
                   "%s passes never judged both ways", kind_name(kind)));
    end
    $display("tb_lock: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
