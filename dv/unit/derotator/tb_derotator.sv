// Derotator unit testbench
module tb_derotator;
  import jd_pkg::*;

  // Gain of fourteen micro-rotations, the product of sqrt(1 + 2^-2i)
  localparam real CORDIC_GAIN = 1.6467602540312922;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TOLERANCE_LSB = 1.0;
  localparam real TOLERANCE_RELATIVE = 1.3e-4;
  localparam int ERROR_DELAY = 14;
  localparam int OUTPUT_DELAY = 10;
  localparam int WRITE_DELAY = 4;
  localparam longint FINE_MODULUS = 64'h8000_0000;
  localparam longint FREQ_LIMIT = 64'h0800_0000;

  typedef struct {
    longint cycle;
    int     channel;
    longint phase;
    longint freq;
  } bank_expect_t;

  typedef struct {
    longint       cycle;
    symbol_pass_t pass;
    bit           update;
    longint       phase;
    longint       freq;
  } output_expect_t;

  typedef struct {
    longint             cycle;
    phase_error_write_t write;
  } error_expect_t;

  typedef struct {
    longint phase;
    longint freq;
    int     symbol_i;
    int     symbol_q;
  } record_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_in;
  rotated_pass_t pass_out;
  freq_integrator_t freq_out;
  phase_error_write_t error_write;
  phase_step_write_t step_write;
  freq_handoff_write_t handoff_write;
  channel_clear_t clear;

  longint cycle;
  int checks;
  int errors;

  // Model every channel
  longint model_phase[NUM_CHANNELS];
  longint model_freq[NUM_CHANNELS];
  int model_symbols[NUM_CHANNELS];
  int model_errors[NUM_CHANNELS][256];
  bit freq_pending[NUM_CHANNELS];
  longint freq_value[NUM_CHANNELS];
  int freq_count[NUM_CHANNELS];
  bit step_pending[NUM_CHANNELS];
  int step_value[NUM_CHANNELS];
  int step_count[NUM_CHANNELS];
  int next_count[NUM_CHANNELS];
  longint last_issue[NUM_CHANNELS];

  bank_expect_t bank_queue[$];
  output_expect_t output_queue[$];
  error_expect_t error_queue[$];
  record_t records[NUM_CHANNELS][$];

  jd_derotator u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .timing_derotator_pass_s0   (pass_in),
      .derotator_symbol_pass_s10  (pass_out),
      .derotator_detector_freq_s10(freq_out),
      .detector_derotator_error   (error_write),
      .frame_derotator_step       (step_write),
      .freq_derotator_handoff     (handoff_write),
      .ingress_ctx_clear          (clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Count a check and report a failure
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Gain term in fine LSBs, floor on a right shift
  function automatic longint gain_term(input longint error, input loop_gain_t gain);
    longint product;
    product = error * longint'(gain.mantissa);
    if (gain.exponent <= 21) begin
      return product * (longint'(1) << (21 - gain.exponent));
    end
    return product >>> (gain.exponent - 21);
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Loop update of one symbol
  function automatic void model_symbol(input int channel, input int count, input bit hold,
                                       input chan_config_t configuration);
    longint error;
    longint alpha_term;
    longint beta_term;
    longint handoff;
    longint step;
    longint freq_sum;
    longint phase_sum;
    error = 0;
    if (model_symbols[channel] >= 4 && !hold) begin
      error = model_errors[channel][(count-4)&255];
    end
    alpha_term = gain_term(error, configuration.phase_alpha);
    beta_term = gain_term(error, configuration.phase_beta);
    handoff = 0;
    if (freq_pending[channel] && (count % 32) == freq_count[channel]) begin
      handoff = freq_value[channel];
      freq_pending[channel] = 1'b0;
    end
    step = 0;
    if (step_pending[channel] && (count % 8) == step_count[channel]) begin
      step = step_value[channel];
      step_pending[channel] = 1'b0;
    end
    freq_sum  = model_freq[channel] + handoff * 65536;
    phase_sum = model_phase[channel] * 128 + step * (longint'(1) << 26) + alpha_term + beta_term;
    if (!hold) begin
      phase_sum += freq_sum;
    end
    phase_sum = phase_sum & (FINE_MODULUS - 1);
    model_phase[channel] = phase_sum >> 7;
    model_freq[channel] = clamp(freq_sum + beta_term, -FREQ_LIMIT, FREQ_LIMIT - 1);
    model_symbols[channel]++;
  endfunction

  function automatic void model_clear(input int channel);
    model_phase[channel] = 0;
    model_freq[channel] = 0;
    model_symbols[channel] = 0;
    freq_pending[channel] = 1'b0;
    step_pending[channel] = 1'b0;
  endfunction

  // Compare a derotated symbol with the rotation in real arithmetic
  function automatic void check_rotation(input symbol_pass_t pass, input complex_t symbol,
                                         input longint phase);
    real angle;
    real in_i;
    real in_q;
    real expect_i;
    real expect_q;
    real limit;
    angle = TWO_PI * real'(phase) / 16777216.0;
    in_i = real'(pass.symbol.i);
    in_q = real'(pass.symbol.q);
    expect_i = CORDIC_GAIN * (in_i * $cos(angle) + in_q * $sin(angle));
    expect_q = CORDIC_GAIN * (in_q * $cos(angle) - in_i * $sin(angle));
    limit = TOLERANCE_LSB + TOLERANCE_RELATIVE * CORDIC_GAIN * $sqrt(in_i * in_i + in_q * in_q);
    expect_i = expect_i > 32767.0 ? 32767.0 : (expect_i < -32768.0 ? -32768.0 : expect_i);
    expect_q = expect_q > 32767.0 ? 32767.0 : (expect_q < -32768.0 ? -32768.0 : expect_q);
    check(
        (real'(symbol.i) - expect_i) <= limit && (expect_i - real'(symbol.i)) <= limit
        && (real'(symbol.q) - expect_q) <= limit && (expect_q - real'(symbol.q)) <= limit,
        $sformatf(
        "rotation of (%0d, %0d) by phase %0d gives (%0d, %0d), expected (%.2f, %.2f) within %.2f",
        pass.symbol.i,
        pass.symbol.q,
        phase,
        symbol.i,
        symbol.q,
        expect_i,
        expect_q,
        limit
        ));
  endfunction

  // Check what the design shows in this cycle
  task automatic monitor();
    bank_expect_t   bank_expect;
    output_expect_t output_expect;
    derotator_ctx_t written;
    written = derotator_ctx_t'(u_dut.u_bank.owner_bank_write_data);
    if (u_dut.u_bank.owner_bank_write) begin
      if (bank_queue.size() == 0) begin
        check(1'b0, "bank write without a symbol pass");
      end else begin
        bank_expect = bank_queue.pop_front();
        check(bank_expect.cycle + WRITE_DELAY == cycle, "bank write out of time");
        check(
            u_dut.u_bank.owner_bank_write_channel == channel_t'(bank_expect.channel)
            && written.phase == phase_t'(bank_expect.phase)
            && longint'(written.freq) == bank_expect.freq,
            $sformatf(
            "channel %0d writes phase %0d freq %0d, model %0d %0d",
            u_dut.u_bank.owner_bank_write_channel,
            written.phase,
            written.freq,
            bank_expect.phase,
            bank_expect.freq
            ));
      end
    end else begin
      check(bank_queue.size() == 0 || bank_queue[0].cycle + WRITE_DELAY != cycle,
            "bank write missing");
    end

    if (pass_out.valid) begin
      if (output_queue.size() == 0) begin
        check(1'b0, "output pass without an input pass");
      end else begin
        output_expect = output_queue.pop_front();
        check(output_expect.cycle + OUTPUT_DELAY == cycle, "output pass out of time");
        check(
            pass_out.drain == output_expect.pass.drain
            && pass_out.strobe == output_expect.pass.strobe
            && pass_out.channel == output_expect.pass.channel
            && pass_out.sample_count == output_expect.pass.sample_count
            && pass_out.symbol_count == output_expect.pass.symbol_count
            && pass_out.loop_hold == output_expect.pass.loop_hold
            && pass_out.commit_pending == output_expect.pass.commit_pending
            && pass_out.configuration == rotated_config(
            output_expect.pass.configuration), "output pass fields differ from the input pass");
        if (output_expect.update) begin
          check_rotation(output_expect.pass, pass_out.symbol, output_expect.phase);
          check(longint'(freq_out) == output_expect.freq,
                "frequency output differs from the model");
          records[output_expect.pass.channel].push_back(
              '{phase: output_expect.phase, freq: output_expect.freq,
              symbol_i: pass_out.symbol.i, symbol_q: pass_out.symbol.q});
        end else begin
          check(pass_out.symbol == '0, "a pass without a symbol leaves with a nonzero symbol");
        end
      end
    end else begin
      check(output_queue.size() == 0 || output_queue[0].cycle + OUTPUT_DELAY != cycle,
            "output pass missing");
    end
  endtask

  // Advance one cycle, check, and clear the inputs
  task automatic next_cycle();
    error_expect_t error_expect;
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      monitor();
    end
    pass_in = '0;
    step_write = '0;
    handoff_write = '0;
    clear = '0;
    error_write = '0;
    if (error_queue.size() != 0 && error_queue[0].cycle + ERROR_DELAY == cycle) begin
      error_expect = error_queue.pop_front();
      error_write  = error_expect.write;
    end
  endtask

  // Drive one pass in the current cycle
  function automatic void drive_pass(input int channel, input bit strobe, input bit drain,
                                     input bit hold, input chan_config_t configuration,
                                     input complex_t symbol, input int error);
    symbol_pass_t pass;
    bit update;
    update = strobe && !drain;
    check(cycle - last_issue[channel] >= MIN_SPACING, "testbench broke the channel spacing");
    last_issue[channel] = cycle;
    pass = '0;
    pass.valid = 1'b1;
    pass.drain = drain;
    pass.strobe = strobe;
    pass.channel = channel_t'(channel);
    pass.sample_count = sample_count_t'($urandom);
    pass.symbol_count = symbol_count_t'(next_count[channel]);
    pass.loop_hold = hold;
    pass.commit_pending = 1'($urandom);
    pass.configuration = symbol_config(gained_config(configuration));
    pass.symbol = symbol;
    pass_in = pass;
    if (update) begin
      model_symbol(channel, next_count[channel], hold, configuration);
      model_errors[channel][next_count[channel]] = error;
      bank_queue.push_back('{cycle: cycle, channel: channel, phase: model_phase[channel],
                           freq: model_freq[channel]});
      error_queue.push_back('{cycle: cycle,
                            write: '{
                                valid: 1'b1,
                                channel: channel_t'(channel),
                                symbol_count: symbol_count_t'(next_count[channel]),
                                error: phase_error_t'(error)
                            }
                            });
      next_count[channel] = (next_count[channel] + 1) % 256;
    end
    output_queue.push_back('{cycle: cycle, pass: pass, update: update,
                           phase: model_phase[channel], freq: model_freq[channel]});
  endfunction

  // Slot writes in the current cycle, whose apply count must lie ahead of the symbol pass
  function automatic void drive_step(input int channel, input int step, input int apply_count);
    step_write = '{
        valid: 1'b1,
        channel: channel_t'(channel),
        apply_count: symbol_count_t'(apply_count),
        step: PHASE_STEP_WIDTH'(step)
    };
    step_pending[channel] = 1'b1;
    step_value[channel] = step;
    step_count[channel] = apply_count % 8;
  endfunction

  function automatic void drive_handoff(input int channel, input int freq, input int apply_count);
    handoff_write = '{
        valid: 1'b1,
        channel: channel_t'(channel),
        apply_count: symbol_count_t'(apply_count),
        freq: freq_t'(freq)
    };
    freq_pending[channel] = 1'b1;
    freq_value[channel] = clamp((longint'(freq) + 65536) >>> 17, -2048, 2047);
    freq_count[channel] = apply_count % 32;
  endfunction

  function automatic void drive_clear(input int channel);
    clear = '{valid: 1'b1, channel: channel_t'(channel)};
    model_clear(channel);
    records[channel].delete();
  endfunction

  function automatic complex_t random_symbol(input int magnitude);
    real radius;
    real angle;
    complex_t symbol;
    radius = real'($urandom_range(magnitude));
    angle = TWO_PI * real'($urandom) / 4294967296.0;
    symbol.i = signal_t'($rtoi(radius * $cos(angle)));
    symbol.q = signal_t'($rtoi(radius * $sin(angle)));
    return symbol;
  endfunction

  function automatic chan_config_t make_config(input int alpha_mantissa, input int alpha_exponent,
                                               input int beta_mantissa, input int beta_exponent);
    chan_config_t configuration;
    configuration = CONFIG_RESET;
    configuration.phase_alpha = '{mantissa: 3'(alpha_mantissa), exponent: 5'(alpha_exponent)};
    configuration.phase_beta = '{mantissa: 3'(beta_mantissa), exponent: 5'(beta_exponent)};
    return configuration;
  endfunction

  task automatic idle(input int count);
    repeat (count) next_cycle();
  endtask

  task automatic wait_drained();
    idle(ERROR_DELAY + 4);
  endtask

  task automatic clear_channel(input int channel);
    next_cycle();
    drive_clear(channel);
    next_cycle();
  endtask

  // Run symbols of one channel at a fixed spacing
  task automatic run_symbols(input int channel, input int count, input int spacing,
                             input chan_config_t configuration, input int magnitude,
                             input int error_limit);
    for (int index = 0; index < count; index++) begin
      next_cycle();
      drive_pass(channel, 1'b1, 1'b0, 1'b0, configuration, random_symbol(magnitude), random_range(
                 -error_limit, error_limit));
      idle(spacing - 1);
    end
  endtask

  // CORDIC over random angles and vectors
  task automatic test_rotation();
    chan_config_t configuration;
    $display("tb_derotator: rotation accuracy over random phases and vectors");
    configuration = make_config(7, 0, 0, 0);
    clear_channel(0);
    run_symbols(0, 3000, MIN_SPACING, configuration, 19800, 511);
    run_symbols(0, 500, MIN_SPACING, configuration, 32767, 511);
    wait_drained();
  endtask

  // Constant frequency over long runs
  task automatic test_wrap();
    chan_config_t configuration;
    longint phase_start;
    longint freq_start;
    longint advance;
    int handoffs[3] = '{268369920, -150000000, 1234567};
    $display("tb_derotator: phase wrap with a constant frequency");
    configuration = make_config(0, 0, 0, 0);
    foreach (handoffs[index]) begin
      clear_channel(1);
      next_cycle();
      drive_handoff(1, handoffs[index], next_count[1] + 1);
      idle(3);
      run_symbols(1, 4000, MIN_SPACING + index, configuration, 4096, 0);
      wait_drained();
      phase_start = records[1][1].phase;
      freq_start = records[1][1].freq;
      advance = freq_start >>> 7;
      check(freq_start == clamp((longint'(handoffs[index]) + 65536) >>> 17, -2048, 2047) * 65536,
            "handoff not taken into the integrator");
      for (int symbol = 1; symbol < records[1].size(); symbol++) begin
        check(records[1][symbol].freq == freq_start, "integrator changed without error");
        check(records[1][symbol].phase == ((phase_start + (symbol - 1) * advance) & 24'hFF_FFFF),
              $sformatf("phase after %0d symbols is %0d", symbol, records[1][symbol].phase));
      end
    end

    // Leave a frequency with a fraction, then run without error
    $display("tb_derotator: phase wrap with a fractional frequency");
    clear_channel(1);
    configuration = make_config(0, 0, 5, 20);
    for (int index = 0; index < 12; index++) begin
      next_cycle();
      drive_pass(1, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), index < 8 ? 311 : 0);
      idle(MIN_SPACING - 1);
    end
    run_symbols(1, 6000, MIN_SPACING, configuration, 4096, 0);
    wait_drained();
    phase_start = records[1][20].phase;
    freq_start = records[1][20].freq;
    advance = freq_start >>> 7;
    check((freq_start & 127) != 0, "integrator holds no fraction in the wrap test");
    for (int symbol = 20; symbol < records[1].size(); symbol++) begin
      check(records[1][symbol].freq == freq_start, "integrator changed without error");
      check(records[1][symbol].phase == ((phase_start + (symbol - 20) * advance) & 24'hFF_FFFF),
            $sformatf(
            "fractional run: phase after %0d symbols is %0d", symbol, records[1][symbol].phase));
    end
  endtask

  // Drive the integrator into both limits with handoffs, once exactly one past the top
  task automatic test_limits();
    chan_config_t configuration;
    int firsts[3] = '{32'sh7FFF_0000, -32'sh7FFF_0000, 131072};
    longint limit;
    longint sum;
    $display("tb_derotator: integrator limits");
    configuration = make_config(0, 0, 0, 0);
    foreach (firsts[index]) begin
      clear_channel(6);
      for (int handoff = 0; handoff < 2; handoff++) begin
        next_cycle();
        drive_handoff(
            6, handoff == 0 ? firsts[index] : (index == 1 ? -32'sh7FFF_0000 : 32'sh7FFF_0000),
            next_count[6] + 1);
        idle(3);
        run_symbols(6, 3, MIN_SPACING, configuration, 4096, 0);
      end
      run_symbols(6, 6, MIN_SPACING, configuration, 4096, 0);
      wait_drained();
      limit = index == 1 ? -64'sd134217728 : 64'sd134217727;
      sum   = records[6][3].freq + (index == 1 ? -64'sd2048 : 64'sd2047) * 65536;
      check(records[6][4].freq == limit, $sformatf(
            "integrator reads %0d at its limit", records[6][4].freq));
      check(records[6][4].phase == ((records[6][3].phase + (sum >>> 7)) & 24'hFF_FFFF),
            "the limiting symbol does not advance by the unclamped sum");
      for (int symbol = 5; symbol < records[6].size(); symbol++) begin
        check(records[6][symbol].freq == limit, "integrator left its limit without error");
        check(
            records[6][symbol].phase
              == ((records[6][symbol-1].phase + (limit >>> 7)) & 24'hFF_FFFF),
            "phase does not advance by the clamped frequency");
      end
    end
  endtask

  // One error acts exactly four symbols later at any spacing
  task automatic test_delay();
    chan_config_t configuration;
    int spacings[4] = '{4, 5, 7, 13};
    $display("tb_derotator: loop delay at spacings 4, 5, 7 and 13");
    configuration = make_config(1, 10, 0, 0);
    foreach (spacings[index]) begin
      clear_channel(2);
      for (int symbol = 0; symbol < 16; symbol++) begin
        next_cycle();
        drive_pass(2, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), symbol == 5 ? 100 : 0);
        idle(spacings[index] - 1);
      end
      wait_drained();
      for (int symbol = 0; symbol < 16; symbol++) begin
        check(records[2][symbol].phase == (symbol < 9 ? 0 : 1600), $sformatf(
              "spacing %0d: phase of symbol %0d is %0d",
              spacings[index],
              symbol,
              records[2][symbol].phase
              ));
      end
    end
  endtask

  // Slots apply at their exact symbol count, also under hold
  task automatic test_slots();
    chan_config_t configuration;
    int first;
    $display("tb_derotator: slot application at the apply count");
    configuration = make_config(0, 0, 0, 0);
    for (int hold = 0; hold < 2; hold++) begin
      clear_channel(3);
      first = next_count[3];
      next_cycle();
      drive_step(3, 21, first + 3);
      drive_handoff(3, 1 << 24, first + 7);
      idle(3);
      for (int symbol = 0; symbol < 12; symbol++) begin
        next_cycle();
        drive_pass(3, 1'b1, 1'b0, 1'(hold), configuration, random_symbol(4096), 0);
        idle(MIN_SPACING - 1);
      end
      wait_drained();
      for (int symbol = 0; symbol < 12; symbol++) begin
        check(records[3][symbol].freq == (symbol < 7 ? 0 : 128 * 65536), $sformatf(
              "hold %0d: frequency of symbol %0d is %0d", hold, symbol, records[3][symbol].freq));
        check(
            records[3][symbol].phase == (symbol < 3 ? 0 : 21 * 524288)
              + (hold ? 0 : (symbol < 7 ? 0 : (symbol - 6) * 65536)),
            $sformatf("hold %0d: phase of symbol %0d is %0d", hold, symbol, records[3][symbol].phase
            ));
      end
    end
  endtask

  // Drain and non-strobe passes change nothing
  task automatic test_idle_passes();
    chan_config_t configuration;
    $display("tb_derotator: drain and non-strobe passes");
    configuration = make_config(3, 8, 1, 16);
    clear_channel(4);
    run_symbols(4, 20, MIN_SPACING, configuration, 4096, 200);
    for (int index = 0; index < 200; index++) begin
      next_cycle();
      drive_pass(4, 1'($urandom), 1'b1, 1'($urandom), configuration, random_symbol(4096),
                 random_range(-500, 500));
      idle(MIN_SPACING - 1);
      next_cycle();
      drive_pass(4, 1'b0, 1'($urandom), 1'($urandom), configuration, random_symbol(4096),
                 random_range(-500, 500));
      idle(MIN_SPACING - 1);
    end
    run_symbols(4, 20, MIN_SPACING, configuration, 4096, 200);
    wait_drained();
  endtask

  // Random traffic on four channels with slots, hold and idle passes
  task automatic run_mixed(input int cycles, input int alone_channel, input int script_length,
                           input bit others);
    chan_config_t configurations[4];
    int channel;
    int script_index;
    bit strobe;
    bit drain;
    bit hold;
    longint gap[NUM_CHANNELS];
    configurations[0] = make_config(3, 8, 1, 16);
    configurations[1] = make_config(7, 4, 7, 12);
    configurations[2] = make_config(1, 12, 3, 22);
    configurations[3] = make_config(5, 30, 2, 31);
    script_index = 0;
    for (int index = 0; index < NUM_CHANNELS; index++) gap[index] = MIN_SPACING;
    for (int step = 0; step < cycles && script_index < script_length; step++) begin
      next_cycle();
      channel = others ? random_range(0, 3) + 8 : alone_channel;
      if ($urandom_range(3) == 0 || cycle - last_issue[channel] < gap[channel]) begin
        continue;
      end
      gap[channel] = others ? random_range(MIN_SPACING, 9) : MIN_SPACING;
      if (channel == alone_channel) begin
        // Script of the isolated channel, a function of its symbol index only
        drive_pass(channel, 1'b1, 1'b0, script_index % 50 >= 45, configurations[script_index%4],
                   '{i: signal_t'(script_index * 37), q: signal_t'(4000 - script_index * 11)},
                   (script_index * 97) % 301 - 150);
        if (script_index % 40 == 10) begin
          drive_step(channel, script_index % 32, next_count[channel] + 2);
        end
        script_index++;
        next_cycle();
        if (script_index % 40 == 20) begin
          drive_handoff(channel, script_index * 100003 - 2000000, next_count[channel] + 9);
        end
      end else begin
        strobe = $urandom_range(2) != 0;
        drain  = $urandom_range(9) == 0;
        hold   = $urandom_range(7) == 0;
        drive_pass(channel, strobe, drain, hold, configurations[channel%4], random_symbol(20000),
                   random_range(-400, 400));
      end
      // Write slots of the other channels at random
      if (others && channel != alone_channel && $urandom_range(15) == 0) begin
        next_cycle();
        drive_step(channel, random_range(0, 31), next_count[channel] + random_range(0, 3));
      end
      if (others && channel != alone_channel && $urandom_range(15) == 0) begin
        next_cycle();
        drive_handoff(channel, int'($urandom), next_count[channel] + random_range(1, 12));
      end
    end
    wait_drained();
  endtask

  // The same channel alone and interleaved gives the same results
  task automatic test_isolation();
    record_t alone[$];
    int alone_start;
    $display("tb_derotator: channel 9 alone and among three others");
    clear_channel(9);
    alone_start = next_count[9];
    run_mixed(200000, 9, 600, 1'b0);
    alone = records[9];
    clear_channel(9);
    for (int other = 8; other < 12; other++) begin
      if (other != 9) clear_channel(other);
    end
    next_count[9] = alone_start;
    run_mixed(2000000, 9, 600, 1'b1);
    check(records[9].size() == alone.size(), "interleaved run has a different symbol count");
    for (int index = 0; index < alone.size() && index < records[9].size(); index++) begin
      check(
          records[9][index].phase == alone[index].phase
            && records[9][index].freq == alone[index].freq
            && records[9][index].symbol_i == alone[index].symbol_i
            && records[9][index].symbol_q == alone[index].symbol_q,
          $sformatf("symbol %0d of channel 9 differs between alone and interleaved", index));
    end
    $display("tb_derotator: %0d symbols of channel 9 compared", alone.size());
  endtask

  // Reset in mid-traffic, then a pass in the first cycle after it
  task automatic test_reset();
    chan_config_t configuration;
    $display("tb_derotator: reset in mid-traffic");
    configuration = make_config(3, 8, 1, 16);
    clear_channel(5);
    run_symbols(5, 14, MIN_SPACING, configuration, 4096, 300);
    next_cycle();
    rst_n = 1'b0;
    idle(3);
    bank_queue.delete();
    output_queue.delete();
    error_queue.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
      records[channel].delete();
    end
    next_cycle();
    rst_n = 1'b1;
    drive_pass(5, 1'b1, 1'b0, 1'b0, configuration, random_symbol(4096), 17);
    idle(MIN_SPACING);
    run_symbols(5, 30, MIN_SPACING, configuration, 4096, 300);
    wait_drained();
    check(records[5].size() == 31, "symbols after reset missing");
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    pass_in = '0;
    error_write = '0;
    step_write = '0;
    handoff_write = '0;
    clear = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_clear(channel);
      next_count[channel] = int'($urandom_range(255));
      last_issue[channel] = -100;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_rotation();
    test_wrap();
    test_limits();
    test_delay();
    test_slots();
    test_idle_passes();
    test_isolation();
    test_reset();
    check(bank_queue.size() == 0 && output_queue.size() == 0, "expected events left over");

    $display("tb_derotator: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
