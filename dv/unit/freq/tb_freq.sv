// Frequency estimator testbench
module tb_freq;
  import jd_pkg::*;
  import tb_frame_pkg::*;

  localparam int NUM_CARRIERS = 16;
  localparam int ESTIMATE_TRIALS = 3;
  localparam int LOCKED_TRIAL = ESTIMATE_TRIALS;
  localparam int RESTART_TRIAL = ESTIMATE_TRIALS + 1;
  localparam int TRIALS = ESTIMATE_TRIALS + 2;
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

  // The restart trial sends block 1 at an eighth of the level, found but weak, and block 2
  // without pilots, missed. Each restarts the sum, and the block count runs on, so B = 1 hands
  // off from block 3 and B = 4 from block 4, over blocks 3 and 4.
  localparam real WEAK_LEVEL = 0.125;
  localparam int RESTART_HANDOFF_BLOCK[4] = '{3, 4, 4, 4};
  localparam int RESTARTS_EXPECTED = 2;

  // Reference of the handoff rule, on the estimator's 12-bit pilots and its products shifted
  // down by 6 bits
  localparam int CONFIRM_THRESHOLD = 18;
  localparam int SYMBOL_SHIFT = 4;
  localparam int TERM_SHIFT = 6;
  localparam longint WEAK_LIMIT = 1 << 14;
  localparam int HANDOFF_DELAY = 16;
  localparam int NORMAL_LEAD = 13;
  localparam int CORDIC_ITERATIONS = 16;
  localparam longint CORDIC_ANGLES[CORDIC_ITERATIONS] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };
  localparam int ANGLE_TO_FREQ_SHIFT = 12;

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
  int restart_handoffs;
  int reset_cycle;
  bit summed_s10;
  bit summed_before;

  // Rule reference state, fed from the frame passes at stage 10
  bit reference_locked[NUM_CARRIERS];
  bit reference_handed_off[NUM_CARRIERS];
  int reference_block[NUM_CARRIERS];
  int reference_matches[NUM_CARRIERS];
  int reference_restarts[NUM_CARRIERS];
  longint reference_sum_i[NUM_CARRIERS];
  longint reference_sum_q[NUM_CARRIERS];
  longint reference_previous_i[NUM_CARRIERS];
  longint reference_previous_q[NUM_CARRIERS];
  int expected_cycle[NUM_CARRIERS];
  int expected_block[NUM_CARRIERS];
  longint expected_freq[NUM_CARRIERS];
  bit weak_block[NUM_CARRIERS];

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

  // One trial of every channel runs with the phase loop locked at pilot 35
  function automatic bit locked_trial(int c);
    return trial[c] == LOCKED_TRIAL;
  endfunction

  function automatic bit restart_trial(int c);
    return trial[c] == RESTART_TRIAL;
  endfunction

  function automatic void start_trial(int c);
    real phase;
    phase = 360.0 * uniform();
    carriers[c] = new(c, MODE_QPSK, phase, trial_offset(c, trial[c]), ES_N0_DB,
                      $urandom_range(FRAME_LENGTH - 1));
    handoffs_in_trial[c] = 0;
    reference_locked[c] = 1'b0;
    reference_handed_off[c] = 1'b0;
    reference_restarts[c] = 0;
    expected_cycle[c] = -1;
    weak_block[c] = 1'b0;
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
    if (c >= NUM_CARRIERS) begin
      fail($sformatf("handoff for channel %0d, which carries no traffic", c));
      return;
    end
    log2_blocks = int'(configs[c].freq_blocks_log2);
    estimate = real'(freq_derotator_handoff_s26.freq) / 4294967296.0;
    error_value = estimate - carriers[c].offset;

    // Expect the handoff at the pilot 35 that the rule picks, carrying the angle of its sum
    if (freq_derotator_handoff_s26.valid && cycle != expected_cycle[c])
      fail($sformatf(
           "channel %0d: handoff at cycle %0d, the rule expects cycle %0d",
           c,
           cycle,
           expected_cycle[c]
           ));
    if (!locked_trial(c) && longint'(freq_derotator_handoff_s26.freq) != expected_freq[c])
      fail($sformatf(
           "channel %0d: handoff %0d, the sum since the last restart gives %0d",
           c,
           freq_derotator_handoff_s26.freq,
           expected_freq[c]
           ));
    if (restart_trial(c)) begin
      restart_handoffs++;
      $display("channel %0d trial %0d: handoff from block %0d after %0d restarts", c, trial[c],
               expected_block[c], reference_restarts[c]);
      if (expected_block[c] != RESTART_HANDOFF_BLOCK[configs[c].freq_blocks_log2]
          || reference_restarts[c] != RESTARTS_EXPECTED)
        fail($sformatf(
             "channel %0d: handoff from block %0d after %0d restarts, expected block %0d after %0d",
             c,
             expected_block[c],
             reference_restarts[c],
             RESTART_HANDOFF_BLOCK[configs[c].freq_blocks_log2],
             RESTARTS_EXPECTED
             ));
    end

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
    end else if (!restart_trial(c)) begin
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

  // Shift down with the floor, as an arithmetic shift does
  function automatic longint shift_floor(longint value, int shift);
    return (value >= 0) ? value / (longint'(1) << shift)
        : -((-value + (longint'(1) << shift) - 1) / (longint'(1) << shift));
  endfunction

  // Scale the sum so that its leading one lies at bit 13, take its angle with the vectoring
  // CORDIC of the frequency chapter, and scale it to the integrator's units
  function automatic longint sum_freq(longint sum_i, longint sum_q);
    longint magnitude;
    longint x;
    longint y;
    longint z;
    longint x_next;
    int lead;
    magnitude = ((sum_i < 0) ? -sum_i : sum_i) | ((sum_q < 0) ? -sum_q : sum_q);
    if (magnitude == 0) return 0;
    lead = 0;
    for (int k = 0; k < 63; k++) if (magnitude[k]) lead = k;
    if (lead > NORMAL_LEAD) begin
      x = shift_floor(sum_i, lead - NORMAL_LEAD);
      y = shift_floor(sum_q, lead - NORMAL_LEAD);
    end else begin
      x = sum_i * (longint'(1) << (NORMAL_LEAD - lead));
      y = sum_q * (longint'(1) << (NORMAL_LEAD - lead));
    end
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = longint'(1) << 19;
    end
    for (int k = 0; k < CORDIC_ITERATIONS; k++) begin
      if (y >= 0) begin
        x_next = x + shift_floor(y, k);
        y = y - shift_floor(x, k);
        z = z + CORDIC_ANGLES[k];
      end else begin
        x_next = x - shift_floor(y, k);
        y = y + shift_floor(x, k);
        z = z - CORDIC_ANGLES[k];
      end
      x = x_next;
    end

    // Wrap the angle to 20 bits, signed
    z = z & ((longint'(1) << 20) - 1);
    if (z >= (longint'(1) << 19)) z -= longint'(1) << 20;
    return z * (longint'(1) << ANGLE_TO_FREQ_SHIFT);
  endfunction

  // Apply the handoff rule to a frame pass at stage 10. Only the frame position comes from the
  // flags, and the labels, sum, restarts and handoff follow from the symbols.
  function automatic void reference_pass();
    int c;
    int position;
    int quadrant;
    longint symbol_i;
    longint symbol_q;
    longint stripped_i;
    longint stripped_q;
    longint product_i;
    longint product_q;
    longint read_i;
    longint read_q;
    bit found;
    bit weak_sum;
    summed_s10 = 1'b0;
    if (!(derotator_frame_pass_s10.valid && derotator_frame_pass_s10.strobe
          && !derotator_frame_pass_s10.drain))
      return;
    c = int'(derotator_frame_pass_s10.channel);
    if (!frame_symbol_flags_s10.frame_lock) begin
      reference_locked[c] = 1'b0;
      return;
    end
    if (!reference_locked[c]) begin
      reference_locked[c] = 1'b1;
      reference_handed_off[c] = 1'b0;
      reference_block[c] = 0;
    end
    position = int'(frame_symbol_flags_s10.frame_position);
    if (position >= PILOT_LENGTH || reference_handed_off[c]) return;

    // Strip the pilot by quarter turns and count the block from its first pilot
    symbol_i = shift_floor(longint'(derotator_frame_pass_s10.symbol.i), SYMBOL_SHIFT);
    symbol_q = shift_floor(longint'(derotator_frame_pass_s10.symbol.q), SYMBOL_SHIFT);
    quadrant = label_quadrant(PILOT_LABELS[position]);
    case (quadrant)
      0: begin
        stripped_i = symbol_i;
        stripped_q = symbol_q;
      end
      1: begin
        stripped_i = symbol_q;
        stripped_q = -symbol_i;
      end
      2: begin
        stripped_i = -symbol_i;
        stripped_q = -symbol_q;
      end
      default: begin
        stripped_i = -symbol_q;
        stripped_q = symbol_i;
      end
    endcase
    if (position == 0) begin
      reference_block[c]   = (reference_block[c] < 15) ? reference_block[c] + 1 : 15;
      reference_matches[c] = 0;
      if (reference_block[c] == 1) begin
        reference_sum_i[c] = 0;
        reference_sum_q[c] = 0;
      end
    end

    // Add the lag-one product, and count a label within 45 degrees of the pilot's as a match
    summed_s10 = reference_block[c] >= 1;
    read_i = reference_sum_i[c];
    read_q = reference_sum_q[c];
    if (position > 0 && reference_block[c] >= 1) begin
      product_i = stripped_i * reference_previous_i[c] + stripped_q * reference_previous_q[c];
      product_q = stripped_q * reference_previous_i[c] - stripped_i * reference_previous_q[c];
      reference_sum_i[c] += shift_floor(product_i, TERM_SHIFT);
      reference_sum_q[c] += shift_floor(product_q, TERM_SHIFT);
      if (product_i > product_q && product_i > -product_q) reference_matches[c]++;
    end
    reference_previous_i[c] = stripped_i;
    reference_previous_q[c] = stripped_q;

    // Restart after a missed block or a weak sum, or hand off at or past block B
    if (position == PILOT_LENGTH - 1 && reference_block[c] >= 1) begin
      found = reference_matches[c] >= CONFIRM_THRESHOLD;
      weak_sum = read_i < WEAK_LIMIT && read_i > -WEAK_LIMIT && read_q < WEAK_LIMIT
          && read_q > -WEAK_LIMIT;
      if (!found || weak_sum) begin
        reference_sum_i[c] = 0;
        reference_sum_q[c] = 0;
        reference_restarts[c]++;
        $display("channel %0d: block %0d with %0d matches and sum (%0d, %0d) restarts the sum", c,
                 reference_block[c], reference_matches[c], read_i, read_q);
      end else if (reference_block[c] >= (1 << configs[c].freq_blocks_log2)) begin
        reference_handed_off[c] = 1'b1;
        expected_cycle[c] = cycle + HANDOFF_DELAY;
        expected_block[c] = reference_block[c];
        expected_freq[c] = sum_freq(reference_sum_i[c], reference_sum_q[c]);
      end
    end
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

    // Send block 1 weak and block 2 without pilots in the restart trial
    if (restart_trial(c) && carriers[c].position == 0 && carriers[c].lead.size() == 0) begin
      weak_block[c] = reference_locked[c] && reference_block[c] == 0;
      carriers[c].pilots_on = !(reference_locked[c] && reference_block[c] == 1);
      if (weak_block[c]) $display("channel %0d: block 1 sent at an eighth of the level", c);
      if (!carriers[c].pilots_on) $display("channel %0d: block 2 sent without pilots", c);
    end
    carriers[c].next(i_value, q_value, tp, pilot);
    if (weak_block[c] && tp >= 0 && tp < PILOT_LENGTH) begin
      i_value *= WEAK_LEVEL;
      q_value *= WEAK_LEVEL;
    end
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
    restart_handoffs = 0;
    reset_cycle = -1;
    summed_s10 = 1'b0;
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
      summed_before = summed_s10;
      reference_pass();

      // Reset the unit in mid-traffic, and expect no lock right after it. The reset comes one
      // cycle after a summed pilot, so that the pilot is still inside the estimator.
      if (reset_cycle < 0 && cycle >= RESET_CYCLE && summed_before) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        reset_cycle = cycle;
        rst_n <= 1'b0;
      end
      if (reset_cycle >= 0 && cycle == reset_cycle + RESET_LENGTH) begin
        rst_n <= 1'b1;
        for (int k = 0; k < DEROTATOR_LATENCY; k++) rotated_delay[k] = '0;
      end
      if (reset_cycle >= 0 && cycle > reset_cycle
          && cycle <= reset_cycle + RESET_LENGTH + RESET_QUIET
          && (frame_symbol_flags_s10 != '0 || frame_regs_status_s14.frame_lock
              || freq_derotator_handoff_s26.valid))
        fail("lock or handoff seen across the reset");

      // Expect no union write until a pilot is summed after either reset
      if ((cycle <= RESET_QUIET || (reset_cycle >= 0 && cycle > reset_cycle
           && cycle <= reset_cycle + RESET_LENGTH + RESET_QUIET))
          && u_dut.u_freq_est.freq_bank_write_s14)
        fail($sformatf("union write of the estimator at cycle %0d, across a reset", cycle));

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
    $display("%0d handoffs after restarts, expected %0d", restart_handoffs, NUM_CARRIERS);
    if (restart_handoffs != NUM_CARRIERS) fail("handoffs of the restart trial missing");
    if (reset_cycle < 0) fail("no reset in mid-traffic");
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
