// Frequency estimator testbench
module tb_freq;
  import jd_pkg::*;
  import tb_frame_pkg::*;

  localparam int NUM_CARRIERS = 16;
  localparam int ESTIMATE_TRIALS = 3;
  localparam int TRIALS = ESTIMATE_TRIALS + 1;
  localparam int PAUSE_CYCLES = 32;
  localparam int WATCHDOG_CYCLES = 1500000;
  localparam real ES_N0_DB = 10.0;
  localparam real MAX_OFFSET = 0.05;
  localparam int RESET_CYCLE = 150000;
  localparam int RESET_LENGTH = 4;
  localparam int RESET_QUIET = 12;

  // Standard deviation of the lag-one estimate at 10 dB for 1, 2, 4 and 8 blocks
  localparam real SIGMA[4] = '{0.0024, 0.0017, 0.0012, 0.00084};
  localparam real ERROR_LIMIT_SIGMAS = 5.0;
  localparam real RMS_LIMIT_SIGMAS = 1.5;

  logic clk;
  logic rst_n;
  symbol_pass_t timing_frame_pass_s0;
  rotated_pass_t derotator_frame_pass_s10;
  iq_signs_t detector_frame_iq_s12;
  channel_clear_t ingress_ctx_clear;
  frame_flags_t frame_symbol_flags_s10;
  commit_request_t frame_ingress_commit_s10;
  update_write_t frame_derotator_update_s13;
  freq_handoff_write_t freq_derotator_handoff_s26;
  frame_status_t frame_regs_status_s14;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (timing_frame_pass_s0),
      .derotator_frame_pass_s10  (derotator_frame_pass_s10),
      .detector_frame_iq_s12     (detector_frame_iq_s12),
      .ingress_ctx_clear         (ingress_ctx_clear),
      .frame_symbol_flags_s10    (frame_symbol_flags_s10),
      .frame_timing_hold_s10     (),
      .frame_ingress_commit_s10  (frame_ingress_commit_s10),
      .frame_derotator_update_s13(frame_derotator_update_s13),
      .freq_derotator_handoff_s26(freq_derotator_handoff_s26),
      .frame_regs_status_s14     (frame_regs_status_s14)
  );

  carrier carriers[NUM_CARRIERS];
  chan_config_t configs[NUM_CARRIERS];
  int trial[NUM_CARRIERS];
  int pause[NUM_CARRIERS];
  bit clear_due[NUM_CARRIERS];
  int symbol_counts[NUM_CARRIERS];
  int sample_counts[NUM_CARRIERS];
  int last_issue[NUM_CARRIERS];
  int handoffs_in_trial[NUM_CARRIERS];
  rotated_pass_t rotated_delay[DEROTATOR_LATENCY];

  int cycle;
  int errors;
  int estimates[4];
  real squared_error[4];
  int zero_handoffs;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Spread the offsets of the estimate trials over the range, and repeat them under phase lock
  function automatic real trial_offset(int c, int t);
    int index;
    index = (t % ESTIMATE_TRIALS) * NUM_CARRIERS + c;
    return -MAX_OFFSET + 2.0 * MAX_OFFSET * real'((index * 7) % (NUM_CARRIERS * ESTIMATE_TRIALS))
        / real'(NUM_CARRIERS * ESTIMATE_TRIALS - 1);
  endfunction

  // The last trial of every channel runs with the phase loop locked at pilot 35
  function automatic bit locked_trial(int c);
    return trial[c] >= ESTIMATE_TRIALS;
  endfunction

  function automatic void start_trial(int c);
    real phase;
    phase = 360.0 * uniform();
    carriers[c] = new(c, MODE_QPSK, phase, trial_offset(c, trial[c]), ES_N0_DB,
                      $urandom_range(FRAME_LENGTH - 1));
    handoffs_in_trial[c] = 0;
    $display("channel %0d trial %0d: offset %0.5f blocks %0d phase %0.1f locked %0d", c, trial[c],
             carriers[c].offset, 1 << configs[c].freq_blocks_log2, phase, locked_trial(c));
  endfunction

  // Judge one handoff against the true offset
  function automatic void check_handoff();
    int  c;
    int  log2_blocks;
    real estimate;
    real error_value;
    c = int'(freq_derotator_handoff_s26.channel);
    log2_blocks = int'(configs[c].freq_blocks_log2);
    estimate = real'(freq_derotator_handoff_s26.freq) / 4294967296.0;
    error_value = estimate - carriers[c].offset;

    // Expect zero when pilot 35 read the phase lock set, and the estimate otherwise
    if (locked_trial(c)) begin
      zero_handoffs++;
      $display("channel %0d trial %0d: handoff %0d under phase lock", c, trial[c],
               freq_derotator_handoff_s26.freq);
      if (freq_derotator_handoff_s26.freq != '0)
        fail($sformatf(
             "channel %0d: handoff %0d under phase lock, expected 0",
             c,
             freq_derotator_handoff_s26.freq
             ));
    end else begin
      estimates[log2_blocks]++;
      squared_error[log2_blocks] += error_value * error_value;
      $display("channel %0d trial %0d: estimate %0.5f true %0.5f error %0.5f", c, trial[c],
               estimate, carriers[c].offset, error_value);
      if (error_value > ERROR_LIMIT_SIGMAS * SIGMA[log2_blocks]
          || error_value < -ERROR_LIMIT_SIGMAS * SIGMA[log2_blocks])
        fail($sformatf(
             "channel %0d: estimate error %0.5f beyond %0.5f",
             c,
             error_value,
             ERROR_LIMIT_SIGMAS * SIGMA[log2_blocks]
             ));
    end
    handoffs_in_trial[c]++;
    if (handoffs_in_trial[c] > 1) fail($sformatf("channel %0d: second handoff in one lock", c));
    trial[c]++;
    pause[c] = PAUSE_CYCLES;
    clear_due[c] = 1'b1;
  endfunction

  // Build the next pass of a random eligible channel
  function automatic symbol_pass_t issue();
    symbol_pass_t pass;
    int eligible[$];
    int c;
    real i_value;
    real q_value;
    int tp;
    bit pilot;
    pass = '0;
    if (!rst_n) return pass;
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      if (cycle - last_issue[k] >= MIN_SPACING && pause[k] == 0 && trial[k] < TRIALS)
        eligible.push_back(k);
    end
    if (eligible.size() == 0 || $urandom_range(7) == 0) return pass;
    c = eligible[$urandom_range(eligible.size()-1)];
    last_issue[c] = cycle;
    pass.valid = 1'b1;
    pass.channel = channel_t'(c);
    pass.sample_count = sample_count_t'(sample_counts[c]);
    pass.configuration = symbol_config(gained_config(configs[c]));
    sample_counts[c]++;
    if ($urandom_range(3) == 0) return pass;
    carriers[c].next(i_value, q_value, tp, pilot);
    pass.strobe = 1'b1;
    pass.symbol_count = symbol_count_t'(symbol_counts[c]);
    pass.symbol.i = quantize(i_value);
    pass.symbol.q = quantize(q_value);
    symbol_counts[c]++;
    return pass;
  endfunction

  // The derotator holds a zero phase, so the estimate sees the whole offset
  function automatic rotated_pass_t pass_through(symbol_pass_t pass);
    return
    '{
        valid: pass.valid,
        drain: pass.drain,
        strobe: pass.strobe,
        channel: pass.channel,
        sample_count: pass.sample_count,
        symbol_count: pass.symbol_count,
        loop_hold: pass.loop_hold,
        commit_pending: pass.commit_pending,
        configuration: rotated_config(pass.configuration),
        symbol: pass.symbol
    }
    ;
  endfunction

  initial begin
    symbol_pass_t pass;
    channel_clear_t clear;
    bit done;
    real rms[4];

    errors = 0;
    zero_handoffs = 0;
    cycle = 0;
    rst_n = 1'b0;
    timing_frame_pass_s0 = '0;
    derotator_frame_pass_s10 = '0;
    ingress_ctx_clear = '0;
    for (int k = 0; k < DEROTATOR_LATENCY; k++) rotated_delay[k] = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      configs[c] = CONFIG_RESET;
      configs[c].freq_blocks_log2 = (c % 2 == 0) ? 2'd0 : 2'd2;
      last_issue[c] = -100;
      start_trial(c);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;
      if (freq_derotator_handoff_s26.valid) check_handoff();

      // Reset the unit in mid-traffic, and expect no lock right after it
      if (cycle == RESET_CYCLE) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        rst_n <= 1'b0;
      end
      if (cycle == RESET_CYCLE + RESET_LENGTH) begin
        rst_n <= 1'b1;
        for (int k = 0; k < DEROTATOR_LATENCY; k++) rotated_delay[k] = '0;
      end
      if (cycle > RESET_CYCLE && cycle <= RESET_CYCLE + RESET_LENGTH + RESET_QUIET
          && (frame_symbol_flags_s10 != '0 || frame_regs_status_s14.frame_lock
              || freq_derotator_handoff_s26.valid))
        fail("lock or handoff seen across the reset");

      // Clear a paused channel once its passes have left, then start its next trial
      clear = '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (pause[c] > 0) begin
          pause[c]--;
          if (pause[c] == 0 && clear_due[c] && clear.valid == 1'b0) begin
            clear = '{valid: 1'b1, channel: channel_t'(c)};
            clear_due[c] = 1'b0;
            if (trial[c] < TRIALS) start_trial(c);
          end else if (pause[c] == 0 && clear_due[c]) begin
            pause[c] = 1;
          end
        end
      end
      ingress_ctx_clear <= clear;

      pass = issue();
      timing_frame_pass_s0 <= pass;
      derotator_frame_pass_s10 <= rotated_delay[DEROTATOR_LATENCY-1];
      for (int k = DEROTATOR_LATENCY - 1; k > 0; k--) rotated_delay[k] = rotated_delay[k-1];
      rotated_delay[0] = pass_through(pass);

      if (cycle % 100000 == 0) $display("cycle %0d: %0d errors", cycle, errors);
      done = 1'b1;
      for (int c = 0; c < NUM_CARRIERS; c++) if (trial[c] < TRIALS || pause[c] > 0) done = 1'b0;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
        done = 1'b1;
      end
    end

    // Judge the spread of the estimates
    for (int b = 0; b < 4; b++) begin
      if (estimates[b] == 0) continue;
      rms[b] = $sqrt(squared_error[b] / real'(estimates[b]));
      $display("%0d blocks: %0d estimates, rms error %0.5f, limit %0.5f", 1 << b, estimates[b],
               rms[b], RMS_LIMIT_SIGMAS * SIGMA[b]);
      if (rms[b] > RMS_LIMIT_SIGMAS * SIGMA[b])
        fail($sformatf("rms error over %0d blocks too large", 1 << b));
    end
    if (estimates[0] != NUM_CARRIERS / 2 * ESTIMATE_TRIALS
        || estimates[2] != NUM_CARRIERS / 2 * ESTIMATE_TRIALS)
      fail($sformatf(
           "%0d and %0d estimates, expected %0d each",
           estimates[0],
           estimates[2],
           NUM_CARRIERS / 2 * ESTIMATE_TRIALS
           ));
    else if (rms[2] >= rms[0]) fail("four blocks do not improve on one");
    $display("%0d handoffs under phase lock, expected %0d", zero_handoffs, NUM_CARRIERS);
    if (zero_handoffs != NUM_CARRIERS) fail("handoffs under phase lock missing");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Hand over a sign pair with every frame pass. Pilot 35 reads the lock state of its trial,
  // and every other pass takes it from its symbol count, so only pilot 35 decides the handoff.
  logic sign_frame_s10;
  logic pilot_end_s10;
  logic locked_s10;
  iq_signs_t signs_s11;

  assign sign_frame_s10 = derotator_frame_pass_s10.valid && derotator_frame_pass_s10.strobe
      && !derotator_frame_pass_s10.drain;
  assign pilot_end_s10 = frame_symbol_flags_s10.frame_lock
      && frame_symbol_flags_s10.frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1);
  assign locked_s10 = pilot_end_s10 ? locked_trial(
      int'(derotator_frame_pass_s10.channel)
  ) : derotator_frame_pass_s10.symbol_count[0];

  always @(posedge clk) begin
    signs_s11 <= '{
        valid: sign_frame_s10,
        channel: derotator_frame_pass_s10.channel,
        locked: locked_s10,
        pair_re: iq_pair_t'(int'(derotator_frame_pass_s10.symbol_count) % 5 - 2),
        pair_im: iq_pair_t'(int'(derotator_frame_pass_s10.sample_count) % 5 - 2)
    };
    detector_frame_iq_s12 <= signs_s11;
  end

endmodule
