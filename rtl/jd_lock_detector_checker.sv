// Lock detector checker
module jd_lock_detector_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   detector_lock_symbol_s0,
    input channel_t                               detector_lock_channel_s0,
    input constellation_e                         detector_lock_constellation_s0,
    input logic                                   detector_lock_blind_s0,
    input logic                                   detector_lock_hierarchical_s0,
    input logic                                   detector_lock_hold_s0,
    input logic           [                  7:0] detector_lock_gain_target_s0,
    input logic           [LOCK_MOMENT_WIDTH-1:0] enter_s3,
    input logic           [  LOCK_MEAN_WIDTH-2:0] mean_s3,
    input logic           [LOCK_MOMENT_WIDTH-1:0] leave_s3,
    input phase_error_t                           detector_lock_error_s3,
    input logic signed    [                  5:0] clipped_s3,
    input logic                                   quiet_s4,
    input logic                                   lock_detector_settled_s4,
    input channel_clear_t                         ingress_ctx_clear,
    input logic                                   bank_write_s5,
    input channel_t                               bank_write_channel_s5,
    input lock_ctx_t                              next_s5,
    input logic                                   tick_s5,
    input lock_event_t                            lock_registers_event_s5
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WRITE_DELAY = 5;
  localparam int unsigned COMPARE_DELAY = 3;
  localparam int unsigned READ_DELAY = 2;
  localparam int unsigned JUDGEMENT_DELAY = 4;
  localparam int unsigned CHANNEL_CODES = 1 << CHANNEL_WIDTH;
  localparam int DEFAULT_MOMENT = 4095;
  localparam int MEAN_SQUARE_SHIFT = 8;
  localparam int VARIANCE_THRESHOLD_LIMIT = 4095;
  localparam int MEAN_THRESHOLD_LIMIT = 511;
  localparam int MEAN_LIMIT = 511;
  localparam int ERROR_LIMIT = 31;
  localparam int SETTLED_COUNT = 4;
  localparam int unsigned LOCK_TICKS = 8;
  localparam int unsigned LOSS_TICKS = 3;

  typedef struct packed {
    logic           symbol;
    logic           counted;
    channel_t       channel;
    logic           blind;
    constellation_e constellation;
    logic           hierarchical;
    logic [7:0]     gain_target;
  } trace_t;

  typedef struct packed {
    int enter;
    int mean;
    int leave;
  } thresholds_t;

  trace_t trace_s0;
  trace_t [WRITE_DELAY:1] trace;
  int written_mean;
  int written_count;
  int half_octaves_s3;
  int octaves_s3;
  int level_s3;
  int expected_error_s3;
  thresholds_t unscaled_s3;
  thresholds_t expected_s3;
  lock_ctx_t shadow[CHANNEL_CODES];
  logic [CHANNEL_CODES-1:0] shadow_valid;
  int read_mean_s2;
  int read_moment_s2;
  logic read_locked_s2;
  int read_count_s2;
  int read_mean_s3;
  int read_moment_s3;
  logic read_locked_s3;
  int read_count_s3;
  int read_variance_s3;
  logic quiet_expected_s3;
  logic quiet_expected_s4;
  logic settled_expected_s3;
  logic settled_expected_s4;

  // Give the thresholds of each decision set at unit symbol energy
  function automatic thresholds_t unit_thresholds(input constellation_e constellation,
                                                  input logic hierarchical);
    thresholds_t thresholds;
    thresholds = '{enter: 819, mean: 200, leave: 1434};
    if (constellation == CONST_8PSK) begin
      thresholds = '{enter: 287, mean: 130, leave: 389};
    end else if (constellation == CONST_16QAM && hierarchical) begin
      thresholds = '{enter: 901, mean: 100, leave: 328};
    end else if (constellation == CONST_16QAM) begin
      thresholds = '{enter: 102, mean: 130, leave: 328};
    end else if (constellation == CONST_64QAM && hierarchical) begin
      thresholds = '{enter: 900, mean: 48, leave: 102};
    end else if (constellation == CONST_64QAM) begin
      thresholds = '{enter: 48, mean: 48, leave: 102};
    end
    return thresholds;
  endfunction

  function automatic longint fourth_power(input longint value);
    return value * value * value * value;
  endfunction

  // Round T x 2^(q/4) half up by search, as the largest r with (2r - 1)^4 <= 2^q x (2T)^4
  function automatic int round_fraction(input int value, input int quarters);
    longint bound;
    int rounded;
    int candidate;
    bound   = fourth_power(longint'(2 * value)) <<< quarters;
    rounded = 0;
    for (int step = 4096; step > 0; step = step >> 1) begin
      candidate = 2 * (rounded + step) - 1;
      if (fourth_power(longint'(candidate)) <= bound) begin
        rounded += step;
      end
    end
    return rounded;
  endfunction

  // Scale T by 2^(e/4), the fraction of an octave rounded first and the octaves as a floor shift
  function automatic int scale_threshold(input int value, input int quarters, input int limit);
    int fraction;
    int octaves;
    int scaled;
    fraction = quarters;
    octaves  = 0;
    while (fraction < 0) begin
      fraction += 4;
      octaves -= 1;
    end
    while (fraction >= 4) begin
      fraction -= 4;
      octaves += 1;
    end
    scaled = round_fraction(value, fraction);
    scaled = octaves >= 0 ? scaled << octaves : scaled >> -octaves;
    return scaled > limit ? limit : scaled;
  endfunction

  // Delay the reads to their compares and writes
  assign trace_s0 = '{
          symbol: detector_lock_symbol_s0,
          counted: detector_lock_symbol_s0 && !detector_lock_hold_s0,
          channel: detector_lock_channel_s0,
          blind: detector_lock_blind_s0,
          constellation: detector_lock_constellation_s0,
          hierarchical: detector_lock_hierarchical_s0,
          gain_target: detector_lock_gain_target_s0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace <= '0;
    end else begin
      trace <= {trace[WRITE_DELAY-1:1], trace_s0};
    end
  end

  // Round the power target to half octaves with ties up, leave it at zero from unit energy up,
  // and take whole octaves of amplitude from it onto the error, so that the thresholds scale by
  // at most three half octaves
  always_comb begin
    half_octaves_s3 = ((int'(signed'(trace[COMPARE_DELAY].gain_target)) + 8 + 256) >> 4) - 16;
    if (half_octaves_s3 > 0) begin
      half_octaves_s3 = 0;
    end
    octaves_s3 = -half_octaves_s3 / 4;
    level_s3 = half_octaves_s3 + 4 * octaves_s3;
    unscaled_s3 =
        unit_thresholds(trace[COMPARE_DELAY].constellation, trace[COMPARE_DELAY].hierarchical);
    expected_s3.enter = scale_threshold(unscaled_s3.enter, 2 * level_s3, VARIANCE_THRESHOLD_LIMIT);
    expected_s3.mean = scale_threshold(unscaled_s3.mean, level_s3, MEAN_THRESHOLD_LIMIT);
    expected_s3.leave = scale_threshold(unscaled_s3.leave, 2 * level_s3, VARIANCE_THRESHOLD_LIMIT);
  end

  thresholds_follow_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace[COMPARE_DELAY].symbol |-> int'(enter_s3) == expected_s3.enter
      && int'(mean_s3) == expected_s3.mean && int'(leave_s3) == expected_s3.leave)
  else begin
    $error("lock thresholds %0d %0d %0d, expected %0d %0d %0d at target half octave %0d",
           $sampled(enter_s3), $sampled(mean_s3), $sampled(leave_s3), $sampled(expected_s3.enter),
           $sampled(expected_s3.mean), $sampled(expected_s3.leave), $sampled(half_octaves_s3));
  end

  // Clip floor(E3 x 2^n / 4) to 31 in magnitude
  always_comb begin
    expected_error_s3 = (int'(detector_lock_error_s3) <<< octaves_s3) >>> 2;
    if (expected_error_s3 > ERROR_LIMIT) begin
      expected_error_s3 = ERROR_LIMIT;
    end else if (expected_error_s3 < -ERROR_LIMIT) begin
      expected_error_s3 = -ERROR_LIMIT;
    end
  end

  error_follows_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace[COMPARE_DELAY].symbol |-> int'(clipped_s3) == expected_error_s3)
  else begin
    $error("lock detector clips E3 %0d to %0d, expected %0d at %0d octaves",
           $sampled(detector_lock_error_s3), $sampled(clipped_s3), $sampled(expected_error_s3),
           $sampled(octaves_s3));
  end

  // Keep every channel's word as written and cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      if (bank_write_s5) begin
        shadow[bank_write_channel_s5] <= next_s5;
        shadow_valid[bank_write_channel_s5] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        shadow_valid[ingress_ctx_clear.channel] <= 1'b0;
      end
    end
  end

  // Take the word that a pass read, with every write and clear up to its data cycle, and the
  // default word where none is valid
  always_comb begin
    read_mean_s2   = 0;
    read_moment_s2 = DEFAULT_MOMENT;
    read_locked_s2 = 1'b0;
    read_count_s2  = 0;
    if (shadow_valid[trace[READ_DELAY].channel]) begin
      read_mean_s2   = int'(shadow[trace[READ_DELAY].channel].mean);
      read_moment_s2 = int'(shadow[trace[READ_DELAY].channel].moment);
      read_locked_s2 = shadow[trace[READ_DELAY].channel].locked;
      read_count_s2  = int'(shadow[trace[READ_DELAY].channel].count);
    end
  end

  always_ff @(posedge clk) begin
    read_mean_s3 <= read_mean_s2;
    read_moment_s3 <= read_moment_s2;
    read_locked_s3 <= read_locked_s2;
    read_count_s3 <= read_count_s2;
    quiet_expected_s4 <= quiet_expected_s3;
    settled_expected_s4 <= settled_expected_s3;
  end

  // Judge it quiet when V = S - floor(M^2 / 256) and |M| lie below the entry thresholds
  always_comb begin
    read_variance_s3 = read_moment_s3 - ((read_mean_s3 * read_mean_s3) >> MEAN_SQUARE_SHIFT);
    quiet_expected_s3 = read_variance_s3 < expected_s3.enter
        && (read_mean_s3 < 0 ? -read_mean_s3 : read_mean_s3) < expected_s3.mean;
  end

  quiet_of_word_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace[JUDGEMENT_DELAY].symbol |-> quiet_s4 == quiet_expected_s4)
  else begin
    $error("lock detector judges quiet %0b, expected %0b on channel %0d", $sampled(quiet_s4),
           $sampled(quiet_expected_s4), $sampled(trace[JUDGEMENT_DELAY].channel));
  end

  // Call the word settled when it is quiet and the pass judged it with a full decision set, that
  // is not the hierarchical or nested one before lock, or its count C is at least 4
  assign settled_expected_s3 = quiet_expected_s3
      && (!(trace[COMPARE_DELAY].hierarchical && !read_locked_s3) || read_count_s3 >= SETTLED_COUNT);

  settled_of_word_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace[JUDGEMENT_DELAY].symbol |-> lock_detector_settled_s4 == settled_expected_s4)
  else begin
    $error("lock detector judges channel %0d settled %0b, expected %0b",
           $sampled(trace[JUDGEMENT_DELAY].channel), $sampled(lock_detector_settled_s4),
           $sampled(settled_expected_s4));
  end

  // Write back every counted symbol five cycles after its read
  write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 == trace[WRITE_DELAY].counted
      && (!bank_write_s5 || bank_write_channel_s5 == trace[WRITE_DELAY].channel))
  else $error("lock detector write does not match the read five cycles earlier");

  // Keep the written state in range
  assign written_mean  = int'(next_s5.mean);
  assign written_count = int'(next_s5.count);

  written_state_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 |-> written_mean <= MEAN_LIMIT && written_mean >= -MEAN_LIMIT
      && (next_s5.locked ? written_count < LOSS_TICKS : written_count < LOCK_TICKS))
  else $error("lock detector writes mean %0d count %0d", written_mean, written_count);

  // Hold a blind channel at the default state
  blind_default :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 && trace[WRITE_DELAY].blind
      |-> next_s5.mean == '0 && next_s5.moment == '1 && !next_s5.locked && next_s5.count == '0)
  else $error("blind channel leaves the default lock state");

  // Report one transition at a time, matching the written state
  event_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_registers_event_s5.valid |-> bank_write_s5
      && bank_write_channel_s5 == lock_registers_event_s5.channel
      && (lock_registers_event_s5.acquired != lock_registers_event_s5.lost)
      && next_s5.locked == lock_registers_event_s5.acquired && next_s5.count == '0
      && next_s5.mean == '0
      && next_s5.moment == (lock_registers_event_s5.acquired ? '0 : '1))
  else $error("lock event does not match the written lock state");

  // Lose the lock only at a tick
  loss_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_registers_event_s5.valid && lock_registers_event_s5.lost |-> tick_s5)
  else $error("lock lost on a symbol that is not a tick");

