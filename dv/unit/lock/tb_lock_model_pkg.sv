// Phase detector and lock reference model
package tb_lock_model_pkg;

  // Constellation codes of the configuration
  localparam int MODEL_BLIND = 0;
  localparam int MODEL_QPSK = 1;
  localparam int MODEL_8PSK = 2;
  localparam int MODEL_16QAM = 3;
  localparam int MODEL_64QAM = 4;

  // Lock detector rules of the phase detector chapter
  localparam int SMOOTHING_SHIFT = 6;
  localparam int ACQUISITION_SHIFT = 8;
  localparam int MEAN_LIMIT = 511;
  localparam int MOMENT_DEFAULT = 4095;
  localparam int TICK_PERIOD = 64;
  localparam int LOCK_TICKS = 8;
  localparam int LOSS_TICKS = 3;
  localparam int SETTLED_TICKS = 4;
  localparam int ERROR_LIMIT = 31;

  typedef struct {
    int mean;
    int moment;
    bit locked;
    int count;
  } lock_state_t;

  typedef struct {
    int enter;
    int mean;
    int leave;
  } thresholds_t;

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic lock_state_t lock_default();
    return '{mean: 0, moment: MOMENT_DEFAULT, locked: 1'b0, count: 0};
  endfunction

  function automatic thresholds_t lock_thresholds(input int mode, input bit hierarchical);
    unique case (mode)
      MODEL_8PSK: return '{enter: 287, mean: 130, leave: 389};
      MODEL_16QAM:
      return hierarchical ?
      '{enter: 901, mean: 100, leave: 328}
      :
      '{enter: 102, mean: 130, leave: 328}
      ;
      MODEL_64QAM:
      return hierarchical ?
      '{enter: 900, mean: 48, leave: 102}
      :
      '{enter: 48, mean: 48, leave: 102}
      ;
      default: return '{enter: 819, mean: 200, leave: 1434};
    endcase
  endfunction

  function automatic int floor_shift(input longint value, input int shift);
    longint divisor;
    longint quotient;
    divisor  = longint'(1) << shift;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return int'(quotient);
  endfunction

  // Power target in half octaves, rounded with ties up
  function automatic int target_step(input int gain_target);
    return (gain_target + 8) >>> 4;
  endfunction

  // Half octaves kL of the power target below unit energy, 0 from unit energy up
  function automatic int lock_step(input int gain_target);
    int step;
    step = target_step(gain_target);
    return step > 0 ? 0 : step;
  endfunction

  // Whole octaves n of amplitude by which the lock detector takes the error larger
  function automatic int lock_octaves(input int gain_target);
    return (-lock_step(gain_target)) >> 2;
  endfunction

  // Half octaves k = kL + 4n left for the thresholds, -3 to 0
  function automatic int threshold_step(input int gain_target);
    return lock_step(gain_target) + 4 * lock_octaves(gain_target);
  endfunction

  // Clipped lock error e = min(31, max(-31, floor(E3 x 2^n / 4)))
  function automatic int clipped_error(input int error_word, input int gain_target);
    int clipped;
    clipped = floor_shift(longint'(error_word) * (longint'(1) << lock_octaves(gain_target)), 2);
    if (clipped > ERROR_LIMIT) clipped = ERROR_LIMIT;
    if (clipped < -ERROR_LIMIT) clipped = -ERROR_LIMIT;
    return clipped;
  endfunction

  function automatic int power_shift(input int value, input int shift);
    return shift >= 0 ? value << shift : value >>> -shift;
  endfunction

  function automatic int round_half_up(input real value);
    return $rtoi($floor(value + 0.5));
  endfunction

  // Scale a variance threshold by the power target, 2^(k/2)
  function automatic int scaled_variance(input int threshold, input int step);
    int scaled;
    if (step % 2 == 0) begin
      scaled = power_shift(threshold, step / 2);
    end else begin
      scaled = power_shift(round_half_up(real'(threshold) * $sqrt(2.0)), (step - 1) / 2);
    end
    return scaled > MOMENT_DEFAULT ? MOMENT_DEFAULT : scaled;
  endfunction

  // Scale a mean threshold by the symbol amplitude, 2^(k/4)
  function automatic int scaled_mean(input int threshold, input int step);
    int scaled;
    scaled =
        power_shift(round_half_up(real'(threshold) * $pow(2.0, real'(step & 3) / 4.0)), step >>> 2);
    return scaled > MEAN_LIMIT ? MEAN_LIMIT : scaled;
  endfunction

  // Thresholds of a pass at its power target
  function automatic thresholds_t target_thresholds(input int mode, input bit hierarchical,
                                                    input int gain_target);
    thresholds_t base;
    int step;
    base = lock_thresholds(mode, hierarchical);
    step = threshold_step(gain_target);
    return
    '{
        enter: scaled_variance(base.enter, step),
        mean: scaled_mean(base.mean, step),
        leave: scaled_variance(base.leave, step)
    }
    ;
  endfunction

  function automatic int word_variance(input lock_state_t state);
    return state.moment - floor_shift(longint'(state.mean) * state.mean, 8);
  endfunction

  // Judge the word a pass reads quiet against the entry thresholds of its decision set and power
  // target. A blind pass without a class is judged with those of QPSK, and a pilot under frame
  // lock, which takes the pilot decision, with those of the full decision.
  function automatic bit lock_quiet(input lock_state_t state, input int mode,
                                    input bit hierarchical, input bit frame_pilot,
                                    input int gain_target = 0);
    thresholds_t thresholds;
    thresholds = target_thresholds(
        mode > MODEL_64QAM || mode == MODEL_BLIND ? MODEL_QPSK : mode,
        hierarchical && !frame_pilot && (mode == MODEL_16QAM || mode == MODEL_64QAM),
        gain_target
    );
    return word_variance(state) < thresholds.enter && magnitude(state.mean) < thresholds.mean;
  endfunction

  // Judge the word settled: quiet, and judged either with the thresholds of a full decision set
  // or, under the hierarchical or nested set before lock, with a count C of at least 4
  function automatic bit lock_settled(input lock_state_t state, input int mode,
                                      input bit hierarchical, input bit frame_pilot,
                                      input int gain_target = 0);
    bit acquisition_set;
    acquisition_set = hierarchical && !frame_pilot && !state.locked
        && (mode == MODEL_16QAM || mode == MODEL_64QAM);
    return lock_quiet(
        state, mode, hierarchical, frame_pilot, gain_target
    ) && (!acquisition_set || state.count >= SETTLED_TICKS);
  endfunction

  // Advance one channel by one symbol with the e3 error word E3 at its power target, unless the
  // symbol holds the state
  function automatic void lock_update(inout lock_state_t state, input int error_word,
                                      input int symbol_count, input int mode,
                                      input bit hierarchical, input bit hold, output bit acquired,
                                      output bit lost, input int gain_target = 0);
    thresholds_t thresholds;
    int variance;
    int clipped;
    int shift;
    bit acquiring;
    bit quiet;
    bit loud;
    acquired = 1'b0;
    lost = 1'b0;
    if (hold) return;
    if (mode == MODEL_BLIND) begin
      state = lock_default();
      return;
    end
    thresholds = target_thresholds(
        mode > MODEL_64QAM ? MODEL_QPSK : mode,
        hierarchical && (mode == MODEL_16QAM || mode == MODEL_64QAM),
        gain_target
    );
    acquiring = hierarchical && (mode == MODEL_16QAM || mode == MODEL_64QAM) && !state.locked;
    variance = word_variance(state);
    quiet = lock_quiet(state, mode, hierarchical, 1'b0, gain_target);
    loud = variance >= thresholds.leave;
    if (state.locked) begin
      if (!loud) begin
        state.count = 0;
      end else if (symbol_count % TICK_PERIOD == 0) begin
        if (state.count == LOSS_TICKS - 1) begin
          state.locked = 1'b0;
          state.count = 0;
          lost = 1'b1;
        end else begin
          state.count++;
        end
      end
    end else if (!quiet) begin
      state.count = 0;
    end else if (symbol_count % TICK_PERIOD == 0) begin
      if (state.count == LOCK_TICKS - 1) begin
        state.locked = 1'b1;
        state.count = 0;
        acquired = 1'b1;
      end else begin
        state.count++;
      end
    end
    clipped = clipped_error(error_word, gain_target);
    shift = acquiring ? ACQUISITION_SHIFT : SMOOTHING_SHIFT;
    state.mean = state.mean +
        floor_shift(longint'(clipped * 32 - state.mean + (1 << (shift - 1))), shift);
    if (state.mean > MEAN_LIMIT) state.mean = MEAN_LIMIT;
    if (state.mean < -MEAN_LIMIT) state.mean = -MEAN_LIMIT;
    state.moment = state.moment +
        floor_shift(longint'(clipped * clipped * 4 - state.moment + 32), SMOOTHING_SHIFT);
    if (acquired) begin
      state.mean   = 0;
      state.moment = 0;
    end else if (lost) begin
      state.mean   = 0;
      state.moment = MOMENT_DEFAULT;
    end
  endfunction

  function automatic int with_sign(input int level, input int value);
    return value < 0 ? -level : level;
  endfunction

  // Level D of the 8PSK axis decisions in e3, 4096 x 2^(k/4) rounded half up, k of the power
  // target from -8 to 8
  function automatic int axis_level(input int gain_target);
    return round_half_up(4096.0 * $pow(2.0, real'(target_step(gain_target)) / 4.0));
  endfunction

  // Point that the e3 row takes its differences against: an 8PSK decision on an axis moves to
  // the level D, every other decision stays
  function automatic void e3_point(input int mode, input bit pilot, input int gain_target,
                                   inout int a_i, inout int a_q);
    if (mode != MODEL_8PSK || pilot) return;
    if (a_q == 0) a_i = with_sign(axis_level(gain_target), a_i);
    if (a_i == 0) a_q = with_sign(axis_level(gain_target), a_q);
  endfunction

  function automatic int full_level(input int value, input int mode);
    int size;
    size = magnitude(value);
    if (mode == MODEL_16QAM) return size < 2591 ? 1295 : 3886;
    if (mode == MODEL_64QAM) begin
      if (size < 1264) return 632;
      if (size < 2528) return 1896;
      if (size < 3792) return 3160;
      return 4424;
    end
    return 2896;
  endfunction

  // Nested 64-QAM ring limits, axis sector slopes and decision magnitudes
  localparam int RING_LIMIT[8] = '{1432, 2318, 2924, 3421, 4038, 4597, 5076, 5791};
  localparam int RING_SECTOR[9] = '{0, 3, 0, 3, 1, 2, 1, 1, 0};
  localparam int RING_AXIS[9] = '{0, 1999, 0, 3223, 3685, 4469, 4813, 5437, 0};
  localparam int RING_DIAGONAL[9] = '{632, 1264, 1896, 1896, 2528, 3160, 3160, 3792, 4424};

  function automatic void nested_decision(input int size_i, input int size_q, output int level_i,
                                          output int level_q);
    longint larger;
    longint smaller;
    longint radius;
    int ring;
    bit axis;
    larger  = size_i >= size_q ? size_i : size_q;
    smaller = size_i >= size_q ? size_q : size_i;
    radius  = 512 * larger;
    if (473 * larger + 196 * smaller > radius) radius = 473 * larger + 196 * smaller;
    if (362 * (larger + smaller) > radius) radius = 362 * (larger + smaller);
    ring = 0;
    foreach (RING_LIMIT[k]) if (radius >= 512 * longint'(RING_LIMIT[k])) ring = k + 1;
    unique case (RING_SECTOR[ring])
      1: axis = 32 * smaller < larger;
      2: axis = 2 * smaller < larger;
      3: axis = 4 * smaller < 3 * larger;
      default: axis = 1'b0;
    endcase
    level_i = axis ? RING_AXIS[ring] : RING_DIAGONAL[ring];
    level_q = axis ? 0 : RING_DIAGONAL[ring];
    if (size_i < size_q) begin
      level_q = level_i;
      level_i = axis ? 0 : RING_DIAGONAL[ring];
    end
  endfunction

  // Decision of the phase detector chapter, in integers
  function automatic void decide(input int mode, input bit hierarchical, input bit pilot,
                                 input int pilot_label, input int w_i, input int w_q,
                                 output int a_i, output int a_q);
    int size_i;
    int size_q;
    size_i = magnitude(w_i);
    size_q = magnitude(w_q);
    if (pilot) begin
      a_i = pilot_label % 2 == 1 ? -2896 : 2896;
      a_q = pilot_label / 2 == 1 ? -2896 : 2896;
      return;
    end
    if (mode == MODEL_8PSK) begin
      if (128 * size_q < 53 * size_i) begin
        a_i = with_sign(4096, w_i);
        a_q = 0;
      end else if (128 * size_i < 53 * size_q) begin
        a_i = 0;
        a_q = with_sign(4096, w_q);
      end else begin
        a_i = with_sign(2896, w_i);
        a_q = with_sign(2896, w_q);
      end
      return;
    end
    if (hierarchical && mode == MODEL_16QAM) begin
      if (size_i < 2591 && size_q < 2591) begin
        a_i = 1295;
        a_q = 1295;
      end else if ((size_i >= 4274 && size_q < 2591) || (size_i < 2591 && size_q >= 4274)) begin
        a_i = 2591;
        a_q = 2591;
      end else if (size_i >= 2591 && size_i < 4274 && size_q < 2888) begin
        a_i = 4096;
        a_q = 0;
      end else if ((size_i < 2591 && size_q >= 2591 && size_q < 4274)
                   || (size_i >= 2591 && size_i < 2888 && size_q >= 2888 && size_q < 4274)) begin
        a_i = 0;
        a_q = 4096;
      end else begin
        a_i = 3886;
        a_q = 3886;
      end
      a_i = with_sign(a_i, w_i);
      a_q = with_sign(a_q, w_q);
      return;
    end
    if (hierarchical && mode == MODEL_64QAM) begin
      nested_decision(size_i, size_q, a_i, a_q);
      a_i = with_sign(a_i, w_i);
      a_q = with_sign(a_q, w_q);
      return;
    end
    a_i = with_sign(full_level(w_i, mode), w_i);
    a_q = with_sign(full_level(w_q, mode), w_q);
  endfunction

  function automatic int integer_sign(input longint value);
    return value > 0 ? 1 : (value < 0 ? -1 : 0);
  endfunction

  function automatic int clamp_word(input longint value);
    return value > 511 ? 511 : (value < -512 ? -512 : int'(value));
  endfunction

  // Error word E of detector e1 to e5 (codes 0 to 4, others e3), with e2, e4 and e5 scaled by 1/8
  function automatic int error_word(input int detector, input int w_i, input int w_q, input int a_i,
                                    input int a_q);
    longint d_i;
    longint d_q;
    longint sum;
    int shift;
    d_i   = w_i - a_i;
    d_q   = w_q - a_q;
    shift = 5;
    unique case (detector)
      0: return clamp_word((longint'(a_i) * w_q - longint'(a_q) * w_i + 65536) >>> 17);
      1: begin
        sum   = w_i * integer_sign(d_q) - w_q * integer_sign(d_i);
        shift = 8;
      end
      3: begin
        sum   = a_i * integer_sign(d_q) - a_q * integer_sign(d_i);
        shift = 8;
      end
      4:
      return 16 * (integer_sign(w_i) * integer_sign(d_q) - integer_sign(w_q) * integer_sign(d_i));
      default: sum = integer_sign(w_i) * d_q - integer_sign(w_q) * d_i;
    endcase
    return clamp_word((sum + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  // Detector row of a pass, e3 in place of e2, e4 and e5 on every pass of a blind channel
  function automatic int detector_in_use(input int detector, input bit blind);
    if (detector > 4) return 2;
    if (blind && (detector == 1 || detector == 3 || detector == 4)) return 2;
    return detector;
  endfunction

endpackage
