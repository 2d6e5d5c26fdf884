// Gain control testbench
module tb_agc;
  import jd_pkg::*;

  localparam real CORDIC_GAIN = 1.6468;
  localparam int SOURCES = 8;
  localparam int SAMPLES = 4000;
  localparam int NEVER = -1;
  localparam int FIRST_LOCKED_POSITION = 36;
  localparam int SPLIT_LAST = 35;
  localparam int VOTE_LAST = 3;
  localparam int PILOT_FIRST = 4;
  localparam int PILOT_LAST = 19;
  localparam int LOCKED_CODE_MAX = 6;
  localparam int MEASURE_DELAY = 40;
  localparam int SETTLE_SAMPLES = 3000;
  localparam real GAIN_TOLERANCE = 0.015;
  localparam int LOG_MIN = -512;
  localparam int LOG_MAX = 511;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef struct {
    int  channel;
    real amplitude;
    int  gain_initial;
    bit  freeze;
    int  target;
    int  block_code;
    // Frame lock from this measure on, at position 36
    int  locked_from;
    // Level factor from this sample on
    int  step_at;
    real step_gain;
    // Block code from this sample on
    int  code_at;
    int  code_after;
  } source_t;

  typedef struct {
    int             due_cycle;
    power_measure_t measure;
  } pending_measure_t;

  logic             clk;
  logic             rst_n;
  issue_pass_t      ingress_agc_pass_s0;
  gained_pass_t     agc_timing_pass_s6;
  agc_status_t      agc_regs_status_s6;
  power_measure_t   snr_agc_power_p0;
  channel_clear_t   ingress_ctx_clear;

  source_t          sources             [     SOURCES];
  int               log_table           [         128];
  int               exp_table           [         128];
  pending_measure_t measures            [           $];

  // Reference state per channel
  bit               model_started       [NUM_CHANNELS];
  int               model_log_gain      [NUM_CHANNELS];
  bit               model_pending       [NUM_CHANNELS];
  int               model_step          [NUM_CHANNELS];
  int               model_apply         [NUM_CHANNELS];
  int               model_count         [NUM_CHANNELS];
  longint           model_sum           [NUM_CHANNELS];
  int               model_vote          [NUM_CHANNELS];
  int               measure_count       [NUM_CHANNELS];
  int               issued_count        [NUM_CHANNELS];
  int               strobe_phase        [NUM_CHANNELS];
  int               last_issue          [NUM_CHANNELS];
  int               last_gain           [NUM_CHANNELS];
  int               expected_out        [NUM_CHANNELS] [$];

  int               cycle;
  int               errors;
  int               checked;
  int               steps_applied;
  int               pilot_steps;
  int               dropped_blocks;
  int               votes_taken;

  jd_agc u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ingress_agc_pass_s0(ingress_agc_pass_s0),
      .agc_timing_pass_s6 (agc_timing_pass_s6),
      .agc_regs_status_s6 (agc_regs_status_s6),
      .snr_agc_power_p0   (snr_agc_power_p0),
      .ingress_ctx_clear  (ingress_ctx_clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $error("watchdog");
      $finish;
    end
  end

  // Report a failure
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Build the tables from their formulas
  function automatic void build_tables();
    for (int index = 0; index < 128; index++) begin
      log_table[index] = $rtoi($floor(128.0 * $ln(1.0 + index / 128.0) / $ln(2.0) + 0.5));
      exp_table[index] = $rtoi($floor(32768.0 * 2.0 ** (index / 128.0) + 0.5));
    end
  endfunction

  // Integer log2 with a seven-bit mantissa
  function automatic int log_of(input longint value, input int width);
    int top;
    int mantissa;
    top = 0;
    for (int index = 0; index < width; index++) begin
      if (value[index]) top = index;
    end
    mantissa = int'(((value << (width - 1 - top)) >> (width - 8)) & 127);
    return 128 * top + log_table[mantissa];
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int linear_gain(input int log_gain);
    int octave;
    octave = log_gain >>> 7;
    return exp_table[log_gain&127] >> (3 - octave);
  endfunction

  function automatic int scaled(input int sample, input int gain);
    longint product;
    product = longint'(sample) * longint'(gain >> 1);
    return clamp(int'((product + 8192) >>> 14), -32768, 32767);
  endfunction

  // Run one sample pass through the reference
  function automatic void model_sample(input int channel, input chan_config_t configuration,
                                       input int count, input sample_t sample);
    int gain;
    if (!model_started[channel]) begin
      if (configuration.gain_initial == 0) begin
        model_log_gain[channel] = LOG_MIN;
      end else begin
        model_log_gain[channel] =
            clamp(log_of(configuration.gain_initial, 16) - 128 * 12, LOG_MIN, LOG_MAX);
      end
      model_started[channel] = 1'b1;
    end
    if (model_pending[channel] && model_apply[channel] == count % 32) begin
      model_pending[channel] = 1'b0;
      if (!configuration.gain_freeze) begin
        model_log_gain[channel] =
            clamp(model_log_gain[channel] + model_step[channel], LOG_MIN, LOG_MAX);
        steps_applied++;
      end
    end
    gain = linear_gain(model_log_gain[channel]);
    expected_out[channel].push_back(gain);
    expected_out[channel].push_back(scaled(sample.i, gain));
    expected_out[channel].push_back(scaled(sample.q, gain));
  endfunction

  // Log of a block or pilot sum in Q.7, less the octave of its length
  function automatic int mean_log(input longint sum, input int octaves);
    return ((sum == 0) ? 0 : log_of(sum, 22)) - 128 * (octaves + 7);
  endfunction

  // Run one power measure through the reference
  function automatic void model_power(input power_measure_t measure);
    int channel;
    int power;
    int pilot_power;
    int position;
    int code;
    int vote;
    int level_error;
    int single_log;
    bit split;
    bit pilot_frame;
    longint total;
    channel = int'(measure.channel);
    power = clamp((int'(measure.power) + 4) >> 3, 0, 2047);
    pilot_power = clamp((int'(measure.power) + 4) >> 3, 0, 32767);
    position = int'(measure.frame_position);
    split = measure.frame_lock && position <= SPLIT_LAST;
    code = int'(measure.gain_block_code);
    if (measure.frame_lock && code > LOCKED_CODE_MAX) code = LOCKED_CODE_MAX;
    vote = split ? model_vote[channel] : 0;
    pilot_frame = split && position >= PILOT_FIRST && vote == 3;

    // Vote on a single pilot
    if (split && position <= VOTE_LAST) begin
      single_log  = ((pilot_power == 0) ? 0 : log_of(pilot_power, 15)) - 128 * 7;
      level_error = 4 * int'(signed'(measure.gain_target)) - single_log;
      if (position == 0) vote = 0;
      if ((level_error > 128 || level_error < -128) && vote < 3) vote++;
      model_vote[channel] = vote;
    end else if (split) begin
      model_vote[channel] = (pilot_frame && position < SPLIT_LAST) ? 3 : 0;
    end else begin
      model_vote[channel] = 0;
    end

    // Pilot section
    if (pilot_frame) begin
      if (position == PILOT_FIRST) begin
        model_count[channel] = 1;
        model_sum[channel]   = pilot_power;
        votes_taken++;
      end else if (position < PILOT_LAST) begin
        model_count[channel]++;
        model_sum[channel] += pilot_power;
      end else if (position == PILOT_LAST) begin
        total = model_sum[channel] + pilot_power;
        model_count[channel] = 0;
        model_sum[channel] = 0;
        level_error = 4 * int'(signed'(measure.gain_target)) - mean_log(total, 4);
        if (!measure.gain_freeze && (level_error > 62 || level_error < -62)) begin
          model_step[channel] = 8 * clamp((level_error + 8) >>> 4, -32, 31);
          model_apply[channel] = (int'(measure.sample_count) + int'(GAIN_LEAD_SAMPLES)) % 32;
          model_pending[channel] = 1'b1;
          pilot_steps++;
        end
      end else begin
        model_count[channel] = 0;
        model_sum[channel]   = 0;
      end
      return;
    end

    // Block, dropped when it outgrew its length
    total = model_sum[channel] + power;
    if (model_count[channel] > (1 << (code + 4)) - 1) begin
      model_count[channel] = 0;
      model_sum[channel]   = 0;
      dropped_blocks++;
    end else if (model_count[channel] == (1 << (code + 4)) - 1) begin
      level_error = 4 * int'(signed'(measure.gain_target)) - mean_log(total, code + 4);
      if (!measure.gain_freeze) begin
        model_step[channel] = clamp((level_error + 4) >>> 3, -32, 31);
        model_apply[channel] = (int'(measure.sample_count) + int'(GAIN_LEAD_SAMPLES)) % 32;
        model_pending[channel] = 1'b1;
      end
      model_count[channel] = 0;
      model_sum[channel]   = 0;
    end else begin
      model_count[channel]++;
      model_sum[channel] = total;
    end
  endfunction

  // Check every output pass against the reference
  always @(posedge clk) begin
    if (rst_n && agc_timing_pass_s6.valid && !agc_timing_pass_s6.drain) begin
      int channel;
      int gain;
      int out_i;
      int out_q;
      signal_t sample_i;
      signal_t sample_q;
      channel  = int'(agc_timing_pass_s6.channel);
      sample_i = agc_timing_pass_s6.sample.i;
      sample_q = agc_timing_pass_s6.sample.q;
      if (expected_out[channel].size() < 3) begin
        fail($sformatf("unexpected pass on channel %0d", channel));
      end else begin
        gain  = expected_out[channel].pop_front();
        out_i = expected_out[channel].pop_front();
        out_q = expected_out[channel].pop_front();
        if (!agc_regs_status_s6.valid || int'(agc_regs_status_s6.gain) != gain
            || int'(sample_i) != out_i || int'(sample_q) != out_q) begin
          fail($sformatf(
               "channel %0d: gain %0d sample %0d %0d, expected %0d %0d %0d",
               channel,
               agc_regs_status_s6.gain,
               sample_i,
               sample_q,
               gain,
               out_i,
               out_q
               ));
        end
        last_gain[channel] = int'(agc_regs_status_s6.gain);
        checked++;
      end
      // Emulate the derotated strobe power on every second sample
      if (strobe_phase[channel] == 0) begin
        pending_measure_t entry;
        real power;
        int power_word;
        int source;
        bit locked;
        int position;
        power = (real'(sample_i) ** 2 + real'(sample_q) ** 2) * CORDIC_GAIN ** 2 / 2.0 ** 14;
        power_word = (power > 262143.0) ? 262143 : $rtoi(power);
        source = source_of(channel);
        locked = sources[source].locked_from != NEVER
            && measure_count[channel] >= sources[source].locked_from;
        position = locked ? (FIRST_LOCKED_POSITION + measure_count[channel]
            - sources[source].locked_from) % int'(FRAME_LENGTH) : 0;
        entry.due_cycle = cycle + MEASURE_DELAY - AGC_LATENCY;
        entry.measure = '{
            valid: 1'b1,
            channel: agc_timing_pass_s6.channel,
            sample_count: agc_timing_pass_s6.sample_count,
            gain_freeze: agc_timing_pass_s6.configuration.gain_freeze,
            gain_target: agc_timing_pass_s6.configuration.gain_target,
            gain_block_code: agc_timing_pass_s6.configuration.gain_block_code,
            frame_lock: locked,
            frame_position: FRAME_COUNT_WIDTH'(position),
            power: POWER_WIDTH'(power_word)
        };
        measures.push_back(entry);
        measure_count[channel]++;
      end
      strobe_phase[channel] = 1 - strobe_phase[channel];
    end
  end

  // Send the measures after the symbol section's delay
  always @(negedge clk) begin
    snr_agc_power_p0 = '0;
    if (measures.size() > 0 && measures[0].due_cycle <= cycle) begin
      snr_agc_power_p0 = measures[0].measure;
      model_power(measures[0].measure);
      void'(measures.pop_front());
    end
  end

  // Find the source of a channel
  function automatic int source_of(input int channel);
    for (int s = 0; s < SOURCES; s++) begin
      if (sources[s].channel == channel) return s;
    end
    return 0;
  endfunction

  // Level of a source at one of its samples
  function automatic real level_of(input int source, input int count);
    real amplitude;
    amplitude = sources[source].amplitude;
    if (sources[source].step_at != NEVER && count >= sources[source].step_at) begin
      amplitude *= sources[source].step_gain;
    end
    return amplitude;
  endfunction

  // Issue one pass in the coming cycle
  task automatic drive(input int source, input bit drain);
    chan_config_t configuration;
    sample_t sample;
    logic [31:0] bits;
    int channel;
    real amplitude;
    channel = sources[source].channel;
    configuration = CONFIG_RESET;
    configuration.gain_initial = gain_t'(sources[source].gain_initial);
    configuration.gain_freeze = sources[source].freeze;
    configuration.gain_target = 8'(sources[source].target);
    configuration.gain_block_code = 3'(sources[source].block_code);
    if (sources[source].code_at != NEVER && issued_count[channel] >= sources[source].code_at) begin
      configuration.gain_block_code = 3'(sources[source].code_after);
    end
    amplitude = level_of(source, issued_count[channel]);
    bits = $urandom;
    sample.i = sample_word_t'($rtoi((bits[3] ? 1.0 : -1.0) * amplitude * 23170.0));
    sample.q = sample_word_t'($rtoi((bits[11] ? 1.0 : -1.0) * amplitude * 23170.0));
    if (cycle - last_issue[channel] < int'(MIN_SPACING)) begin
      fail($sformatf("testbench broke the spacing on channel %0d", channel));
    end
    last_issue[channel] = cycle;
    ingress_agc_pass_s0 = '{
        valid: 1'b1,
        drain: drain,
        channel: channel_t'(channel),
        sample_count: sample_count_t'(issued_count[channel]),
        loop_hold: 1'b0,
        commit_pending: 1'b0,
        configuration: configuration,
        sample : drain ? '0 : sample
    };
    if (!drain) begin
      model_sample(channel, configuration, issued_count[channel], sample);
      issued_count[channel]++;
    end
  endtask

  initial begin
    int remaining[SOURCES];
    int total;
    build_tables();
    errors = 0;
    checked = 0;
    steps_applied = 0;
    pilot_steps = 0;
    dropped_blocks = 0;
    votes_taken = 0;
    cycle = 0;
    ingress_agc_pass_s0 = '0;
    snr_agc_power_p0 = '0;
    ingress_ctx_clear = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_started[channel] = 1'b0;
      model_pending[channel] = 1'b0;
      model_count[channel] = 0;
      model_sum[channel] = 0;
      model_vote[channel] = 0;
      measure_count[channel] = 0;
      issued_count[channel] = 0;
      strobe_phase[channel] = 0;
      last_issue[channel] = -100;
      last_gain[channel] = 0;
    end
    // Unlocked channels of the block average
    sources[0] = '{
        channel: 3,
        amplitude: 0.1,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 0,
        block_code: 0,
        locked_from: NEVER,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: NEVER,
        code_after: 0
    };
    sources[1] = '{
        channel: 7,
        amplitude: 0.3,
        gain_initial: 12345,
        freeze: 1'b1,
        target: 0,
        block_code: 1,
        locked_from: NEVER,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: NEVER,
        code_after: 0
    };
    sources[2] = '{
        channel: 12,
        amplitude: 0.5,
        gain_initial: 40000,
        freeze: 1'b0,
        target: 32,
        block_code: 2,
        locked_from: NEVER,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: NEVER,
        code_after: 0
    };
    // Locked channels whose level steps by +12 dB and by +9 dB at a frame start, the
    // second with a target of +6 dB, so that its pilots lie 15 dB above unit energy
    sources[3] = '{
        channel: 20,
        amplitude: 0.1,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 0,
        block_code: 2,
        locked_from: 100,
        step_at: 2 * (100 + int'(PAYLOAD_LENGTH)),
        step_gain: 3.981,
        code_at: NEVER,
        code_after: 0
    };
    sources[4] = '{
        channel: 33,
        amplitude: 0.2,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 64,
        block_code: 2,
        locked_from: 60,
        step_at: 2 * (60 + int'(PAYLOAD_LENGTH)),
        step_gain: 2.818,
        code_at: NEVER,
        code_after: 0
    };
    // A silent channel, whose block error exceeds 12 bits
    sources[5] = '{
        channel: 41,
        amplitude: 0.0,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 0,
        block_code: 5,
        locked_from: NEVER,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: NEVER,
        code_after: 0
    };
    // Frame lock acquired in a 2048-symbol block at a count over 1023, and a
    // block code lowered from 6 to 0 in mid-block, both settled
    sources[6] = '{
        channel: 50,
        amplitude: 0.3,
        gain_initial: 8291,
        freeze: 1'b0,
        target: 0,
        block_code: 7,
        locked_from: 1500,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: NEVER,
        code_after: 0
    };
    sources[7] = '{
        channel: 58,
        amplitude: 0.3,
        gain_initial: 8291,
        freeze: 1'b0,
        target: 0,
        block_code: 6,
        locked_from: NEVER,
        step_at: NEVER,
        step_gain: 1.0,
        code_at: 2 * (1024 + 500),
        code_after: 0
    };
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Eight channels with random idles and drains
    $display("Gain control on %0d channels, %0d samples each", SOURCES, SAMPLES);
    total = 0;
    for (int s = 0; s < SOURCES; s++) begin
      remaining[s] = SAMPLES;
      total += SAMPLES;
    end
    while (total > 0) begin
      int s;
      @(negedge clk);
      ingress_agc_pass_s0 = '0;
      s = int'($urandom % (SOURCES + 1));
      if (s < SOURCES && remaining[s] > 0
          && cycle - last_issue[sources[s].channel] >= int'(MIN_SPACING)) begin
        if ($urandom % 20 == 0) begin
          drive(s, 1'b1);
        end else begin
          drive(s, 1'b0);
          remaining[s]--;
          total--;
        end
      end
    end
    @(negedge clk);
    ingress_agc_pass_s0 = '0;
    repeat (MEASURE_DELAY + 20) @(negedge clk);

    // Compare the settled gains with the ideal ones
    for (int s = 0; s < SOURCES; s++) begin
      real ideal;
      real settled;
      settled = last_gain[sources[s].channel] / 4096.0;
      if (sources[s].amplitude == 0.0) begin
        $display("channel %0d: silent, gain %.4f from %.4f", sources[s].channel, settled,
                 sources[s].gain_initial / 4096.0);
        if (settled < 1.5 * sources[s].gain_initial / 4096.0) begin
          fail($sformatf("silent channel %0d lowers or keeps its gain", sources[s].channel));
        end
        continue;
      end
      if (sources[s].freeze) begin
        ideal = sources[s].gain_initial / 4096.0;
      end else begin
        ideal = 2.0 ** (sources[s].target / 64.0) /
            (CORDIC_GAIN * level_of(s, issued_count[sources[s].channel] - 1));
      end
      $display("channel %0d: gain %.4f, ideal %.4f, initial %.4f", sources[s].channel, settled,
               ideal, sources[s].gain_initial / 4096.0);
      if (settled < ideal * (1.0 - GAIN_TOLERANCE) || settled > ideal * (1.0 + GAIN_TOLERANCE))
      begin
        fail($sformatf(
             "channel %0d settles at gain %.4f, ideal %.4f", sources[s].channel, settled, ideal));
      end
    end
    $display("%0d passes checked bit for bit, %0d gain steps applied", checked, steps_applied);
    $display("%0d pilot sections taken, %0d pilot steps written, %0d blocks dropped", votes_taken,
             pilot_steps, dropped_blocks);
    if (checked != SOURCES * SAMPLES || steps_applied < 20) begin
      fail("too few passes or gain steps checked");
    end
    if (pilot_steps < 2 || dropped_blocks < 2) begin
      fail("the level steps or the outgrown blocks were not exercised");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("gain control test failed");
    end
    $finish;
  end

endmodule