endmodule

bind jd_lock_detector jd_lock_detector_checker u_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .detector_lock_symbol_s0       (detector_lock_symbol_s0),
    .detector_lock_channel_s0      (detector_lock_channel_s0),
    .detector_lock_constellation_s0(detector_lock_constellation_s0),
    .detector_lock_blind_s0        (detector_lock_blind_s0),
    .detector_lock_hierarchical_s0 (detector_lock_hierarchical_s0),
    .detector_lock_hold_s0         (detector_lock_hold_s0),
    .detector_lock_gain_target_s0  (detector_lock_gain_target_s0),
    .enter_s3                      (info[3].thresholds.enter),
    .mean_s3                       (info[3].thresholds.mean),
    .leave_s3                      (info[3].thresholds.leave),
    .detector_lock_error_s3        (detector_lock_error_s3),
    .clipped_s3                    (error_s3),
    .quiet_s4                      (quiet_s4),
    .lock_detector_settled_s4      (lock_detector_settled_s4),
    .ingress_ctx_clear             (ingress_ctx_clear),
    .bank_write_s5                 (bank_write_s5),
    .bank_write_channel_s5         (info[5].channel),
    .next_s5                       (next_s5),
    .tick_s5                       (info[5].tick),
    .lock_registers_event_s5       (lock_registers_event_s5)
);
