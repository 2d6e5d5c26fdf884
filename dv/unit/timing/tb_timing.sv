// Timing recovery testbench
module tb_timing;
  import jd_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam real ROLL_OFF = 0.35;
  localparam real CORDIC_GAIN = 1.6468;
  localparam int SPAN = 10;
  localparam int MAX_SYMBOLS = 6000;
  localparam int SOURCES = 48;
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
  localparam int LEVEL_FIRST_CHANNEL = 40;
  localparam int LEVEL_WORD_COPIES = 2;
  localparam int LEVEL_SYMBOLS = 6000;
  localparam int LEVEL_FIRST_SOURCE = 16;
  localparam int TARGET_FIRST_SOURCE = 27;
  localparam int TARGET_FIRST_CHANNEL = 52;
  localparam int HIGH_FIRST_SOURCE = 37;
  localparam int HIGH_FIRST_CHANNEL = 10;
  localparam int WATCHDOG_CYCLES = 600000;
  // Power targets on either side of each step of the Gardner word shift
  localparam int LEVEL_TARGET_COUNT = 10;
  localparam int LEVEL_TARGETS[LEVEL_TARGET_COUNT] = '{
      -40,
      -41,
      -104,
      -105,
      -128,
      23,
      24,
      87,
      88,
      127
  };
  // Targets at both ends of history levels 1 and 2, for 8PSK and 64-QAM at the power of the target
  localparam int HIGH_TARGET_COUNT = 4;
  localparam int HIGH_TARGETS[HIGH_TARGET_COUNT] = '{24, 87, 88, 127};
  localparam int HIGH_ORDERS[2] = '{8, 64};
  // History words outside the 9-bit range, so that every level saturates
  localparam int OUTSIDE_WORD_COUNT = 6;
  localparam int OUTSIDE_WORDS[OUTSIDE_WORD_COUNT] = '{-384, -320, -257, 256, 320, 383};
  // Cycles from a strobe at stage 12 to its hold write, as the frame sync writes it at stage 22
  localparam int HOLD_WRITE_DELAY = 9;
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS + 4;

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
  int                 source_target             [     SOURCES];
  real                source_scale              [     SOURCES];
  bit                 source_cycle              [     SOURCES];
  int                 source_order              [     SOURCES];
  int                 source_words_i            [     SOURCES] [          $];
  int                 source_words_q            [     SOURCES] [          $];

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
    int         target;
  } reference_input_t;

  // Gardner bank write that a pass leaves a cycle after it
  typedef struct {
    int channel;
    int strobe_i;
    int strobe_q;
    int mid_i;
    int mid_q;
    bit mid_valid;
  } word_write_t;

  reference_t       reference         [NUM_CHANNELS];
  reference_input_t reference_inputs  [NUM_CHANNELS] [       $];
  int               reference_gardner [NUM_CHANNELS] [int];
  int               reference_passes;
  int               reference_strobes;
  int               reference_writes;
  word_write_t      word_writes_due   [int];
  int               word_write_checks;

  // Ties and saturations of the Gardner words, by shift, in the unit and in the rounding part
  int               timing_ties       [          10];
  int               timing_saturated  [          10];
  int               rounding_ties     [          10];
  int               rounding_high     [          10];
  int               rounding_low      [          10];

  // History words formed in the unit by level, and the saturated samples of each channel
  bit               history_reached   [           3] [-256:255];
  int               history_saturated [           3];
  int               channel_saturated [NUM_CHANNELS];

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

  // History level from the power target's level in half octaves
  function automatic int history_level(input int target);
    int level;
    int step;
    level = (target + 8) >>> 4;
    step  = (level + 2) >>> 2;
    return step < 0 ? 0 : step;
  endfunction

  // Level by the target ranges of the history level, to cross-check the rule above
  function automatic int history_level_by_range(input int target);
    if (target <= 23) return 0;
    if (target <= 87) return 1;
    return 2;
  endfunction

  // Round a Q4.12 sample to a history sample before saturation
  function automatic longint history_unclamped(input int sample, input int level);
    return (longint'(sample) + (longint'(1) << (4 + level))) >>> (5 + level);
  endfunction

  // Round a Q4.12 sample to a history sample at its level, and count what it reaches
  function automatic int history_sample(input int channel, input int sample, input int level);
    longint unclamped;
    int word;
    unclamped = history_unclamped(sample, level);
    word = int'(saturated(unclamped, 9));
    history_reached[level][word] = 1'b1;
    if (unclamped != longint'(word)) begin
      history_saturated[level]++;
      channel_saturated[channel]++;
    end
    return word;
  endfunction

  // Shift of the Gardner words, from the power target's level in half octaves
  function automatic int gardner_shift(input int target);
    int level;
    level = (target + 8) >>> 4;
    return 7 + ((level + 2) >>> 2);
  endfunction

  // Shift by the target ranges of step 4, to cross-check the rule above
  function automatic int gardner_shift_by_range(input int target);
    if (target <= -105) return 5;
    if (target <= -41) return 6;
    if (target <= 23) return 7;
    if (target <= 87) return 8;
    return 9;
  endfunction

  // Round an interpolant before saturation
  function automatic longint gardner_unclamped(input int interpolant, input int target);
    int shift;
    shift = gardner_shift(target);
    return (longint'(interpolant) + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Round an interpolant to a Gardner word
  function automatic int gardner_word(input int interpolant, input int target);
    return int'(saturated(gardner_unclamped(interpolant, target), 7));
  endfunction

  // Tell whether an interpolant lies halfway between two words
  function automatic bit gardner_tie(input int interpolant, input int target);
    int shift;
    shift = gardner_shift(target);
    return (interpolant & ((1 << shift) - 1)) == (1 << (shift - 1));
  endfunction

  // Count the ties and saturations of the words formed in the unit
  function automatic void count_timing_word(input int interpolant, input int target);
    longint unclamped;
    unclamped = gardner_unclamped(interpolant, target);
    if (gardner_tie(interpolant, target)) timing_ties[gardner_shift(target)]++;
    if (unclamped > 63 || unclamped < -64) timing_saturated[gardner_shift(target)]++;
  endfunction

  // Cubic interpolant of four history samples, each taken as 2X, scaled back by 2^level
  function automatic int interpolant(input int x_minus, input int x_zero, input int x_one,
                                     input int x_two, input int fraction, input int level);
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
    return int'(saturated((16 * x0 + ((z * 21845 + 65536) >>> 17)) <<< level, 16));
  endfunction

  // Run one sample pass of a channel through the reference
  function automatic void reference_pass(input int channel, input reference_input_t pass,
                                         output bit strobe, output bit mid, output int count,
                                         output int symbol_i, output int symbol_q);
    longint step;
    longint advanced;
    longint remainder;
    longint distance;
    bit first;
    bit second;
    bit first_is_strobe;
    int fraction;
    int level;
    int arriving_i;
    int arriving_q;
    int value_i;
    int value_q;
    int word_i;
    int word_q;
    reference_t state;
    state = reference[channel];
    level = history_level(pass.target);
    arriving_i = history_sample(channel, pass.sample_i, level);
    arriving_q = history_sample(channel, pass.sample_q, level);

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
                            fraction, level);
      value_q = interpolant(state.history_q[2], state.history_q[1], state.history_q[0], arriving_q,
                            fraction, level);
      word_i = gardner_word(value_i, pass.target);
      word_q = gardner_word(value_q, pass.target);
      count_timing_word(value_i, pass.target);
      count_timing_word(value_q, pass.target);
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

  // Power target of sample k of a source
  function automatic int pass_target(input int source, input int k);
    return source_cycle[source] ? LEVEL_TARGETS[k%LEVEL_TARGET_COUNT] : source_target[source];
  endfunction

  // Sample k of a source, with the derotated symbols at the power of its target
  function automatic complex_t source_sample(input int source, input int k);
    real t;
    real sum_i;
    real sum_q;
    real pulse;
    int first;
    int last;
    complex_t sample;
    if (source_pulse[source]) begin
      return (k == DELAY_PULSE_SAMPLE || k == DELAY_PULSE_SAMPLE + 1) ? complex_t
'{i: 16'sd2000, q: 16'sd0}
      : '0;
    end
    if (source_words_i[source].size() != 0) begin
      int shift;
      shift = 5 + history_level(pass_target(source, k));
      sample.i = signal_t'(saturated(longint'(source_words_i[source][k]) <<< shift, 16));
      sample.q = signal_t'(saturated(longint'(source_words_q[source][k]) <<< shift, 16));
      return sample;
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
    sample.i = quantized(sum_i * source_scale[source] / CORDIC_GAIN);
    sample.q = quantized(sum_q * source_scale[source] / CORDIC_GAIN);
    return sample;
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
    source_target[source] = 0;
    source_scale[source] = 1.0;
    source_cycle[source] = 1'b0;
    source_words_i[source].delete();
    source_words_q[source].delete();
    set_source_order(source, 4);
  endtask

  // Draw random symbols of QPSK, 8PSK or 64-QAM at unit energy
  task automatic set_source_order(input int source, input int order);
    source_order[source] = order;
    for (int n = 0; n < source_symbols[source]; n++) begin
      logic [31:0] bits;
      bits = $urandom;
      case (order)
        8: begin
          symbol_i[source][n] = $cos(PI / 4.0 * bits[2:0]);
          symbol_q[source][n] = $sin(PI / 4.0 * bits[2:0]);
        end
        64: begin
          symbol_i[source][n] = (2.0 * bits[2:0] - 7.0) / $sqrt(42.0);
          symbol_q[source][n] = (2.0 * bits[10:8] - 7.0) / $sqrt(42.0);
        end
        default: begin
          symbol_i[source][n] = bits[16] ? 0.70710678 : -0.70710678;
          symbol_q[source][n] = bits[24] ? 0.70710678 : -0.70710678;
        end
      endcase
    end
  endtask

  // Index of the constellation point nearest to a symbol at unit energy
  function automatic int decision(input int order, input real value_i, input real value_q);
    case (order)
      8: begin
        int sector;
        sector = $rtoi($floor($atan2(value_q, value_i) / (PI / 4.0) + 0.5));
        return (sector + 8) % 8;
      end
      64: begin
        int level_i;
        int level_q;
        level_i = $rtoi($floor((value_i * $sqrt(42.0) + 7.0) / 2.0 + 0.5));
        level_q = $rtoi($floor((value_q * $sqrt(42.0) + 7.0) / 2.0 + 0.5));
        level_i = level_i < 0 ? 0 : (level_i > 7 ? 7 : level_i);
        level_q = level_q < 0 ? 0 : (level_q > 7 ? 7 : level_q);
        return 8 * level_q + level_i;
      end
      default: return 2 * int'(value_q >= 0.0) + int'(value_i >= 0.0);
    endcase
  endfunction

  // Set a source's power target and scale its symbols to the power of the target
  task automatic set_source_target(input int source, input int target);
    source_target[source] = target;
    source_scale[source]  = 2.0 ** (target / 64.0);
  endtask

  // Fill a word source with every history word and a few beyond the range in random order,
  // twice, and other orders on Q. Each sample is the word at the level of its pass's target.
  task automatic make_word_source(input int source, input int channel, input int target);
    loop_gain_t still;
    int words_i[$];
    int words_q[$];
    still = '{mantissa: 3'd0, exponent: 5'd0};
    make_source(source, channel, 0.0, 0.0, 1, LEVEL_WORD_COPIES * (512 + OUTSIDE_WORD_COUNT), still,
                still);
    source_target[source] = target;
    for (int copy = 0; copy < LEVEL_WORD_COPIES; copy++) begin
      words_i.delete();
      words_q.delete();
      for (int word = -256; word < 256; word++) begin
        words_i.push_back(word);
        words_q.push_back(word);
      end
      foreach (OUTSIDE_WORDS[index]) begin
        words_i.push_back(OUTSIDE_WORDS[index]);
        words_q.push_back(OUTSIDE_WORDS[index]);
      end
      words_i.shuffle();
      words_q.shuffle();
      source_words_i[source] = {source_words_i[source], words_i};
      source_words_q[source] = {source_words_q[source], words_q};
    end
  endtask

  // Drive one pass in the coming cycle
  task automatic drive(input int channel, input logic drain, input complex_t sample,
                       input loop_gain_t alpha, input loop_gain_t beta, input int target);
    chan_config_t configuration;
    configuration = CONFIG_RESET;
    configuration.timing_alpha = alpha;
    configuration.timing_beta = beta;
    configuration.gain_target = 8'(target);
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
      $fdisplay(dump_file, "I %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", channel, drain, dump_i,
                dump_q, alpha.mantissa, alpha.exponent, beta.mantissa, beta.exponent,
                hold_pattern[channel], target);
    end
    reference_inputs[channel].push_back(
        '{drain: drain, sample_i: int'(agc_timing_pass_s0.sample.i),
        sample_q: int'(agc_timing_pass_s0.sample.q), alpha: alpha, beta: beta, target: target});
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
            int target;
            target = pass_target(s, source_next[s]);
            if (int'($urandom % 100) < drain_percent) begin
              drive(source_channel[s], 1'b1, '0, source_alpha[s], source_beta[s], target);
            end else begin
              drive(source_channel[s], 1'b0, source_sample(s, source_next[s]), source_alpha[s],
                    source_beta[s], target);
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

  // Clear a quiet channel and its observations in a cycle without a pass, and hold the next
  // clear off for CLEAR_SPAN cycles, so that each bank and queue lands its wipe first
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
    repeat (CLEAR_SPAN) @(negedge clk);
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
        bit expected_mid;
        int expected_count;
        int expected_i;
        int expected_q;
        pass = reference_inputs[channel].pop_front();
        expected_strobe = 1'b0;
        expected_mid = 1'b0;
        expected_count = 0;
        expected_i = 0;
        expected_q = 0;
        if (!pass.drain) begin
          reference_pass(channel, pass, expected_strobe, expected_mid, expected_count, expected_i,
                         expected_q);
        end

        // Expect the words of an interpolant in the Gardner bank a cycle later
        if (expected_strobe || expected_mid) begin
          word_writes_due[cycle+1] = '{
              channel: channel,
              strobe_i: reference[channel].strobe_i,
              strobe_q: reference[channel].strobe_q,
              mid_i: reference[channel].mid_i,
              mid_q: reference[channel].mid_q,
              mid_valid: expected_mid
          };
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

  // Return a strobe to the symbol scale at unit energy
  function automatic real rescaled(input int source, input signal_t value);
    return value / 4096.0 * CORDIC_GAIN / source_scale[source];
  endfunction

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
        if (sent >= 0 && sent < source_symbols[source]) begin
          int decided;
          decided =
              decision(source_order[source], rescaled(source, entry.i), rescaled(source, entry.q));
          if (decided == decision(
                  source_order[source], symbol_i[source][sent], symbol_q[source][sent]
              )) begin
            hits++;
          end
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
      error_i = rescaled(source, entry.i) - symbol_i[source][sent];
      error_q = rescaled(source, entry.q) - symbol_q[source][sent];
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

  // Detector alone for the rounding at every target, with an empty bank
  logic                      rounding_active_s11;
  logic                      rounding_strobe_s11;
  logic                [7:0] rounding_target_s11;
  complex_t                  rounding_interpolant_s12;
  logic                      rounding_read_s11;
  channel_t                  rounding_read_channel_s11;
  logic                      rounding_write_s13;
  channel_t                  rounding_write_channel_s13;
  timing_gardner_ctx_t       rounding_write_data_s13;
  logic                      rounding_queue_write_s15;
  channel_t                  rounding_queue_channel_s15;
  symbol_count_t             rounding_queue_count_s15;
  timing_error_t             rounding_queue_error_s15;

  typedef struct {
    int target;
    int value_i;
    int value_q;
    bit strobe;
  } rounding_item_t;

  // Check one word of the detector alone and count its tie or saturation
  function automatic void check_rounded(input int target, input int value, input int word,
                                        input string axis);
    longint unclamped;
    int shift;
    int expected;
    shift = gardner_shift(target);
    unclamped = gardner_unclamped(value, target);
    expected = gardner_word(value, target);
    if (word != expected) begin
      fail($sformatf(
           "target %0d interpolant %0d %s gives word %0d, the reference %0d",
           target,
           value,
           axis,
           word,
           expected
           ));
    end
    if (gardner_tie(value, target)) rounding_ties[shift]++;
    if (unclamped > 63) rounding_high[shift]++;
    if (unclamped < -64) rounding_low[shift]++;
  endfunction

  // Interpolants at the ties of every shift and at both ends of the word, and the extremes
  function automatic void rounding_values(ref int values[$]);
    int offsets[9] = '{-65, -64, -63, -2, -1, 0, 1, 62, 63};
    values.delete();
    for (int shift = 5; shift <= 9; shift++) begin
      foreach (offsets[index]) begin
        for (int step = -1; step <= 1; step++) begin
          longint value;
          value = longint'(offsets[index]) * (longint'(1) << shift) + (longint'(1) << (shift - 1))
              + longint'(step);
          if (value >= -32768 && value <= 32767) values.push_back(int'(value));
        end
      end
    end
    values.push_back(-32768);
    values.push_back(-32767);
    values.push_back(0);
    values.push_back(32767);
  endfunction

  // Round every interpolant of the set at the listed targets, then at every target
  task automatic run_rounding();
    rounding_item_t items[$];
    int values[$];
    int targets[$];
    int checks;
    rounding_values(values);
    foreach (LEVEL_TARGETS[index]) targets.push_back(LEVEL_TARGETS[index]);
    for (int target = -128; target <= 127; target++) targets.push_back(target);
    foreach (targets[t]) begin
      foreach (values[v]) begin
        int value_q;
        value_q = values[v] == -32768 ? 32767 : -values[v];
        items.push_back('{target: targets[t], value_i: values[v], value_q: value_q,
                        strobe: items.size() % 2 == 1});
      end
    end
    checks = 0;
    for (int index = 0; index < items.size() + 2; index++) begin
      @(negedge clk);

      // Check the words of the item that entered two cycles ago
      if (index >= 2) begin
        rounding_item_t item;
        gardner_t word;
        gardner_t other;
        item = items[index-2];
        word  = item.strobe ? rounding_write_data_s13.strobe_previous
            : rounding_write_data_s13.mid_previous;
        other = item.strobe ? rounding_write_data_s13.mid_previous
            : rounding_write_data_s13.strobe_previous;
        if (!rounding_write_s13 || rounding_write_data_s13.mid_valid == item.strobe
            || other != '0) begin
          fail($sformatf(
               "detector alone writes %0b with %p for item %0d",
               rounding_write_s13,
               rounding_write_data_s13,
               index - 2
               ));
        end
        check_rounded(item.target, item.value_i, int'(word.i), "I");
        check_rounded(item.target, item.value_q, int'(word.q), "Q");
        checks++;
      end

      // Give the interpolant of the item that entered a cycle ago, and start the next
      rounding_interpolant_s12 = '0;
      if (index >= 1 && index <= items.size()) begin
        rounding_interpolant_s12 = '{
            i: signal_t'(items[index-1].value_i),
            q: signal_t'(items[index-1].value_q)
        };
      end
      rounding_active_s11 = index < items.size();
      rounding_strobe_s11 = 1'b0;
      rounding_target_s11 = '0;
      if (index < items.size()) begin
        rounding_strobe_s11 = items[index].strobe;
        rounding_target_s11 = 8'(items[index].target);
      end
    end
    $display("rounding: %0d interpolant pairs at %0d targets (%0d values each), %0d checked",
             items.size(), targets.size(), values.size(), checks);
    for (int shift = 5; shift <= 9; shift++) begin
      $display("rounding: shift %0d, %0d ties, %0d saturated high, %0d saturated low", shift,
               rounding_ties[shift], rounding_high[shift], rounding_low[shift]);
      // The lowest interpolant rounds to exactly -64 at shift 9
      if (rounding_ties[shift] == 0 || rounding_high[shift] == 0
          || (shift < 9 && rounding_low[shift] == 0)) begin
        fail($sformatf("rounding: shift %0d misses a tie or a saturation", shift));
      end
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
    word_write_checks = 0;
    for (int level = 0; level <= 2; level++) begin
      history_saturated[level] = 0;
      for (int word = -256; word < 256; word++) history_reached[level][word] = 1'b0;
    end
    for (int shift = 0; shift < 10; shift++) begin
      timing_ties[shift] = 0;
      timing_saturated[shift] = 0;
      rounding_ties[shift] = 0;
      rounding_high[shift] = 0;
      rounding_low[shift] = 0;
    end
    rounding_active_s11 = 1'b0;
    rounding_strobe_s11 = 1'b0;
    rounding_target_s11 = '0;
    rounding_interpolant_s12 = '0;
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
      channel_saturated[channel] = 0;
    end
    for (int n = 0; n < 256; n++) begin
      delay_written[n] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Keep off the banks and queues while they sweep their rows
    repeat (SWEEP_HOLD_CYCLES) @(negedge clk);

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

    // Word shift and history level rules against their target ranges
    begin
      int differences;
      int level_differences;
      differences = 0;
      level_differences = 0;
      for (int target = -128; target <= 127; target++) begin
        if (gardner_shift(target) != gardner_shift_by_range(target)) differences++;
        if (history_level(target) != history_level_by_range(target)) level_differences++;
      end
      $display("word shift: rule and target ranges differ at %0d of 256 targets", differences);
      $display("history level: rule and target ranges differ at %0d of 256 targets",
               level_differences);
      if (differences != 0) fail("the reference's word shift rule disagrees with the ranges");
      if (level_differences != 0) begin
        fail("the reference's history level rule disagrees with the ranges");
      end
    end

    // Every history word and a few beyond, held at fraction 0 by zero loop gains, at the listed
    // targets and at a target that changes with every pass
    $display("Gardner words of every history word at %0d targets on channels %0d to %0d",
             LEVEL_TARGET_COUNT, LEVEL_FIRST_CHANNEL, LEVEL_FIRST_CHANNEL + LEVEL_TARGET_COUNT);
    for (int index = 0; index < LEVEL_TARGET_COUNT; index++) begin
      make_word_source(LEVEL_FIRST_SOURCE + index, LEVEL_FIRST_CHANNEL + index,
                       LEVEL_TARGETS[index]);
    end
    make_word_source(LEVEL_FIRST_SOURCE + LEVEL_TARGET_COUNT,
                     LEVEL_FIRST_CHANNEL + LEVEL_TARGET_COUNT, 0);
    source_cycle[LEVEL_FIRST_SOURCE+LEVEL_TARGET_COUNT] = 1'b1;
    run_sources(LEVEL_FIRST_SOURCE, LEVEL_TARGET_COUNT + 1, 10, 5);
    for (int level = 0; level <= 2; level++) begin
      int missing;
      missing = 0;
      for (int word = -256; word < 256; word++) begin
        if (!history_reached[level][word]) missing++;
      end
      $display("history level %0d: %0d of 512 words reached, %0d saturated samples", level,
               512 - missing, history_saturated[level]);
      if (missing != 0) fail($sformatf("history level %0d misses %0d words", level, missing));
      if (history_saturated[level] == 0) begin
        fail($sformatf("history level %0d saw no saturated sample", level));
      end
    end

    // Acquisition at the listed targets, with the symbols at the power of the target
    $display("Acquisition at %0d power targets on channels %0d to %0d", LEVEL_TARGET_COUNT,
             TARGET_FIRST_CHANNEL, TARGET_FIRST_CHANNEL + LEVEL_TARGET_COUNT - 1);
    for (int index = 0; index < LEVEL_TARGET_COUNT; index++) begin
      make_source(TARGET_FIRST_SOURCE + index, TARGET_FIRST_CHANNEL + index, 0.05 + 0.09 * index,
                  0.0, LEVEL_SYMBOLS, 2 * LEVEL_SYMBOLS, CONFIG_RESET.timing_alpha,
                  CONFIG_RESET.timing_beta);
      set_source_target(TARGET_FIRST_SOURCE + index, LEVEL_TARGETS[index]);
    end
    run_sources(TARGET_FIRST_SOURCE, LEVEL_TARGET_COUNT, 0, 0);
    for (int index = 0; index < LEVEL_TARGET_COUNT; index++) begin
      check_lock(TARGET_FIRST_SOURCE + index, TARGET_FIRST_CHANNEL + index, $sformatf(
                 "target %0d", LEVEL_TARGETS[index]));
    end

    // 8PSK and 64-QAM at both ends of history levels 1 and 2, which must not saturate a sample
    $display("Acquisition of 8PSK and 64-QAM at %0d power targets on channels %0d to %0d",
             HIGH_TARGET_COUNT, HIGH_FIRST_CHANNEL, HIGH_FIRST_CHANNEL + 2 * HIGH_TARGET_COUNT - 1);
    for (int index = 0; index < 2 * HIGH_TARGET_COUNT; index++) begin
      int source;
      source = HIGH_FIRST_SOURCE + index;
      make_source(source, HIGH_FIRST_CHANNEL + index, 0.1 + 0.1 * index, 0.0, LEVEL_SYMBOLS,
                  2 * LEVEL_SYMBOLS, CONFIG_RESET.timing_alpha, CONFIG_RESET.timing_beta);
      set_source_order(source, HIGH_ORDERS[index%2]);
      set_source_target(source, HIGH_TARGETS[index/2]);
    end
    run_sources(HIGH_FIRST_SOURCE, 2 * HIGH_TARGET_COUNT, 0, 0);
    for (int index = 0; index < 2 * HIGH_TARGET_COUNT; index++) begin
      int channel;
      string name;
      channel = HIGH_FIRST_CHANNEL + index;
      name = $sformatf("%0d-point at target %0d", HIGH_ORDERS[index%2], HIGH_TARGETS[index/2]);
      check_lock(HIGH_FIRST_SOURCE + index, channel, name);
      $display("%s: %0d saturated history samples", name, channel_saturated[channel]);
      if (channel_saturated[channel] != 0) begin
        fail($sformatf("%s: %0d history samples saturate", name, channel_saturated[channel]));
      end
    end

    for (int shift = 5; shift <= 9; shift++) begin
      $display("unit words: shift %0d, %0d ties, %0d saturated", shift, timing_ties[shift],
               timing_saturated[shift]);
      if (timing_ties[shift] == 0) fail($sformatf("unit words: no tie at shift %0d", shift));
      if (timing_saturated[shift] == 0) begin
        fail($sformatf("unit words: no saturation at shift %0d", shift));
      end
    end
    $display("Gardner bank: %0d writes checked against the reference's words", word_write_checks);
    if (word_write_checks == 0) fail("no Gardner bank write was checked");

    // Rounding of the detector alone
    $display("Rounding of the detector alone at every target");
    run_rounding();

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


  // Check every Gardner bank write against the words of the reference
  always @(posedge clk) begin
    if (rst_n) begin
      bit due;
      due = word_writes_due.exists(cycle);
      if (u_dut.gardner_bank_write_s13 != due) begin
        fail($sformatf(
             "Gardner bank write is %0b, the reference expects %0b",
             u_dut.gardner_bank_write_s13,
             due
             ));
      end else if (due) begin
        word_write_t expected;
        timing_gardner_ctx_t written;
        expected = word_writes_due[cycle];
        written  = u_dut.gardner_bank_write_data_s13;
        if (int'(u_dut.gardner_bank_write_channel_s13) != expected.channel
            || int'(written.strobe_previous.i) != expected.strobe_i
            || int'(written.strobe_previous.q) != expected.strobe_q
            || int'(written.mid_previous.i) != expected.mid_i
            || int'(written.mid_previous.q) != expected.mid_q
            || written.mid_valid != expected.mid_valid) begin
          fail($sformatf(
               "channel %0d Gardner words strobe (%0d, %0d) mid (%0d, %0d) %0b, reference channel %0d (%0d, %0d) (%0d, %0d) %0b",
               u_dut.gardner_bank_write_channel_s13,
               written.strobe_previous.i,
               written.strobe_previous.q,
               written.mid_previous.i,
               written.mid_previous.q,
               written.mid_valid,
               expected.channel,
               expected.strobe_i,
               expected.strobe_q,
               expected.mid_i,
               expected.mid_q,
               expected.mid_valid
               ));
        end
        word_write_checks++;
      end
      if (due) word_writes_due.delete(cycle);
    end
  end

  jd_gardner u_rounding (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .timing_gardner_active_s11      (rounding_active_s11),
      .timing_gardner_channel_s11     ('0),
      .timing_gardner_strobe_s11      (rounding_strobe_s11),
      .timing_gardner_mid_s11         (!rounding_strobe_s11),
      .timing_gardner_symbol_count_s11('0),
      .timing_gardner_target_s11      (rounding_target_s11),
      .farrow_gardner_interpolant_s12 (rounding_interpolant_s12),
      .gardner_bank_read_s11          (rounding_read_s11),
      .gardner_bank_read_channel_s11  (rounding_read_channel_s11),
      .bank_gardner_read_data_s12     ('0),
      .gardner_bank_write_s13         (rounding_write_s13),
      .gardner_bank_write_channel_s13 (rounding_write_channel_s13),
      .gardner_bank_write_data_s13    (rounding_write_data_s13),
      .gardner_queue_write_s15        (rounding_queue_write_s15),
      .gardner_queue_channel_s15      (rounding_queue_channel_s15),
      .gardner_queue_count_s15        (rounding_queue_count_s15),
      .gardner_queue_error_s15        (rounding_queue_error_s15)
  );

endmodule
