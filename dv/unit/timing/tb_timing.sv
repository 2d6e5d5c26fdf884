// Timing recovery testbench
module tb_timing;
  import jd_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam real ROLL_OFF = 0.35;
  localparam real CORDIC_GAIN = 1.6468;
  localparam int SPAN = 10;
  localparam int MAX_SYMBOLS = 6000;
  localparam int SOURCES = 16;
  localparam int ACQUISITION_SOURCES = 8;
  localparam int ACQUISITION_SYMBOLS = 6000;
  localparam int DRIFT_SYMBOLS = 5000;
  localparam real DRIFT = 0.002;
  localparam int CHECK_SYMBOLS = 1000;
  localparam real EVM_LIMIT = 0.1;
  localparam int LAG_RANGE = 40;
  localparam int DELAY_CHANNEL = 20;
  localparam int DELAY_SAMPLES = 400;
  localparam int DELAY_PULSE_SAMPLE = 41;
  localparam int ALONE_CHANNEL = 30;
  localparam int ALONE_SAMPLES = 5000;
  localparam int WATCHDOG_CYCLES = 400000;
  // Cycles from a strobe at stage 12 to its hold write, as the frame sync writes it at stage 22
  localparam int HOLD_WRITE_DELAY = 9;

  typedef struct packed {
    logic          strobe;
    logic          drain;
    symbol_count_t symbol_count;
    sample_count_t sample_count;
    signal_t       i;
    signal_t       q;
  } output_t;

  logic               clk;
  logic               rst_n;
  gained_pass_t       agc_timing_pass_s0;
  symbol_pass_t       timing_derotator_pass_s12;
  timing_status_t     timing_regs_status_s12;
  channel_clear_t     ingress_ctx_clear;
  timing_hold_write_t frame_timing_hold;
  timing_hold_write_t hold_writes               [int];
  bit                 hold_pattern              [NUM_CHANNELS];

  // Sources
  real                symbol_i                  [     SOURCES] [MAX_SYMBOLS];
  real                symbol_q                  [     SOURCES] [MAX_SYMBOLS];
  int                 source_channel            [     SOURCES];
  real                source_offset             [     SOURCES];
  real                source_drift              [     SOURCES];
  int                 source_symbols            [     SOURCES];
  int                 source_samples            [     SOURCES];
  int                 source_next               [     SOURCES];
  loop_gain_t         source_alpha              [     SOURCES];
  loop_gain_t         source_beta               [     SOURCES];
  bit                 source_pulse              [     SOURCES];

  // Observations per channel
  output_t            observed                  [NUM_CHANNELS] [          $];
  int                 last_issue                [NUM_CHANNELS];
  sample_count_t      issued_count              [NUM_CHANNELS];
  int                 strobes_seen              [NUM_CHANNELS];
  int                 skips_seen                [NUM_CHANNELS];
  int                 stuffs_seen               [NUM_CHANNELS];

  int                 cycle;
  int                 dump_file;
  int                 errors;
  int                 delay_checks;
  int                 delay_nonzero;

  // Integer reference of the timing chapter, one state per channel
  typedef struct {
    longint phase;
    longint integrator;
    int     count;
    int     history_i[3];
    int     history_q[3];
    int     strobe_i;
    int     strobe_q;
    int     mid_i;
    int     mid_q;
    bit     mid_valid;
    int     queue[ERROR_SLOTS];
    bit     queue_valid[ERROR_SLOTS];
  } reference_t;

  typedef struct {
    bit         drain;
    int         sample_i;
    int         sample_q;
    loop_gain_t alpha;
    loop_gain_t beta;
  } reference_input_t;

  reference_t       reference         [NUM_CHANNELS];
  reference_input_t reference_inputs  [NUM_CHANNELS] [$];
  int               reference_gardner [NUM_CHANNELS] [int];
  int               reference_passes;
  int               reference_strobes;
  int               reference_writes;

  jd_timing u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .agc_timing_pass_s0       (agc_timing_pass_s0),
      .timing_derotator_pass_s12(timing_derotator_pass_s12),
      .timing_regs_status_s12   (timing_regs_status_s12),
      .frame_timing_hold        (frame_timing_hold),
      .ingress_ctx_clear        (ingress_ctx_clear)
  );

  `include "tb_clock_watchdog.svh"

  // Hold of a symbol count in the hold pattern, as bitexact.held_pattern
  function automatic bit held_pattern(input int count);
    return (count / 5) % 3 == 0;
  endfunction

  // Drive the hold writes that fall due, one at most per cycle
  always @(negedge clk) begin
    frame_timing_hold = '0;
    if (hold_writes.exists(cycle)) begin
      frame_timing_hold = hold_writes[cycle];
      hold_writes.delete(cycle);
    end
  end

  // Clamp to the range of a signed integer of the given width
  function automatic longint saturated(input longint value, input int bits);
    longint limit;
    limit = longint'(1) << (bits - 1);
    if (value > limit - 1) return limit - 1;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Multiply by 2^amount, or shift right with the floor for a negative amount
  function automatic longint power_shift(input longint value, input int amount);
    if (amount >= 0) return value <<< amount;
    return value >>> (-amount);
  endfunction

  // Start a channel from the default context
  function automatic void reference_clear(input int channel);
    reference[channel].phase = 0;
    reference[channel].integrator = 0;
    reference[channel].count = 0;
    for (int k = 0; k < 3; k++) begin
      reference[channel].history_i[k] = 0;
      reference[channel].history_q[k] = 0;
    end
    reference[channel].strobe_i = 0;
    reference[channel].strobe_q = 0;
    reference[channel].mid_i = 0;
    reference[channel].mid_q = 0;
    reference[channel].mid_valid = 1'b0;
    for (int k = 0; k < ERROR_SLOTS; k++) begin
      reference[channel].queue[k] = 0;
      reference[channel].queue_valid[k] = 1'b0;
    end
    reference_gardner[channel].delete();
  endfunction

  // Round a Q4.12 sample to a history sample
  function automatic int history_sample(input int sample);
    return int'(saturated((longint'(sample) + 16) >>> 5, 9));
  endfunction

  // Round an interpolant to a Gardner word
  function automatic int gardner_word(input int interpolant);
    return int'(saturated((longint'(interpolant) + 64) >>> 7, 7));
  endfunction

  // Cubic interpolant of four history samples, each taken as 2X
  function automatic int interpolant(input int x_minus, input int x_zero, input int x_one,
                                     input int x_two, input int fraction);
    longint xm;
    longint x0;
    longint x1;
    longint x2;
    longint v1;
    longint v2;
    longint v3;
    longint b;
    longint c;
    longint z;
    xm = 2 * longint'(x_minus);
    x0 = 2 * longint'(x_zero);
    x1 = 2 * longint'(x_one);
    x2 = 2 * longint'(x_two);
    v1 = (-46 * xm - 32 * x0 + 97 * x1 - 24 * x2 + 8) >>> 4;
    v2 = (68 * xm - 127 * x0 + 63 * x1 + x2 + 8) >>> 4;
    v3 = (-22 * xm + 63 * x0 - 64 * x1 + 23 * x2 + 8) >>> 4;
    b  = 2 * v2 + ((v3 * fraction) >>> 14);
    c  = 2 * v1 + ((b * fraction) >>> 15);
    z  = (c * fraction) >>> 12;
    return int'(saturated(16 * x0 + ((z * 21845 + 65536) >>> 17), 16));
  endfunction

  // Run one sample pass of a channel through the reference
  function automatic void reference_pass(input int channel, input reference_input_t pass,
                                         output bit strobe, output int count, output int symbol_i,
                                         output int symbol_q);
    longint step;
    longint advanced;
    longint remainder;
    longint distance;
    bit first;
    bit second;
    bit first_is_strobe;
    bit mid;
    int fraction;
    int arriving_i;
    int arriving_q;
    int value_i;
    int value_q;
    int word_i;
    int word_q;
    reference_t state;
    state = reference[channel];
    arriving_i = history_sample(pass.sample_i);
    arriving_q = history_sample(pass.sample_q);

    // Advance the phase and find the instants
    step = (longint'(1) << 31) + 16 * state.integrator;
    advanced = (state.phase + step) & 64'hFFFF_FFFF;
    remainder = state.phase & 64'h7FFF_FFFF;
    distance = ((longint'(1) << 31) - remainder) & 64'h7FFF_FFFF;
    first = distance < step;
    second = distance + (longint'(1) << 31) < step;
    first_is_strobe = !(((state.phase + distance) >> 31) & 1);
    strobe = (first && first_is_strobe) || second;
    mid = first && !first_is_strobe && !second;
    fraction = (second && !first_is_strobe) ? 32767 : int'(distance >> 16);
    count = state.count;
    symbol_i = 0;
    symbol_q = 0;

    // Interpolate at the instant
    if (strobe || mid) begin
      value_i = interpolant(state.history_i[2], state.history_i[1], state.history_i[0], arriving_i,
                            fraction);
      value_q = interpolant(state.history_q[2], state.history_q[1], state.history_q[0], arriving_q,
                            fraction);
      word_i = gardner_word(value_i);
      word_q = gardner_word(value_q);
    end
    if (mid) begin
      state.mid_i = word_i;
      state.mid_q = word_q;
      state.mid_valid = 1'b1;
    end

    // Update the loop from the error of symbol n - 4 and measure symbol n
    if (strobe) begin
      int slot;
      longint old_error;
      longint kick;
      longint stepped;
      longint gardner;
      slot = state.count % ERROR_SLOTS;
      old_error = state.queue_valid[slot] ? state.queue[slot] : 0;
      if (state.count >= ERROR_SLOTS && reference_gardner[channel].exists(
              (state.count - ERROR_SLOTS) % (1 << SYMBOL_COUNT_WIDTH)
          )) begin
        fail($sformatf(
             "channel %0d symbol %0d updates before the error of symbol %0d is written",
             channel,
             state.count,
             state.count - ERROR_SLOTS
             ));
      end
      kick = longint'(int'(power_shift(longint'(pass.alpha.mantissa) * old_error,
                                       28 - int'(pass.alpha.exponent))));
      stepped = advanced + kick;
      if (stepped < 1) stepped = 1;
      if (stepped > 64'hFFFF_FFFF) stepped = 64'hFFFF_FFFF;
      advanced = stepped;
      state.integrator = saturated(
          state.integrator + power_shift(
              longint'(pass.beta.mantissa) * old_error, 24 - int'(pass.beta.exponent)
          ),
          TIMING_INTEGRATOR_WIDTH
      );
      gardner = 0;
      if (state.mid_valid) begin
        gardner = longint'(state.mid_i) * (word_i - state.strobe_i)
            + longint'(state.mid_q) * (word_q - state.strobe_q);
        gardner = saturated((gardner + 32) >>> 6, TIMING_ERROR_WIDTH);
      end
      reference_gardner[channel][state.count] = int'(gardner);
      state.strobe_i = word_i;
      state.strobe_q = word_q;
      state.mid_valid = 1'b0;
      state.count = (state.count + 1) % (1 << SYMBOL_COUNT_WIDTH);
      symbol_i = value_i;
      symbol_q = value_q;
    end

    // Write back the phase and the history
    state.phase = advanced;
    state.history_i[2] = state.history_i[1];
    state.history_i[1] = state.history_i[0];
    state.history_i[0] = arriving_i;
    state.history_q[2] = state.history_q[1];
    state.history_q[1] = state.history_q[0];
    state.history_q[0] = arriving_q;
    reference[channel] = state;
  endfunction

  // Raised-cosine pulse
  function automatic real raised_cosine(input real t);
    real denominator;
    if (t < 1.0e-9 && t > -1.0e-9) begin
      return 1.0;
    end
    denominator = 1.0 - (2.0 * ROLL_OFF * t) ** 2;
    if (denominator < 1.0e-9 && denominator > -1.0e-9) begin
      return PI / 4.0 * $sin(PI / (2.0 * ROLL_OFF)) / (PI / (2.0 * ROLL_OFF));
    end
    return $sin(PI * t) / (PI * t) * $cos(PI * ROLL_OFF * t) / denominator;
  endfunction

  // Quantize to Q4.12
  function automatic signal_t quantized(input real value);
    real scaled;
    scaled = value * 4096.0;
    scaled = (scaled >= 0.0) ? scaled + 0.5 : scaled - 0.5;
    if (scaled > 32767.0) return 16'sd32767;
    if (scaled < -32768.0) return -16'sd32768;
    return signal_t'($rtoi(scaled));
  endfunction

  // Sample k of a source, scaled so the derotated symbols have unit energy
  function automatic complex_t source_sample(input int source, input int k);
    real t;
    real sum_i;
    real sum_q;
    real pulse;
    int  first;
    int  last;
    if (source_pulse[source]) begin
      return (k == DELAY_PULSE_SAMPLE || k == DELAY_PULSE_SAMPLE + 1) ? complex_t
'{i: 16'sd2000, q: 16'sd0}
      : '0;
    end
    t = k * 0.5 * (1.0 + source_drift[source]) + source_offset[source];
    first = $rtoi(t) - SPAN;
    last = $rtoi(t) + SPAN;
    sum_i = 0.0;
    sum_q = 0.0;
    for (int n = first; n <= last; n++) begin
      if (n >= 0 && n < source_symbols[source]) begin
        pulse = raised_cosine(t - n);
        sum_i += symbol_i[source][n] * pulse;
        sum_q += symbol_q[source][n] * pulse;
      end
    end
    return '{i: quantized(sum_i / CORDIC_GAIN), q: quantized(sum_q / CORDIC_GAIN)};
  endfunction

  // Set up one source of random QPSK symbols
  task automatic make_source(input int source, input int channel, input real offset,
                             input real drift, input int symbols, input int samples,
                             input loop_gain_t alpha, input loop_gain_t beta);
    source_channel[source] = channel;
    source_offset[source] = offset;
    source_drift[source] = drift;
    source_symbols[source] = symbols;
    source_samples[source] = samples;
    source_next[source] = 0;
    source_alpha[source] = alpha;
    source_beta[source] = beta;
    source_pulse[source] = 1'b0;
    for (int n = 0; n < symbols; n++) begin
      logic [31:0] bits;
      bits = $urandom;
      symbol_i[source][n] = bits[16] ? 0.70710678 : -0.70710678;
      symbol_q[source][n] = bits[24] ? 0.70710678 : -0.70710678;
    end
  endtask

  // Drive one pass in the coming cycle
  task automatic drive(input int channel, input logic drain, input complex_t sample,
                       input loop_gain_t alpha, input loop_gain_t beta);
    chan_config_t configuration;
    configuration = CONFIG_RESET;
    configuration.timing_alpha = alpha;
    configuration.timing_beta = beta;
    if (cycle - last_issue[channel] < int'(MIN_SPACING)) begin
      fail($sformatf("testbench broke the spacing on channel %0d", channel));
    end
    last_issue[channel] = cycle;
    agc_timing_pass_s0 = '{
        valid: 1'b1,
        drain: drain,
        channel: channel_t'(channel),
        sample_count: issued_count[channel],
        loop_hold: 1'b0,
        commit_pending: 1'b0,
        configuration: gained_config(configuration),
        sample : drain ? '0 : sample
    };
    if (dump_file != 0) begin
      signal_t dump_i;
      signal_t dump_q;
      dump_i = agc_timing_pass_s0.sample.i;
      dump_q = agc_timing_pass_s0.sample.q;
      $fdisplay(dump_file, "I %0d %0d %0d %0d %0d %0d %0d %0d %0d", channel, drain, dump_i, dump_q,
                alpha.mantissa, alpha.exponent, beta.mantissa, beta.exponent,
                hold_pattern[channel]);
    end
    reference_inputs[channel].push_back(
        '{drain: drain, sample_i: int'(agc_timing_pass_s0.sample.i),
        sample_q: int'(agc_timing_pass_s0.sample.q), alpha: alpha, beta: beta});
    if (!drain) begin
      issued_count[channel] = issued_count[channel] + 1'b1;
    end
  endtask

  // Run sources round robin, with optional idle cycles and drain passes
  task automatic run_sources(input int first, input int count, input int idle_percent,
                             input int drain_percent);
    int pointer;
    int remaining;
    bit issued;
    pointer   = 0;
    remaining = 0;
    for (int s = first; s < first + count; s++) begin
      remaining += source_samples[s];
    end
    while (remaining > 0) begin
      @(negedge clk);
      agc_timing_pass_s0 = '0;
      issued = 1'b0;
      if (int'($urandom % 100) >= idle_percent) begin
        for (int step = 0; step < count && !issued; step++) begin
          int s;
          s = first + (pointer + step) % count;
          if (source_next[s] < source_samples[s]
              && cycle - last_issue[source_channel[s]] >= int'(MIN_SPACING)) begin
            if (int'($urandom % 100) < drain_percent) begin
              drive(source_channel[s], 1'b1, '0, source_alpha[s], source_beta[s]);
            end else begin
              drive(source_channel[s], 1'b0, source_sample(s, source_next[s]), source_alpha[s],
                    source_beta[s]);
              source_next[s]++;
              remaining--;
            end
            pointer = (pointer + step + 1) % count;
            issued  = 1'b1;
          end
        end
      end
    end
    @(negedge clk);
    agc_timing_pass_s0 = '0;
    repeat (40) @(negedge clk);
  endtask

  // Clear a channel and its observations
  task automatic clear_channel(input int channel);
    @(negedge clk);
    ingress_ctx_clear = '{valid: 1'b1, channel: channel_t'(channel)};
    @(negedge clk);
    ingress_ctx_clear = '0;
    observed[channel].delete();
    reference_clear(channel);
    if (dump_file != 0) begin
      $fdisplay(dump_file, "C %0d", channel);
    end
    issued_count[channel] = '0;
    strobes_seen[channel] = 0;
    skips_seen[channel]   = 0;
    stuffs_seen[channel]  = 0;
  endtask

  // Record every output pass and check the symbol count
  always @(posedge clk) begin
    if (rst_n && timing_derotator_pass_s12.valid) begin
      output_t entry;
      int channel;
      channel = int'(timing_derotator_pass_s12.channel);
      entry.strobe = timing_derotator_pass_s12.strobe;
      entry.drain = timing_derotator_pass_s12.drain;
      entry.symbol_count = timing_derotator_pass_s12.symbol_count;
      entry.sample_count = timing_derotator_pass_s12.sample_count;
      entry.i = timing_derotator_pass_s12.symbol.i;
      entry.q = timing_derotator_pass_s12.symbol.q;

      // Compare the pass with the reference
      if (reference_inputs[channel].size() == 0) begin
        fail($sformatf("channel %0d output without an input pass", channel));
      end else begin
        reference_input_t pass;
        bit expected_strobe;
        int expected_count;
        int expected_i;
        int expected_q;
        pass = reference_inputs[channel].pop_front();
        expected_strobe = 1'b0;
        expected_count = 0;
        expected_i = 0;
        expected_q = 0;
        if (!pass.drain) begin
          reference_pass(channel, pass, expected_strobe, expected_count, expected_i, expected_q);
        end
        if (entry.drain != pass.drain || entry.strobe != expected_strobe
            || int'(entry.symbol_count) != expected_count || int'(entry.i) != expected_i
            || int'(entry.q) != expected_q) begin
          fail($sformatf(
               "channel %0d: drain %0b strobe %0b count %0d symbol (%0d, %0d), reference %0b %0b %0d (%0d, %0d)",
               channel,
               entry.drain,
               entry.strobe,
               entry.symbol_count,
               entry.i,
               entry.q,
               pass.drain,
               expected_strobe,
               expected_count,
               expected_i,
               expected_q
               ));
        end
        reference_passes++;
        if (expected_strobe) reference_strobes++;
      end
      if (entry.strobe) begin
        if (entry.symbol_count != symbol_count_t'(strobes_seen[channel])) begin
          fail($sformatf(
               "channel %0d strobe %0d carries symbol count %0d",
               channel,
               strobes_seen[channel],
               entry.symbol_count
               ));
        end
        strobes_seen[channel]++;

        // Write the hold of the symbol two ahead, as a frame pass would. The pattern follows the
        // testbench's own symbol number, which does not wrap with the design's count.
        if (hold_pattern[channel]) begin
          hold_writes[cycle+HOLD_WRITE_DELAY] = '{
              valid: 1'b1,
              channel: channel_t'(channel),
              parity: entry.symbol_count[0],
              hold: held_pattern((strobes_seen[channel] + 1) % 256)
          };
        end
      end
      observed[channel].push_back(entry);
      if (dump_file != 0) begin
        signal_t dump_i;
        signal_t dump_q;
        dump_i = entry.i;
        dump_q = entry.q;
        $fdisplay(dump_file, "O %0d %0d %0d %0d %0d %0d", channel, entry.drain, entry.strobe,
                  entry.symbol_count, dump_i, dump_q);
      end
    end
  end

  // Count skips and stuffs through a probe on the NCO
  always @(posedge clk) begin
    if (rst_n && u_dut.u_nco.active_s2) begin
      if (!u_dut.u_nco.first_s2) skips_seen[u_dut.u_nco.channel_s2]++;
      if (u_dut.u_nco.second_s2) stuffs_seen[u_dut.u_nco.channel_s2]++;
    end
  end

  // Check the loop delay through probes on the error queue and the NCO bank. The symbols are
  // numbered by the testbench, because the design's count wraps within the run.
  timing_error_t                               delay_errors              [256];
  bit                                          delay_written             [256];
  bit                                          delay_have_previous;
  logic          [                       31:0] delay_phase_previous;
  logic signed   [TIMING_INTEGRATOR_WIDTH-1:0] delay_integrator_previous;
  symbol_count_t                               delay_count_previous;
  int                                          delay_symbol;
  int                                          delay_write_symbol;

  always @(posedge clk) begin
    if (rst_n && u_dut.queue_write_s15 && u_dut.queue_write_channel_s15 == channel_t'(DELAY_CHANNEL)) begin
      if (u_dut.queue_write_count_s15 != symbol_count_t'(delay_write_symbol)) begin
        fail($sformatf(
             "error write of symbol %0d carries count %0d",
             delay_write_symbol,
             u_dut.queue_write_count_s15
             ));
      end
      delay_errors[delay_write_symbol]  = u_dut.queue_write_error_s15;
      delay_written[delay_write_symbol] = 1'b1;
      delay_write_symbol++;
      if (u_dut.queue_write_error_s15 != '0) delay_nonzero++;
    end
    if (rst_n && u_dut.nco_bank_write_s5 && u_dut.nco_bank_write_channel_s5 == channel_t'(DELAY_CHANNEL)) begin
      timing_nco_ctx_t written;
      logic [31:0] expected_phase;
      logic signed [TIMING_INTEGRATOR_WIDTH-1:0] expected_integrator;
      longint applied;
      written = u_dut.nco_bank_write_data_s5;
      if (!delay_have_previous) begin
        delay_phase_previous = '0;
        delay_integrator_previous = '0;
        delay_count_previous = '0;
      end
      expected_phase = delay_phase_previous + 32'h8000_0000
          + 32'(longint'(delay_integrator_previous) * 16);
      expected_integrator = delay_integrator_previous;
      if (written.symbol_count != delay_count_previous) begin
        int source_symbol;
        source_symbol = delay_symbol - ERROR_SLOTS;
        applied = 0;
        if (delay_symbol >= ERROR_SLOTS) begin
          if (!delay_written[source_symbol]) begin
            fail($sformatf(
                 "symbol %0d updates before the error of symbol %0d was written",
                 delay_symbol,
                 source_symbol
                 ));
          end
          applied = longint'(delay_errors[source_symbol]);
          delay_written[source_symbol] = 1'b0;
        end
        // Apply the default gains (alpha 2^-7, beta 2^-16) and hold the phase past the boundary
        begin
          longint stepped;
          stepped = longint'(expected_phase) + applied * (longint'(1) << 21);
          if (stepped < 1) stepped = 1;
          if (stepped > 64'hFFFF_FFFF) stepped = 64'hFFFF_FFFF;
          expected_phase = 32'(stepped);
        end
        expected_integrator = expected_integrator + TIMING_INTEGRATOR_WIDTH'(applied * 256);
        delay_checks++;
      end
      if (written.nco != expected_phase || written.integrator != expected_integrator) begin
        fail($sformatf(
             "loop update at symbol %0d: phase %h integrator %0d, expected %h %0d",
             delay_symbol,
             written.nco,
             written.integrator,
             expected_phase,
             expected_integrator
             ));
      end
      if (written.symbol_count != delay_count_previous) delay_symbol++;
      delay_phase_previous = written.nco;
      delay_integrator_previous = written.integrator;
      delay_count_previous = written.symbol_count;
      delay_have_previous = 1'b1;
    end
  end

  // Check every error queue write against the hold pair that the writes and clears leave
  bit hold_expected[NUM_CHANNELS][2];
  int hold_checks;
  int held_checks;
  int held_channel_zero;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (hold_expected[channel, parity]) hold_expected[channel][parity] = 1'b0;
    end else begin
      if (u_dut.queue_write_s15) begin
        int channel;
        bit held;
        channel = int'(u_dut.queue_write_channel_s15);
        held = hold_expected[channel][u_dut.queue_write_count_s15[0]];
        hold_checks++;
        if (held) begin
          held_checks++;
          if (channel == 0) held_channel_zero++;
          if (u_dut.queue_write_error_s15 != '0) begin
            fail($sformatf(
                 "channel %0d symbol %0d is held but writes error %0d",
                 channel,
                 u_dut.queue_write_count_s15,
                 u_dut.queue_write_error_s15
                 ));
          end
        end

        // Check the written error against the reference and queue the reference's own
        begin
          int count;
          int expected;
          count = int'(u_dut.queue_write_count_s15);
          if (!reference_gardner[channel].exists(count)) begin
            fail($sformatf(
                 "channel %0d writes the error of symbol %0d, which the reference has not measured",
                 channel,
                 count
                 ));
          end else begin
            expected = held ? 0 : reference_gardner[channel][count];
            reference_gardner[channel].delete(count);
            if (int'(u_dut.queue_write_error_s15) != expected) begin
              fail($sformatf(
                   "channel %0d symbol %0d writes error %0d, the reference gives %0d",
                   channel,
                   count,
                   u_dut.queue_write_error_s15,
                   expected
                   ));
            end
            reference[channel].queue[count%ERROR_SLOTS] = expected;
            reference[channel].queue_valid[count%ERROR_SLOTS] = 1'b1;
            reference_writes++;
          end
        end
      end

      // Apply the write, then the clear, which wins on the same channel
      if (frame_timing_hold.valid) begin
        hold_expected[int'(frame_timing_hold.channel)][frame_timing_hold.parity] =
            frame_timing_hold.hold;
      end
      if (ingress_ctx_clear.valid) begin
        hold_expected[int'(ingress_ctx_clear.channel)][0] = 1'b0;
        hold_expected[int'(ingress_ctx_clear.channel)][1] = 1'b0;
      end
    end
  end

  // Match decisions against the sent symbols and measure the error vector
  task automatic check_lock(input int source, input int channel, input string name);
    int strobes[$];
    int first;
    int best_lag;
    int best_hits;
    real evm;
    for (int index = 0; index < observed[channel].size(); index++) begin
      if (observed[channel][index].strobe) strobes.push_back(index);
    end
    if (strobes.size() < CHECK_SYMBOLS + LAG_RANGE) begin
      fail($sformatf("%s: only %0d strobes", name, strobes.size()));
      return;
    end
    first = strobes.size() - CHECK_SYMBOLS;
    best_lag = 0;
    best_hits = -1;
    for (int lag = -LAG_RANGE; lag <= LAG_RANGE; lag++) begin
      int hits;
      hits = 0;
      for (int n = first; n < strobes.size(); n++) begin
        int sent;
        output_t entry;
        entry = observed[channel][strobes[n]];
        sent  = n + lag;
        if (sent >= 0 && sent < source_symbols[source]
            && ((entry.i >= 0) == (symbol_i[source][sent] > 0.0))
            && ((entry.q >= 0) == (symbol_q[source][sent] > 0.0))) begin
          hits++;
        end
      end
      if (hits > best_hits) begin
        best_hits = hits;
        best_lag  = lag;
      end
    end
    evm = 0.0;
    for (int n = first; n < strobes.size(); n++) begin
      output_t entry;
      int sent;
      real error_i;
      real error_q;
      entry = observed[channel][strobes[n]];
      sent = n + best_lag;
      error_i = entry.i / 4096.0 * CORDIC_GAIN - symbol_i[source][sent];
      error_q = entry.q / 4096.0 * CORDIC_GAIN - symbol_q[source][sent];
      evm += error_i ** 2 + error_q ** 2;
    end
    evm = $sqrt(evm / CHECK_SYMBOLS);
    $display("%s: %0d strobes, lag %0d, %0d of %0d decisions right, EVM %.4f", name,
             strobes.size(), best_lag, best_hits, CHECK_SYMBOLS, evm);
    if (best_hits != CHECK_SYMBOLS) begin
      fail($sformatf("%s: %0d decision errors", name, CHECK_SYMBOLS - best_hits));
    end
    if (evm > EVM_LIMIT) begin
      fail($sformatf("%s: EVM %.4f above %.2f", name, evm, EVM_LIMIT));
    end
  endtask

  // Compare the strobe count over the last samples with the drift
  task automatic check_drift(input int source, input int channel, input string name);
    int  passes;
    int  window;
    int  strobes;
    real expected;
    passes  = observed[channel].size();
    window  = passes / 2;
    strobes = 0;
    for (int index = passes - window; index < passes; index++) begin
      if (observed[channel][index].strobe) strobes++;
    end
    expected = window * 0.5 * (1.0 + source_drift[source]);
    $display("%s: %0d strobes in the last %0d samples, %.1f expected, %0d skips, %0d stuffs", name,
             strobes, window, expected, skips_seen[channel], stuffs_seen[channel]);
    if (strobes < expected - 1.0 || strobes > expected + 1.0) begin
      fail($sformatf("%s: %0d strobes, expected %.1f within one", name, strobes, expected));
    end
    if (source_drift[source] > 0.0 && stuffs_seen[channel] == 0) begin
      fail($sformatf("%s: a slow sample rate must stuff", name));
    end
    if (source_drift[source] < 0.0 && skips_seen[channel] == 0) begin
      fail($sformatf("%s: a fast sample rate must skip", name));
    end
  endtask

  initial begin
    loop_gain_t fast_alpha;
    loop_gain_t fast_beta;
    output_t alone[$];
    output_t shared[$];
    int compared;

    errors = 0;
    cycle = 0;
    hold_checks = 0;
    held_checks = 0;
    held_channel_zero = 0;
    dump_file = 0;
    begin
      string dump_name;
      if ($value$plusargs("dump=%s", dump_name)) begin
        dump_file = $fopen(dump_name, "w");
        $display("Writing the passes to %s", dump_name);
      end
    end
    delay_checks = 0;
    delay_nonzero = 0;
    delay_have_previous = 1'b0;
    delay_symbol = 0;
    delay_write_symbol = 0;
    reference_passes = 0;
    reference_strobes = 0;
    reference_writes = 0;
    agc_timing_pass_s0 = '0;
    ingress_ctx_clear = '0;
    frame_timing_hold = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      hold_pattern[channel] = 1'b0;
      last_issue[channel]   = -100;
      issued_count[channel] = '0;
      strobes_seen[channel] = 0;
      skips_seen[channel]   = 0;
      stuffs_seen[channel]  = 0;
      reference_clear(channel);
    end
    for (int n = 0; n < 256; n++) begin
      delay_written[n] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Acquisition from eight offsets, and drift both ways. Channel 0 takes the hold pattern, so
    // that a hold pair written or cleared at the idle value of the clear port is seen.
    hold_pattern[0] = 1'b1;
    $display("Acquisition from %0d offsets and drift of +-%.4f, channel 0 with the hold pattern",
             ACQUISITION_SOURCES, DRIFT);
    fast_alpha = '{mantissa: 3'd1, exponent: 5'd6};
    fast_beta  = '{mantissa: 3'd1, exponent: 5'd14};
    for (int s = 0; s < ACQUISITION_SOURCES; s++) begin
      make_source(s, s, s / 8.0, 0.0, ACQUISITION_SYMBOLS, 2 * ACQUISITION_SYMBOLS,
                  CONFIG_RESET.timing_alpha, CONFIG_RESET.timing_beta);
    end
    make_source(8, 8, 0.3, DRIFT, DRIFT_SYMBOLS, 2 * DRIFT_SYMBOLS - 40, fast_alpha, fast_beta);
    make_source(9, 9, 0.3, -DRIFT, DRIFT_SYMBOLS, 2 * DRIFT_SYMBOLS - 40, fast_alpha, fast_beta);
    run_sources(0, 10, 0, 0);
    for (int s = 0; s < ACQUISITION_SOURCES; s++) begin
      check_lock(s, s, $sformatf("offset %.3f", s / 8.0));
    end
    check_lock(8, 8, "drift +");
    check_lock(9, 9, "drift -");
    check_drift(8, 8, "drift +");
    check_drift(9, 9, "drift -");

    // Loop delay from a single pulse at full rate
    $display("Loop delay on channel %0d", DELAY_CHANNEL);
    make_source(10, DELAY_CHANNEL, 0.0, 0.0, 1, DELAY_SAMPLES, CONFIG_RESET.timing_alpha,
                CONFIG_RESET.timing_beta);
    source_pulse[10] = 1'b1;
    run_sources(10, 1, 0, 0);
    $display("loop delay: %0d loop updates checked, %0d nonzero errors", delay_checks,
             delay_nonzero);
    if (delay_nonzero == 0 || delay_checks < 100) begin
      fail("the pulse produced no timing error to follow");
    end

    // One channel at full rate, alone and then among others, all with the hold pattern so that
    // the pair must stay per channel and be cleared with the channel
    for (int channel = ALONE_CHANNEL; channel <= ALONE_CHANNEL + 3; channel++) begin
      hold_pattern[channel] = 1'b1;
    end
    $display("Channel %0d at full rate alone, with the hold pattern", ALONE_CHANNEL);
    make_source(11, ALONE_CHANNEL, 0.3, 0.0, ALONE_SAMPLES / 2 + 20, ALONE_SAMPLES,
                CONFIG_RESET.timing_alpha, CONFIG_RESET.timing_beta);
    run_sources(11, 1, 0, 0);
    foreach (observed[ALONE_CHANNEL][index]) begin
      if (!observed[ALONE_CHANNEL][index].drain) alone.push_back(observed[ALONE_CHANNEL][index]);
    end
    for (int channel = ALONE_CHANNEL; channel <= ALONE_CHANNEL + 3; channel++) begin
      clear_channel(channel);
    end
    $display("Channel %0d at full rate among three others with idles and drains", ALONE_CHANNEL);
    source_next[11] = 0;
    for (int s = 12; s < 15; s++) begin
      make_source(s, ALONE_CHANNEL + s - 11, 0.1 * s, 0.001 * (s - 13), ALONE_SAMPLES / 2 + 20,
                  ALONE_SAMPLES, CONFIG_RESET.timing_alpha, CONFIG_RESET.timing_beta);
    end
    run_sources(11, 4, 10, 5);
    foreach (observed[ALONE_CHANNEL][index]) begin
      if (!observed[ALONE_CHANNEL][index].drain) shared.push_back(observed[ALONE_CHANNEL][index]);
    end
    compared = 0;
    if (alone.size() != shared.size()) begin
      fail($sformatf("alone %0d passes, shared %0d", alone.size(), shared.size()));
    end
    for (int index = 0; index < alone.size() && index < shared.size(); index++) begin
      if (alone[index] != shared[index]) begin
        fail($sformatf("pass %0d differs between the alone and the shared run", index));
      end
      compared++;
    end
    $display("isolation: %0d passes compared bit for bit", compared);
    check_lock(11, ALONE_CHANNEL, "shared run");

    // Report the reference checks
    $display("reference: %0d passes, %0d strobes and %0d error writes checked", reference_passes,
             reference_strobes, reference_writes);
    if (reference_strobes == 0 || reference_writes == 0) begin
      fail("the reference checked no strobe or no error write");
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (reference_inputs[channel].size() != 0) begin
        fail($sformatf(
             "channel %0d: %0d passes never left", channel, reference_inputs[channel].size()));
      end
    end

    // Report the hold checks, which need held symbols on channel 0 and elsewhere
    $display("hold pair: %0d error writes checked, %0d of them held, %0d on channel 0",
             hold_checks, held_checks, held_channel_zero);
    if (held_channel_zero == 0 || held_checks == held_channel_zero) begin
      fail("the hold pattern held no symbol on channel 0 or on the isolation channels");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("timing recovery test failed");
    end
    if (dump_file != 0) begin
      $fclose(dump_file);
    end
    $finish;
  end

endmodule
