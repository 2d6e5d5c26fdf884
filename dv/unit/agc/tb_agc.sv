// Gain control testbench
module tb_agc;
  import jd_pkg::*;

  localparam real CORDIC_GAIN = 1.6468;
  localparam int SOURCES = 9;
  localparam int SAMPLES = 6000;
  localparam int MEASURE_DELAY = 40;
  localparam int SETTLE_SAMPLES = 3000;
  localparam real GAIN_TOLERANCE = 0.015;
  localparam int LOG_MIN = -512;
  localparam int LOG_MAX = 511;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int APPLY_RANGE = 32;
  localparam int VOTE_PILOTS = 4;
  localparam int PILOT_END = 19;
  localparam int DEAD_BAND = 62;
  localparam int LOCKED_CODE_LIMIT = 6;
  localparam int NO_FRAME = -1;
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS + 4;
  localparam int RESTART_SOURCE = 2;
  localparam int RESTART_SAMPLES = SAMPLES / 4;
  localparam int POWER_WRITE_STAGE = 5;
  localparam int RESTART_QUIET_CYCLES = MEASURE_DELAY + POWER_WRITE_STAGE + 2;

  typedef struct {
    int  channel;
    real amplitude;
    int  gain_initial;
    bit  freeze;
    int  target;
    int  block_code;
    int  lock_strobe;
    int  frame_length;
    int  step_frame;
    real step_db;
    int  loss_frame;
    int  code_change_strobe;
    int  changed_code;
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
  bit               model_fresh         [NUM_CHANNELS];
  int               model_log_gain      [NUM_CHANNELS];
  bit               model_pending       [NUM_CHANNELS];
  int               model_step          [NUM_CHANNELS];
  bit               model_coarse        [NUM_CHANNELS];
  int               model_apply         [NUM_CHANNELS];
  int               model_count         [NUM_CHANNELS];
  longint           model_sum           [NUM_CHANNELS];
  int               issued_count        [NUM_CHANNELS];
  int               strobe_phase        [NUM_CHANNELS];
  int               last_issue          [NUM_CHANNELS];
  int               last_gain           [NUM_CHANNELS];
  int               expected_out        [NUM_CHANNELS] [$];

  int               cycle;
  int               errors;
  int               restarts;
  int               fresh_passes;
  int               checked;
  int               steps_applied;
  int               coarse_applied;
  int               pilot_steps         [NUM_CHANNELS];
  int               pilot_sections      [NUM_CHANNELS];
  int               source_of           [NUM_CHANNELS];
  int               dropped_blocks      [NUM_CHANNELS];
  int               last_pilot_step     [NUM_CHANNELS];
  int               strobe_count        [NUM_CHANNELS];

  jd_agc u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ingress_agc_pass_s0(ingress_agc_pass_s0),
      .agc_timing_pass_s6 (agc_timing_pass_s6),
      .agc_regs_status_s6 (agc_regs_status_s6),
      .snr_agc_power_p0   (snr_agc_power_p0),
      .ingress_ctx_clear  (ingress_ctx_clear)
  );

  `include "tb_clock_watchdog.svh"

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
                                       input int count, input bit fresh, input sample_t sample);
    int gain;
    if (fresh) begin
      if (configuration.gain_initial == 0) begin
        model_log_gain[channel] = LOG_MIN;
      end else begin
        model_log_gain[channel] =
            clamp(log_of(configuration.gain_initial, 16) - 128 * 12, LOG_MIN, LOG_MAX);
      end
      model_fresh[channel] = 1'b0;
    end
    if (model_pending[channel] && model_apply[channel] == count % APPLY_RANGE) begin
      model_pending[channel] = 1'b0;
      if (!configuration.gain_freeze) begin
        model_log_gain[channel] = clamp(
            model_log_gain[channel] + (model_coarse[channel] ? 8 : 1) * model_step[channel],
            LOG_MIN,
            LOG_MAX
        );
        steps_applied++;
        if (model_coarse[channel]) coarse_applied++;
      end
    end
    gain = linear_gain(model_log_gain[channel]);
    expected_out[channel].push_back(gain);
    expected_out[channel].push_back(scaled(sample.i, gain));
    expected_out[channel].push_back(scaled(sample.q, gain));
  endfunction

  // Make a step pending in the slot
  function automatic void write_step(input int channel, input int step, input bit coarse,
                                     input int count);
    model_step[channel] = step;
    model_coarse[channel] = coarse;
    model_apply[channel] = (count + int'(GAIN_LEAD_SAMPLES)) % APPLY_RANGE;
    model_pending[channel] = 1'b1;
  endfunction

  // Block update of one measure, with the block step at its end
  function automatic void block_update(input power_measure_t measure, input int code,
                                       input int power, inout int count, inout longint sum);
    int channel;
    int log_power;
    int level_error;
    channel = int'(measure.channel);
    sum += power;

    // Drop a block that was started with a longer length
    if (count >= (1 << (code + 4))) begin
      dropped_blocks[channel]++;
      count = 0;
      sum   = 0;
      return;
    end
    if (count < (1 << (code + 4)) - 1) begin
      count++;
      return;
    end
    if (!measure.gain_freeze) begin
      log_power   = sum == 0 ? -128 * (code + 11) : log_of(sum, 22) - 128 * (code + 11);
      level_error = 4 * int'(signed'(measure.gain_target)) - log_power;
      write_step(channel, clamp((level_error + 4) >>> 3, -32, 31), 1'b0,
                 int'(measure.sample_count));
    end
    count = 0;
    sum   = 0;
  endfunction

  // Vote of one pilot, set when its power lies more than 3 dB from the target
  function automatic int pilot_vote(input power_measure_t measure, input int power);
    int log_power;
    log_power = power == 0 ? -896 : log_of(power, 15) - 128 * 7;
    return (4 * int'(signed'(measure.gain_target)) - log_power > 128
            || log_power - 4 * int'(signed'(measure.gain_target)) > 128) ? 1 : 0;
  endfunction

  // Run one power measure through the reference. The power bank word is kept as the design
  // keeps it, with the pilot state in the top bits of both fields at positions 0 to 35.
  function automatic void model_power(input power_measure_t measure);
    int channel;
    int power;
    int pilot;
    int position;
    int code;
    int vote;
    int count;
    longint sum;
    int log_power;
    int level_error;
    channel  = int'(measure.channel);
    power    = clamp((int'(measure.power) + 4) >> 3, 0, 2047);
    pilot    = clamp((int'(measure.power) + 4) >> 3, 0, 32767);
    position = int'(measure.frame_position);

    // Read the word whole without frame lock and in the payload
    if (!measure.frame_lock || position >= PILOT_LENGTH) begin
      code  = measure.frame_lock && measure.gain_block_code > LOCKED_CODE_LIMIT ?
          LOCKED_CODE_LIMIT : int'(measure.gain_block_code);
      count = model_count[channel];
      sum = model_sum[channel];
      block_update(measure, code, power, count, sum);
      model_count[channel] = count;
      model_sum[channel]   = sum;
      return;
    end

    // Split the word into the block and the pilot state
    code  = measure.gain_block_code > LOCKED_CODE_LIMIT ?
        LOCKED_CODE_LIMIT : int'(measure.gain_block_code);
    vote = 2 * ((model_count[channel] >> 10) & 1) + int'((model_sum[channel] >> 21) & 1);
    count = model_count[channel] & 1023;
    sum = model_sum[channel] & 64'h1F_FFFF;
    if (position < VOTE_PILOTS) begin
      block_update(measure, code, power, count, sum);
      vote = position == 0 ? pilot_vote(measure, pilot) :
          clamp(vote + pilot_vote(measure, pilot), 0, 3);
    end else if (vote != 3) begin
      block_update(measure, code, power, count, sum);
      vote = 0;
    end else if (position == VOTE_PILOTS) begin
      count = 1;
      sum   = pilot;
      pilot_sections[channel]++;
    end else if (position < PILOT_END) begin
      count++;
      sum += pilot;
    end else if (position == PILOT_END) begin
      sum += pilot;
      log_power   = sum == 0 ? -1408 : log_of(sum, 22) - 128 * 11;
      level_error = 4 * int'(signed'(measure.gain_target)) - log_power;
      if (!measure.gain_freeze && (level_error > DEAD_BAND || level_error < -DEAD_BAND)) begin
        write_step(channel, clamp((level_error + 8) >>> 4, -32, 31), 1'b1,
                   int'(measure.sample_count));
        pilot_steps[channel]++;
        last_pilot_step[channel] = model_step[channel];
      end
      count = 0;
      sum   = 0;
    end else begin
      count = 0;
      sum   = 0;
      if (position == PILOT_LENGTH - 1) vote = 0;
    end
    model_count[channel] = (vote >> 1) * 1024 + count;
    model_sum[channel]   = longint'(vote & 1) * 64'h20_0000 + sum;
  endfunction

  // Frame position of a channel's strobe, or NO_FRAME without frame lock. Lock starts at
  // position 36, where the frame sync first reports it, and a loss follows position 35.
  function automatic int strobe_position(input int source, input int strobe);
    int locked;
    if (sources[source].lock_strobe < 0 || strobe < sources[source].lock_strobe) return NO_FRAME;
    locked = strobe - sources[source].lock_strobe + PILOT_LENGTH;
    if (sources[source].loss_frame >= 0 && locked >= sources[source].loss_frame * sources[source].frame_length + PILOT_LENGTH)
      return NO_FRAME;
    return locked % sources[source].frame_length;
  endfunction

  // Amplitude of a channel's samples, stepped from the first pilot of a frame on
  function automatic real source_amplitude(input int source, input int strobe);
    int locked;
    if (sources[source].step_frame < 0 || sources[source].lock_strobe < 0
        || strobe < sources[source].lock_strobe)
      return sources[source].amplitude;
    locked = strobe - sources[source].lock_strobe + PILOT_LENGTH;
    if (locked / sources[source].frame_length < sources[source].step_frame)
      return sources[source].amplitude;
    return sources[source].amplitude * 10.0 ** (sources[source].step_db / 20.0);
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
      int position;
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
        power = (real'(sample_i) ** 2 + real'(sample_q) ** 2) * CORDIC_GAIN ** 2 / 2.0 ** 14;
        power_word = (power > 262143.0) ? 262143 : $rtoi(power);
        entry.due_cycle = cycle + MEASURE_DELAY - AGC_LATENCY;
        entry.measure = '0;
        entry.measure.valid = 1'b1;
        entry.measure.channel = agc_timing_pass_s6.channel;
        entry.measure.sample_count = agc_timing_pass_s6.sample_count;
        entry.measure.gain_freeze = agc_timing_pass_s6.configuration.gain_freeze;
        entry.measure.gain_target = agc_timing_pass_s6.configuration.gain_target;
        entry.measure.gain_block_code = agc_timing_pass_s6.configuration.gain_block_code;
        entry.measure.power = POWER_WIDTH'(power_word);

        // Give the strobe its frame flags from the channel's own frame schedule
        position = strobe_position(source_of[channel], strobe_count[channel]);
        entry.measure.frame_lock = position != NO_FRAME;
        entry.measure.frame_position = position == NO_FRAME ? '0 : position;
        measures.push_back(entry);
        strobe_count[channel]++;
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

  // Tell whether a channel has no pass or power measure left in the unit
  function automatic bit channel_quiet(input int channel);
    if (cycle - last_issue[channel] < RESTART_QUIET_CYCLES) return 1'b0;
    foreach (measures[index]) begin
      if (int'(measures[index].measure.channel) == channel) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Clear a channel in the coming cycle and start its reference again
  function automatic void clear_channel(input int channel);
    ingress_ctx_clear = '{valid: 1'b1, channel: channel_t'(channel)};
    model_fresh[channel] = 1'b1;
    model_log_gain[channel] = 0;
    model_pending[channel] = 1'b0;
    model_count[channel] = 0;
    model_sum[channel] = 0;
    issued_count[channel] = 0;
    strobe_phase[channel] = 0;

    // Hold the next pass off for MIN_SPACING cycles, more than the two that the banks need
    last_issue[channel] = cycle;
    restarts++;
  endfunction

  // Issue one pass in the coming cycle
  task automatic drive(input int source, input bit drain);
    chan_config_t configuration;
    sample_t sample;
    logic [31:0] bits;
    int channel;
    real amplitude;
    bit fresh;
    channel = sources[source].channel;
    configuration = CONFIG_RESET;
    configuration.gain_initial = gain_t'(sources[source].gain_initial);
    configuration.gain_freeze = sources[source].freeze;
    configuration.gain_target = 8'(sources[source].target);
    configuration.gain_block_code = 3'(sources[source].block_code);
    if (sources[source].code_change_strobe >= 0
        && issued_count[channel] / 2 >= sources[source].code_change_strobe)
      configuration.gain_block_code = 3'(sources[source].changed_code);
    bits = $urandom;
    amplitude = source_amplitude(source, issued_count[channel] / 2);
    sample.i = sample_word_t'($rtoi((bits[3] ? 1.0 : -1.0) * amplitude * 23170.0));
    sample.q = sample_word_t'($rtoi((bits[11] ? 1.0 : -1.0) * amplitude * 23170.0));
    if (cycle - last_issue[channel] < int'(MIN_SPACING)) begin
      fail($sformatf("testbench broke the spacing on channel %0d", channel));
    end
    last_issue[channel] = cycle;

    // Mark the first sample pass after reset or a clear, as the ingress does
    fresh = !drain && model_fresh[channel];
    if (fresh) fresh_passes++;
    ingress_agc_pass_s0 = '{
        valid: 1'b1,
        drain: drain,
        channel: channel_t'(channel),
        sample_count: sample_count_t'(issued_count[channel]),
        loop_hold: 1'b0,
        commit_pending: 1'b0,
        fresh: fresh,
        configuration: configuration,
        sample : drain ? '0 : sample
    };
    if (!drain) begin
      model_sample(channel, configuration, issued_count[channel], fresh, sample);
      issued_count[channel]++;
    end
  endtask

  initial begin
    int remaining[SOURCES];
    int total;
    build_tables();
    errors = 0;
    restarts = 0;
    fresh_passes = 0;
    checked = 0;
    steps_applied = 0;
    coarse_applied = 0;
    cycle = 0;
    ingress_agc_pass_s0 = '0;
    snr_agc_power_p0 = '0;
    ingress_ctx_clear = '0;
    // Start every channel from the clear words of its banks
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_fresh[channel] = 1'b1;
      model_log_gain[channel] = 0;
      model_pending[channel] = 1'b0;
      model_count[channel] = 0;
      model_sum[channel] = 0;
      issued_count[channel] = 0;
      strobe_phase[channel] = 0;
      last_issue[channel] = -100;
      last_gain[channel] = 0;
      model_coarse[channel] = 1'b0;
      pilot_steps[channel] = 0;
      pilot_sections[channel] = 0;
      source_of[channel] = 0;
      dropped_blocks[channel] = 0;
      last_pilot_step[channel] = 0;
      strobe_count[channel] = 0;
    end
    // Three channels without frame lock
    sources[0] = '{
        channel: 3,
        amplitude: 0.1,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 0,
        block_code: 0,
        lock_strobe: -1,
        frame_length: 0,
        step_frame: -1,
        step_db: 0.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[1] = '{
        channel: 7,
        amplitude: 0.3,
        gain_initial: 12345,
        freeze: 1'b1,
        target: 0,
        block_code: 1,
        lock_strobe: -1,
        frame_length: 0,
        step_frame: -1,
        step_db: 0.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[2] = '{
        channel: 12,
        amplitude: 0.5,
        gain_initial: 40000,
        freeze: 1'b0,
        target: 32,
        block_code: 2,
        lock_strobe: -1,
        frame_length: 0,
        step_frame: -1,
        step_db: 0.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };

    // Three locked channels in short frames whose level steps at the first pilot of frame 3
    sources[3] = '{
        channel: 20,
        amplitude: 0.1,
        gain_initial: 24873,
        freeze: 1'b0,
        target: 0,
        block_code: 2,
        lock_strobe: 150,
        frame_length: 260,
        step_frame: 3,
        step_db: 8.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[4] = '{
        channel: 33,
        amplitude: 0.3,
        gain_initial: 6972,
        freeze: 1'b0,
        target: -16,
        block_code: 7,
        lock_strobe: 1300,
        frame_length: 260,
        step_frame: 3,
        step_db: -9.0,
        loss_frame: 5,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[5] = '{
        channel: 50,
        amplitude: 0.2,
        gain_initial: 12436,
        freeze: 1'b1,
        target: 0,
        block_code: 0,
        lock_strobe: 150,
        frame_length: 260,
        step_frame: 3,
        step_db: 8.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };

    // A silent channel at code 5, a target of +6 dB with pilots stepped to +15 dB, and a
    // block code lowered from 6 to 0 in mid-block
    sources[6] = '{
        channel: 41,
        amplitude: 0.0,
        gain_initial: 4096,
        freeze: 1'b0,
        target: 0,
        block_code: 5,
        lock_strobe: -1,
        frame_length: 0,
        step_frame: -1,
        step_db: 0.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[7] = '{
        channel: 60,
        amplitude: 0.1,
        gain_initial: 49737,
        freeze: 1'b0,
        target: 64,
        block_code: 2,
        lock_strobe: 150,
        frame_length: 260,
        step_frame: 3,
        step_db: 9.0,
        loss_frame: -1,
        code_change_strobe: -1,
        changed_code: 0
    };
    sources[8] = '{
        channel: 45,
        amplitude: 0.2,
        gain_initial: 12436,
        freeze: 1'b0,
        target: 0,
        block_code: 6,
        lock_strobe: -1,
        frame_length: 0,
        step_frame: -1,
        step_db: 0.0,
        loss_frame: -1,
        code_change_strobe: 1524,
        changed_code: 0
    };
    for (int s = 0; s < SOURCES; s++) source_of[sources[s].channel] = s;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Keep off the banks while they sweep their rows
    repeat (SWEEP_HOLD_CYCLES) @(negedge clk);

    // Nine channels with random idles and drains
    $display("Gain control on %0d channels, %0d samples each", SOURCES, SAMPLES);
    total = 0;
    for (int s = 0; s < SOURCES; s++) begin
      remaining[s] = SAMPLES;
      total += SAMPLES;
    end
    while (total > 0) begin
      int s;
      bit restart_waits;
      @(negedge clk);
      ingress_agc_pass_s0 = '0;
      ingress_ctx_clear = '0;

      // Restart one channel once it is quiet, in a cycle without a pass, as the ingress does
      restart_waits = restarts == 0 && SAMPLES - remaining[RESTART_SOURCE] == RESTART_SAMPLES;
      if (restart_waits && channel_quiet(sources[RESTART_SOURCE].channel)) begin
        $display("clearing channel %0d after %0d samples", sources[RESTART_SOURCE].channel,
                 RESTART_SAMPLES);
        clear_channel(sources[RESTART_SOURCE].channel);
        continue;
      end

      s = int'($urandom % (SOURCES + 1));
      if (s < SOURCES && remaining[s] > 0 && !(restart_waits && s == RESTART_SOURCE)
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

    // Expect the initial gain taken on the first pass after reset and after the clear
    $display("%0d clear, %0d fresh passes", restarts, fresh_passes);
    if (restarts != 1 || fresh_passes != SOURCES + 1)
      fail(
          $sformatf(
          "%0d clears and %0d fresh passes, expected 1 and %0d", restarts, fresh_passes, SOURCES + 1
          ));

    // Compare the settled gains with the ideal ones
    for (int s = 0; s < SOURCES; s++) begin
      real ideal;
      real settled;
      settled = last_gain[sources[s].channel] / 4096.0;
      if (sources[s].freeze) begin
        ideal = sources[s].gain_initial / 4096.0;
      end else if (sources[s].amplitude == 0.0) begin
        ideal = 2.0 ** (5.0 * 31.0 / 128.0);
      end else begin
        ideal = 2.0 ** (sources[s].target / 64.0) /
            (CORDIC_GAIN * source_amplitude(s, SAMPLES / 2));
      end
      $display(
          "channel %0d: gain %.4f, ideal %.4f, initial %.4f, %0d pilot sections, %0d pilot steps",
          sources[s].channel, settled, ideal, sources[s].gain_initial / 4096.0,
          pilot_sections[sources[s].channel], pilot_steps[sources[s].channel]);
      if (settled < ideal * (1.0 - GAIN_TOLERANCE) || settled > ideal * (1.0 + GAIN_TOLERANCE))
      begin
        fail($sformatf(
             "channel %0d settles at gain %.4f, ideal %.4f", sources[s].channel, settled, ideal));
      end
    end
    $display("%0d passes checked bit for bit, %0d gain steps applied, %0d of them coarse", checked,
             steps_applied, coarse_applied);
    if (checked != SOURCES * SAMPLES || steps_applied < 20) begin
      fail("too few passes or gain steps checked");
    end

    // Expect a pilot step at each level step, and none on the frozen channel
    if (pilot_steps[sources[3].channel] < 1 || pilot_steps[sources[4].channel] < 1
        || coarse_applied < 2)
      fail("a level step was not taken by a pilot step");
    if (pilot_sections[sources[5].channel] < 1 || pilot_steps[sources[5].channel] != 0)
      fail("the frozen channel took no pilot section or wrote a pilot step");

    // Expect long blocks dropped, and pilots above the narrow clamp measured whole
    $display("%0d blocks dropped at lock, %0d at the lowered code, pilot step %0d at +15 dB",
             dropped_blocks[sources[4].channel], dropped_blocks[sources[8].channel],
             last_pilot_step[sources[7].channel]);
    if (dropped_blocks[sources[4].channel] != 1 || dropped_blocks[sources[8].channel] != 1)
      fail("a block over its length was not dropped exactly once");
    if (last_pilot_step[sources[7].channel] > -23 || last_pilot_step[sources[7].channel] < -25)
      fail($sformatf(
           "pilots at +15 dB against a +6 dB target give the step %0d, about -24 expected",
           last_pilot_step[sources[7].channel]
           ));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("gain control test failed");
    end
    $finish;
  end

endmodule
