// Variance-based phase lock detector
module jd_lock_detector
  import jd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 detector_lock_symbol_s0,
    input  channel_t             detector_lock_channel_s0,
    // Only the low bits of the symbol count time the lock ticks
    /* verilator lint_off UNUSEDSIGNAL */
    input  symbol_count_t        detector_lock_symbol_count_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  constellation_e       detector_lock_constellation_s0,
    input  logic                 detector_lock_blind_s0,
    input  logic                 detector_lock_hierarchical_s0,
    input  logic                 detector_lock_hold_s0,
    input  logic           [7:0] detector_lock_gain_target_s0,
    output logic                 lock_detector_locked_s1,
    input  phase_error_t         detector_lock_error_s3,
    output logic                 lock_detector_settled_s4,
    output lock_event_t          lock_registers_event_s5,
    input  channel_clear_t       ingress_ctx_clear
);

  localparam int unsigned ERROR_WIDTH = 6;
  localparam int unsigned SQUARE_WIDTH = 2 * (ERROR_WIDTH - 1);
  localparam int unsigned MEAN_SQUARE_WIDTH = 2 * (LOCK_MEAN_WIDTH - 1);
  localparam int unsigned VARIANCE_WIDTH = LOCK_MOMENT_WIDTH + 1;
  localparam int unsigned STEP_WIDTH = LOCK_MOMENT_WIDTH + 2;
  localparam int unsigned SUM_WIDTH = LOCK_MEAN_WIDTH + 1;

  // Keep the error within +-31/32 so that its square stays below 1.0
  localparam int ERROR_LIMIT = 31;
  localparam int unsigned ERROR_DROP = 2;
  localparam int unsigned SMOOTHING_SHIFT = 6;
  localparam int unsigned ACQUISITION_SHIFT = 8;
  localparam int unsigned MEAN_SHIFT = 5;
  localparam int unsigned MOMENT_SHIFT = 2;
  localparam int unsigned SQUARE_SHIFT = 2 * MEAN_SHIFT - MOMENT_SHIFT;
  localparam int unsigned TICK_SHIFT = 6;
  localparam int unsigned SETTLED_COUNT_BIT = 2;
  localparam int MEAN_LIMIT = (1 << (LOCK_MEAN_WIDTH - 1)) - 1;
  localparam int unsigned LOCK_TICKS = 8;
  localparam int unsigned LOSS_TICKS = 3;
  localparam int unsigned DEPTH_WIDTH = POWER_LEVEL_WIDTH - 1;
  localparam int unsigned OCTAVE_WIDTH = 2;
  localparam int unsigned LEVEL_WIDTH = 3;
  localparam int unsigned LEVEL_LIMIT = 3;
  localparam int unsigned VARIANCE_DROP_WIDTH = $clog2((LEVEL_LIMIT + 1) / 2 + 1);
  localparam int unsigned MEAN_DROP_WIDTH = $clog2((LEVEL_LIMIT + 3) / 4 + 1);

  typedef logic [LOCK_MOMENT_WIDTH-1:0] moment_t;
  typedef logic signed [ERROR_WIDTH-1:0] lock_error_t;
  typedef logic [ERROR_WIDTH-2:0] error_magnitude_t;
  typedef logic [LOCK_MEAN_WIDTH-2:0] mean_magnitude_t;
  typedef logic [SQUARE_WIDTH-1:0] square_t;
  typedef logic [MEAN_SQUARE_WIDTH-1:0] mean_square_t;
  typedef logic signed [VARIANCE_WIDTH-1:0] variance_t;
  typedef logic signed [STEP_WIDTH-1:0] step_t;
  typedef logic signed [SUM_WIDTH-1:0] mean_sum_t;
  typedef logic [DEPTH_WIDTH-1:0] depth_t;
  typedef logic [OCTAVE_WIDTH-1:0] octaves_t;
  typedef logic signed [LEVEL_WIDTH-1:0] level_t;

  // Variance thresholds in units of 2^-12 signal units squared, mean in 2^-10 signal units
  typedef struct packed {
    moment_t enter;
    mean_magnitude_t mean;
    moment_t leave;
  } thresholds_t;

  localparam thresholds_t QPSK_THRESHOLDS = '{enter: 12'd819, mean: 9'd200, leave: 12'd1434};
  localparam thresholds_t PSK8_THRESHOLDS = '{enter: 12'd287, mean: 9'd130, leave: 12'd389};
  localparam thresholds_t QAM16_THRESHOLDS = '{enter: 12'd102, mean: 9'd130, leave: 12'd328};
  localparam thresholds_t QAM16_HIER_THRESHOLDS = '{
      enter: 12'd901,
      mean: 9'd100,
      leave: 12'd328
  };
  localparam thresholds_t QAM64_THRESHOLDS = '{enter: 12'd48, mean: 9'd48, leave: 12'd102};
  localparam thresholds_t QAM64_HIER_THRESHOLDS = '{enter: 12'd900, mean: 9'd48, leave: 12'd102};

  // Fractional steps of the thresholds above for the power target
  typedef struct packed {
    moment_t enter;
    moment_t leave;
    mean_magnitude_t mean_quarter;
    mean_magnitude_t mean_half;
    mean_magnitude_t mean_three_quarters;
  } fraction_thresholds_t;

  // Round T x 2^(1/2) for the variance and T x 2^(q/4), q = 1 to 3, for the mean, half up
  localparam fraction_thresholds_t QPSK_FRACTIONS = '{
      enter: 12'd1158,
      leave: 12'd2028,
      mean_quarter: 9'd238,
      mean_half: 9'd283,
      mean_three_quarters: 9'd336
  };
  localparam fraction_thresholds_t PSK8_FRACTIONS = '{
      enter: 12'd406,
      leave: 12'd550,
      mean_quarter: 9'd155,
      mean_half: 9'd184,
      mean_three_quarters: 9'd219
  };
  localparam fraction_thresholds_t QAM16_FRACTIONS = '{
      enter: 12'd144,
      leave: 12'd464,
      mean_quarter: 9'd155,
      mean_half: 9'd184,
      mean_three_quarters: 9'd219
  };
  localparam fraction_thresholds_t QAM16_HIER_FRACTIONS = '{
      enter: 12'd1274,
      leave: 12'd464,
      mean_quarter: 9'd119,
      mean_half: 9'd141,
      mean_three_quarters: 9'd168
  };
  localparam fraction_thresholds_t QAM64_FRACTIONS = '{
      enter: 12'd68,
      leave: 12'd144,
      mean_quarter: 9'd57,
      mean_half: 9'd68,
      mean_three_quarters: 9'd81
  };
  localparam fraction_thresholds_t QAM64_HIER_FRACTIONS = '{
      enter: 12'd1273,
      leave: 12'd144,
      mean_quarter: 9'd57,
      mean_half: 9'd68,
      mean_three_quarters: 9'd81
  };

  // Right shifts of the thresholds by the whole steps below unit energy
  typedef struct packed {
    logic [VARIANCE_DROP_WIDTH-1:0] variance;
    logic [MEAN_DROP_WIDTH-1:0] mean;
  } threshold_drop_t;

  localparam lock_ctx_t DEFAULT_CONTEXT = '{mean: '0, moment: '1, locked: 1'b0, count: '0};

  typedef struct packed {
    channel_t    channel;
    logic        tick;
    logic        blind;
    logic        hierarchical;
    logic        write;
    octaves_t    octaves;
    thresholds_t thresholds;
  } lock_info_t;

  logic [5:1] update;
  power_level_t below_s0;
  depth_t depth_s0;
  octaves_t octaves_s0;
  level_t level_s0;
  thresholds_t whole_s0;
  fraction_thresholds_t fractions_s0;
  thresholds_t thresholds_s0;
  threshold_drop_t drop_s0;
  lock_info_t info_s0;
  lock_info_t info[5:1];
  threshold_drop_t drop_s1;
  lock_info_t scaled_s1;
  lock_ctx_t ctx_s1;
  lock_ctx_t ctx[4:2];

  mean_magnitude_t mean_magnitude_s2;
  mean_square_t mean_square_s2;
  mean_square_t mean_square_s3;
  mean_magnitude_t mean_magnitude_s3;
  variance_t variance_s3;
  logic quiet_s3;
  logic settled_s3;
  logic loud_s3;
  phase_error_t dropped_s3;
  lock_error_t error_s3;
  error_magnitude_t magnitude_s3;
  square_t square_s3;

  logic quiet_s4;
  logic settled_s4;
  logic loud_s4;
  lock_error_t error_s4;
  square_t square_s4;
  lock_ctx_t next_s4;
  logic acquired_s4;
  logic lost_s4;
  // A step is at most 64 in magnitude, so its upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  step_t mean_step_s4;
  step_t moment_step_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acquiring_s4;
  mean_sum_t mean_sum_s4;

  lock_ctx_t next_s5;
  logic bank_write_s5;
  logic acquired_s5;
  logic lost_s5;

  // Pick the thresholds of the decision set in use before lock
  function automatic thresholds_t select_thresholds(input constellation_e constellation,
                                                    input logic hierarchical);
    unique case (constellation)
      CONST_8PSK: return PSK8_THRESHOLDS;
      CONST_16QAM: return hierarchical ? QAM16_HIER_THRESHOLDS : QAM16_THRESHOLDS;
      CONST_64QAM: return hierarchical ? QAM64_HIER_THRESHOLDS : QAM64_THRESHOLDS;
      default: return QPSK_THRESHOLDS;
    endcase
  endfunction

  function automatic fraction_thresholds_t select_fractions(input constellation_e constellation,
                                                            input logic hierarchical);
    unique case (constellation)
      CONST_8PSK: return PSK8_FRACTIONS;
      CONST_16QAM: return hierarchical ? QAM16_HIER_FRACTIONS : QAM16_FRACTIONS;
      CONST_64QAM: return hierarchical ? QAM64_HIER_FRACTIONS : QAM64_FRACTIONS;
      default: return QPSK_FRACTIONS;
    endcase
  endfunction

  // Scale only below unit energy. Above it the clipped error could never reach a raised
  // T_leave, and a locked channel would never lose its lock.
  assign below_s0 = power_level_below(detector_lock_gain_target_s0);

  // Split the level into whole octaves of amplitude for the error and up to three half octaves
  // of power for the thresholds. Thresholds scaled by the whole level would fall under the
  // floor of the second moment at the lowest targets.
  assign depth_s0 = depth_t'(-below_s0);
  assign octaves_s0 = octaves_t'(depth_s0 >> 2);
  assign level_s0 = -level_t'(depth_s0[1:0]);

  // Take the entries of the target's fraction of an octave
  assign whole_s0 = select_thresholds(
      detector_lock_constellation_s0, detector_lock_hierarchical_s0
  );
  assign fractions_s0 = select_fractions(
      detector_lock_constellation_s0, detector_lock_hierarchical_s0
  );

  always_comb begin
    thresholds_s0 = whole_s0;
    if (level_s0[0]) begin
      thresholds_s0.enter = fractions_s0.enter;
      thresholds_s0.leave = fractions_s0.leave;
    end
    unique case (level_s0[1:0])
      2'd1: thresholds_s0.mean = fractions_s0.mean_quarter;
      2'd2: thresholds_s0.mean = fractions_s0.mean_half;
      2'd3: thresholds_s0.mean = fractions_s0.mean_three_quarters;
      default: thresholds_s0.mean = whole_s0.mean;
    endcase
  end

  // Count the whole steps down, floor, as right shifts
  assign drop_s0 = '{
          variance: VARIANCE_DROP_WIDTH'(-(int'(level_s0) >>> 1)),
          mean: MEAN_DROP_WIDTH'(-(int'(level_s0) >>> 2))
      };

  assign info_s0 = '{
          channel: detector_lock_channel_s0,
          tick: detector_lock_symbol_count_s0[TICK_SHIFT-1:0] == '0,
          blind: detector_lock_blind_s0,
          hierarchical: detector_lock_hierarchical_s0,
          write: !detector_lock_hold_s0,
          octaves: octaves_s0,
          thresholds: thresholds_s0
      };

  // Read the channel's statistics
  jd_ctx_bank #(
      .WIDTH       ($bits(lock_ctx_t)),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLEAR_WORD  (DEFAULT_CONTEXT)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (detector_lock_symbol_s0),
      .owner_bank_read_channel (detector_lock_channel_s0),
      .bank_owner_read_data    (ctx_s1),
      .owner_bank_write        (bank_write_s5),
      .owner_bank_write_channel(info[5].channel),
      .owner_bank_write_data   (next_s5),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  assign lock_detector_locked_s1 = ctx_s1.locked;

  // Carry the pass fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update <= '0;
    end else begin
      update <= {update[4:1], detector_lock_symbol_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (detector_lock_symbol_s0) begin
      info[1] <= info_s0;
      drop_s1 <= drop_s0;
    end
  end

  // Shift the thresholds down by the whole steps
  always_comb begin
    scaled_s1 = info[1];
    scaled_s1.thresholds.enter = info[1].thresholds.enter >> drop_s1.variance;
    scaled_s1.thresholds.leave = info[1].thresholds.leave >> drop_s1.variance;
    scaled_s1.thresholds.mean = info[1].thresholds.mean >> drop_s1.mean;
  end

  always_ff @(posedge clk) begin
    if (update[1]) begin
      info[2] <= scaled_s1;
    end
  end

  for (genvar stage = 3; stage <= 5; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (update[stage-1]) begin
        info[stage] <= info[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update[1]) begin
      ctx[2] <= ctx_s1;
    end
    if (update[2]) begin
      ctx[3] <= ctx[2];
      mean_square_s3 <= mean_square_s2;
      mean_magnitude_s3 <= mean_magnitude_s2;
    end
    if (update[3]) begin
      ctx[4] <= ctx[3];
    end
  end

  // Square the mean of the previous symbols
  assign mean_magnitude_s2 = ctx[2].mean[LOCK_MEAN_WIDTH-1] ? mean_magnitude_t'(-ctx[2].mean)
      : mean_magnitude_t'(ctx[2].mean);
  assign mean_square_s2 = mean_magnitude_s2 * mean_magnitude_s2;

  // Compare the variance and the mean of the previous symbols with the thresholds
  assign variance_s3 = variance_t'(ctx[3].moment) - variance_t'(mean_square_s3 >> SQUARE_SHIFT);
  assign quiet_s3 = (variance_s3 < variance_t'(info[3].thresholds.enter))
      && (mean_magnitude_s3 < info[3].thresholds.mean);
  assign loud_s3 = variance_s3 >= variance_t'(info[3].thresholds.leave);

  // Call a quiet word settled under a full decision set, or after four quiet ticks of the
  // hierarchical or nested set, whose wide thresholds pass a loop that still turns
  assign settled_s3 = quiet_s3 && (!(info[3].hierarchical && !ctx[3].locked)
      || ctx[3].count[SETTLED_COUNT_BIT]);

  // Bring this symbol's error to unit energy by the whole octaves, clip it and square it
  always_comb begin
    unique case (info[3].octaves)
      2'd1: dropped_s3 = detector_lock_error_s3 >>> (ERROR_DROP - 1);
      2'd2: dropped_s3 = detector_lock_error_s3;
      default: dropped_s3 = detector_lock_error_s3 >>> ERROR_DROP;
    endcase
  end

  always_comb begin
    error_s3 = lock_error_t'(dropped_s3);
    if (dropped_s3 > phase_error_t'(ERROR_LIMIT)) begin
      error_s3 = lock_error_t'(ERROR_LIMIT);
    end else if (dropped_s3 < phase_error_t'(-ERROR_LIMIT)) begin
      error_s3 = lock_error_t'(-ERROR_LIMIT);
    end
  end

  assign magnitude_s3 = error_s3[ERROR_WIDTH-1] ? error_magnitude_t'(-error_s3)
      : error_magnitude_t'(error_s3);
  assign square_s3 = magnitude_s3 * magnitude_s3;

  always_ff @(posedge clk) begin
    if (update[3]) begin
      quiet_s4 <= quiet_s3;
      settled_s4 <= settled_s3;
      loud_s4 <= loud_s3;
      error_s4 <= error_s3;
      square_s4 <= square_s3;
    end
  end

  // Hand on the judgement of every pass's word as read, whether or not the pass writes it
  assign lock_detector_settled_s4 = settled_s4;

  // Move the lock state
  always_comb begin
    next_s4 = ctx[4];
    acquired_s4 = 1'b0;
    lost_s4 = 1'b0;
    // Count loud ticks only, so that a short noise burst cannot reach the loss
    if (ctx[4].locked) begin
      if (!loud_s4) begin
        next_s4.count = '0;
      end else if (info[4].tick) begin
        if (ctx[4].count == LOCK_COUNT_WIDTH'(LOSS_TICKS - 1)) begin
          next_s4.locked = 1'b0;
          next_s4.count = '0;
          lost_s4 = 1'b1;
        end else begin
          next_s4.count = ctx[4].count + 1'b1;
        end
      end
    end else if (!quiet_s4) begin
      next_s4.count = '0;
    end else if (info[4].tick) begin
      if (ctx[4].count == LOCK_COUNT_WIDTH'(LOCK_TICKS - 1)) begin
        next_s4.locked = 1'b1;
        next_s4.count = '0;
        acquired_s4 = 1'b1;
      end else begin
        next_s4.count = ctx[4].count + 1'b1;
      end
    end

    // Smooth the mean and the second moment, rounding half up
    acquiring_s4 = info[4].hierarchical && !ctx[4].locked;
    if (acquiring_s4) begin
      mean_step_s4 = ((step_t'(error_s4) <<< MEAN_SHIFT) - step_t'(ctx[4].mean)
          + step_t'(1 << (ACQUISITION_SHIFT - 1))) >>> ACQUISITION_SHIFT;
    end else begin
      mean_step_s4 = ((step_t'(error_s4) <<< MEAN_SHIFT) - step_t'(ctx[4].mean)
          + step_t'(1 << (SMOOTHING_SHIFT - 1))) >>> SMOOTHING_SHIFT;
    end
    moment_step_s4 = ((step_t'(square_s4) <<< MOMENT_SHIFT) - step_t'(ctx[4].moment)
        + step_t'(1 << (SMOOTHING_SHIFT - 1))) >>> SMOOTHING_SHIFT;

    // Saturate the mean at its range
    mean_sum_s4 = mean_sum_t'(ctx[4].mean) + mean_sum_t'(mean_step_s4);
    if (mean_sum_s4 > mean_sum_t'(MEAN_LIMIT)) begin
      next_s4.mean = LOCK_MEAN_WIDTH'(MEAN_LIMIT);
    end else if (mean_sum_s4 < mean_sum_t'(-MEAN_LIMIT)) begin
      next_s4.mean = LOCK_MEAN_WIDTH'(-MEAN_LIMIT);
    end else begin
      next_s4.mean = LOCK_MEAN_WIDTH'(mean_sum_s4);
    end
    next_s4.moment = ctx[4].moment + LOCK_MOMENT_WIDTH'(moment_step_s4);

    // Restart the averages when the decision set changes, because the old variance belongs to the
    // other set and would otherwise undo the change within a few symbols
    if (acquired_s4) begin
      next_s4.mean   = '0;
      next_s4.moment = '0;
    end else if (lost_s4) begin
      next_s4.mean   = '0;
      next_s4.moment = '1;
    end

    // Hold a blind channel at the default state
    if (info[4].blind) begin
      next_s4 = DEFAULT_CONTEXT;
      acquired_s4 = 1'b0;
      lost_s4 = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update[4]) begin
      next_s5 <= next_s4;
      acquired_s5 <= acquired_s4 && info[4].write;
      lost_s5 <= lost_s4 && info[4].write;
    end
  end

  assign bank_write_s5 = update[5] && info[5].write;

  assign lock_registers_event_s5 = '{
          valid: update[5] && (acquired_s5 || lost_s5),
          channel: info[5].channel,
          acquired: acquired_s5,
          lost: lost_s5
      };

endmodule
