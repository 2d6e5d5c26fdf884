// Demodulator shared definitions
package jd_pkg;

  // ---------------------------------------------------------------------------
  // Channels and ports
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CHANNELS = 64;
  localparam int unsigned CHANNEL_WIDTH = 6;
  localparam int unsigned SAMPLE_WIDTH = 16;
  localparam int unsigned IN_TDATA_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned LLR_WIDTH = 6;
  localparam int unsigned LLR_COUNT = 6;
  localparam int unsigned HARD_WIDTH = 6;
  localparam int unsigned OUT_TDATA_WIDTH = 48;
  localparam int unsigned OUT_TUSER_WIDTH = 9;
  localparam int unsigned AXIL_ADDR_WIDTH = 14;
  localparam int unsigned AXIL_DATA_WIDTH = 32;
  localparam int unsigned AXIL_STRB_WIDTH = AXIL_DATA_WIDTH / 8;

  typedef logic [CHANNEL_WIDTH-1:0] channel_t;

  // Input sample, Q1.15, I in the low half as on TDATA
  typedef logic signed [SAMPLE_WIDTH-1:0] sample_word_t;
  typedef struct packed {
    sample_word_t q;
    sample_word_t i;
  } sample_t;

  // Internal signal word, Q4.12, unit symbol energy at the derotator output
  localparam int unsigned SIGNAL_WIDTH = 16;
  localparam int unsigned SIGNAL_FRAC_BITS = 12;
  typedef logic signed [SIGNAL_WIDTH-1:0] signal_t;
  typedef struct packed {
    signal_t q;
    signal_t i;
  } complex_t;

  // ---------------------------------------------------------------------------
  // Scheduling and deferred updates
  // ---------------------------------------------------------------------------

  // Same-channel issue spacing in cycles
  localparam int unsigned MIN_SPACING = 4;

  // Loop delay D in symbols and the error queue it implies
  localparam int unsigned LOOP_DELAY = 3;
  localparam int unsigned ERROR_SLOTS = LOOP_DELAY + 1;
  localparam int unsigned ERROR_SLOT_WIDTH = $clog2(ERROR_SLOTS);

  // Per-channel pass counters. The sample count is used modulo 64 (commit record) and
  // 32 (gain slot), the symbol count modulo 64 by the lock detector's ticks.
  localparam int unsigned SAMPLE_COUNT_WIDTH = 6;
  localparam int unsigned SYMBOL_COUNT_WIDTH = 6;
  typedef logic [SAMPLE_COUNT_WIDTH-1:0] sample_count_t;
  typedef logic [SYMBOL_COUNT_WIDTH-1:0] symbol_count_t;

  // Issue-to-egress latency of a pass (gain 6, timing 12, symbol and output
  // sections 42). Every context write of a pass lands before it retires.
  localparam int unsigned PASS_LATENCY = 60;

  // Egress FIFO depth, which is also the credit count. It must exceed
  // PASS_LATENCY because every pass holds a credit from issue to retire.
  localparam int unsigned EGRESS_DEPTH = 128;

  // Channel restart. The clear goes out in a cycle that issues no pass, so
  // every bank and queue finds a free write cycle for its wipe at the latest
  // CONTEXT_WRITE_LATEST cycles later, a bound on the issue-to-write offset of
  // every owner (44 at the hold buffer's bank). A waiting restart forces such a cycle after CLEAR_WAIT_LIMIT cycles,
  // and no other clear follows within CLEAR_SPAN cycles.
  localparam int unsigned CLEAR_WAIT_LIMIT = 16;
  localparam int unsigned CLEAR_SPAN = 48;
  localparam int unsigned CONTEXT_WRITE_LATEST = 45;

  // ---------------------------------------------------------------------------
  // Constellations, detectors and loop gains
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CONST_QPSK  = 2'd0,
    CONST_8PSK  = 2'd1,
    CONST_16QAM = 2'd2,
    CONST_64QAM = 2'd3
  } constellation_e;

  typedef enum logic [2:0] {
    MODE_BLIND = 3'd0,
    MODE_QPSK  = 3'd1,
    MODE_8PSK  = 3'd2,
    MODE_16QAM = 3'd3,
    MODE_64QAM = 3'd4
  } constellation_mode_e;

  // Constellation of an announced mode, QPSK for blind and the unused codes
  function automatic constellation_e mode_constellation(input constellation_mode_e mode);
    unique case (mode)
      MODE_8PSK: return CONST_8PSK;
      MODE_16QAM: return CONST_16QAM;
      MODE_64QAM: return CONST_64QAM;
      default: return CONST_QPSK;
    endcase
  endfunction

  function automatic logic mode_announced(input constellation_mode_e mode);
    return (mode == MODE_QPSK) || (mode == MODE_8PSK) || (mode == MODE_16QAM)
        || (mode == MODE_64QAM);
  endfunction

  // Tell an announced 16-QAM or 64-QAM mode that decides hierarchically or nested before lock
  function automatic logic mode_acquisition_set(input constellation_mode_e mode,
                                                input logic hierarchical);
    return hierarchical && ((mode == MODE_16QAM) || (mode == MODE_64QAM));
  endfunction

  typedef enum logic [2:0] {
    DETECTOR_E1 = 3'd0,
    DETECTOR_E2 = 3'd1,
    DETECTOR_E3 = 3'd2,
    DETECTOR_E4 = 3'd3,
    DETECTOR_E5 = 3'd4
  } detector_e;

  // Decision set handed to the phase detector
  typedef enum logic [1:0] {
    DECISION_FULL         = 2'd0,
    DECISION_HIERARCHICAL = 2'd1,
    DECISION_BLIND        = 2'd2,
    DECISION_PILOT        = 2'd3
  } decision_mode_e;

  // Power target in half octaves
  // The target is log2 of the mean power in Q3.5, so 16 LSBs make a half octave. The sum is
  // formed in 9 bits, so a target of 120 to 127 rounds to 8 and never wraps.
  localparam int unsigned POWER_TARGET_WIDTH = 8;
  localparam int unsigned POWER_LEVEL_WIDTH = 5;
  typedef logic signed [POWER_LEVEL_WIDTH-1:0] power_level_t;

  // Round to half octaves, ties up, -8 to 8
  function automatic power_level_t power_level(input logic [POWER_TARGET_WIDTH-1:0] target);
    logic signed [POWER_TARGET_WIDTH:0] rounded;
    rounded = (POWER_TARGET_WIDTH + 1)'(signed'(target)) + (POWER_TARGET_WIDTH + 1)'(8);
    rounded = rounded >>> 4;
    return power_level_t'(rounded);
  endfunction

  // Keep only the levels below unit energy
  function automatic power_level_t power_level_below(input logic [POWER_TARGET_WIDTH-1:0] target);
    power_level_t level;
    level = power_level(target);
    return level[POWER_LEVEL_WIDTH-1] ? level : '0;
  endfunction

  // Loop gain of mantissa times 2^-exponent
  localparam int unsigned GAIN_MANTISSA_WIDTH = 3;
  localparam int unsigned GAIN_EXPONENT_WIDTH = 5;
  typedef struct packed {
    logic [GAIN_MANTISSA_WIDTH-1:0] mantissa;
    logic [GAIN_EXPONENT_WIDTH-1:0] exponent;
  } loop_gain_t;

  // ---------------------------------------------------------------------------
  // Channel configuration (shadow, active and the issued pass)
  // ---------------------------------------------------------------------------
  localparam int unsigned GAIN_WIDTH = 16;
  localparam int unsigned GAIN_FRAC_BITS = 12;
  typedef logic [GAIN_WIDTH-1:0] gain_t;

  // I/Q corrector controls, adaptation gain 2^-(IQ_RATE_BASE_SHIFT + rate)
  localparam int unsigned IQ_RATE_WIDTH = 2;
  localparam int unsigned IQ_RATE_BASE_SHIFT = 2;

  // I/Q corrector coefficient, each part in units of 2^-14
  localparam int unsigned IQ_COEFF_WIDTH = 13;
  localparam int unsigned IQ_COEFF_FRAC_BITS = 14;
  localparam int unsigned IQ_INCREMENT_WIDTH = 8;
  localparam int unsigned IQ_INCREMENT_LIMIT = 127;
  localparam int unsigned IQ_SUM_WIDTH = 13;
  localparam int unsigned IQ_SUM_LIMIT = 4095;
  localparam int unsigned IQ_PAIR_WIDTH = 3;
  localparam int unsigned IQ_PRODUCT_SHIFT = 9;
  localparam int unsigned IQ_CORDIC_WIDTH = 21;
  localparam int unsigned IQ_CORDIC_STEPS = 10;
  typedef logic signed [IQ_COEFF_WIDTH-1:0] iq_coeff_word_t;
  typedef struct packed {
    iq_coeff_word_t q;
    iq_coeff_word_t i;
  } iq_coeff_t;
  typedef logic signed [IQ_INCREMENT_WIDTH-1:0] iq_increment_word_t;
  typedef struct packed {
    iq_increment_word_t q;
    iq_increment_word_t i;
  } iq_increment_t;

  typedef struct packed {
    logic                     iq_enable;
    logic                     iq_hold;
    logic [IQ_RATE_WIDTH-1:0] iq_rate;
    constellation_mode_e      constellation_mode;
    detector_e                detector;
    logic                     hierarchical;
    logic [2:0]               frame_miss_limit;
    logic [1:0]               freq_blocks_log2;
    logic                     gain_freeze;
    loop_gain_t               phase_alpha;
    loop_gain_t               phase_beta;
    loop_gain_t               timing_alpha;
    loop_gain_t               timing_beta;
    gain_t                    gain_initial;
    logic [7:0]               gain_target;
    logic [2:0]               gain_block_code;
  } chan_config_t;

  localparam chan_config_t CONFIG_RESET = '{
      iq_enable: 1'b0,
      iq_hold: 1'b0,
      iq_rate: '0,
      constellation_mode: MODE_QPSK,
      detector: DETECTOR_E3,
      hierarchical: 1'b0,
      frame_miss_limit: 3'd3,
      freq_blocks_log2: 2'd0,
      gain_freeze: 1'b0,
      phase_alpha: '{mantissa: 3'd1, exponent: 5'd6},
      phase_beta: '{mantissa: 3'd1, exponent: 5'd14},
      timing_alpha: '{mantissa: 3'd1, exponent: 5'd7},
      timing_beta: '{mantissa: 3'd1, exponent: 5'd16},
      gain_initial: 16'h1000,
      gain_target: 8'd0,
      gain_block_code: 3'd2
  };

  // ---------------------------------------------------------------------------
  // Pass bundles between sections
  // ---------------------------------------------------------------------------

  // Configuration fields that each section hands on. Gain control takes the
  // initial gain, timing recovery the timing loop gains, the derotator the
  // phase loop gains and frame sync its miss limit and frequency blocks. The
  // gain target, block code and freeze go on to the SNR unit, which returns
  // them to gain control with its power measurement.
  typedef struct packed {
    logic                     iq_enable;
    logic                     iq_hold;
    logic [IQ_RATE_WIDTH-1:0] iq_rate;
    constellation_mode_e      constellation_mode;
    detector_e                detector;
    logic                     hierarchical;
    logic [2:0]               frame_miss_limit;
    logic [1:0]               freq_blocks_log2;
    logic                     gain_freeze;
    loop_gain_t               phase_alpha;
    loop_gain_t               phase_beta;
    loop_gain_t               timing_alpha;
    loop_gain_t               timing_beta;
    logic [7:0]               gain_target;
    logic [2:0]               gain_block_code;
  } gained_config_t;

  typedef struct packed {
    logic                     iq_enable;
    logic                     iq_hold;
    logic [IQ_RATE_WIDTH-1:0] iq_rate;
    constellation_mode_e      constellation_mode;
    detector_e                detector;
    logic                     hierarchical;
    logic [2:0]               frame_miss_limit;
    logic [1:0]               freq_blocks_log2;
    logic                     gain_freeze;
    loop_gain_t               phase_alpha;
    loop_gain_t               phase_beta;
    logic [7:0]               gain_target;
    logic [2:0]               gain_block_code;
  } symbol_config_t;

  typedef struct packed {
    constellation_mode_e constellation_mode;
    detector_e           detector;
    logic                hierarchical;
    logic                gain_freeze;
    logic [7:0]          gain_target;
    logic [2:0]          gain_block_code;
  } rotated_config_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Drop the initial gain after gain control
  function automatic gained_config_t gained_config(input chan_config_t configuration);
    gained_config_t trimmed;
    trimmed.iq_enable = configuration.iq_enable;
    trimmed.iq_hold = configuration.iq_hold;
    trimmed.iq_rate = configuration.iq_rate;
    trimmed.constellation_mode = configuration.constellation_mode;
    trimmed.detector = configuration.detector;
    trimmed.hierarchical = configuration.hierarchical;
    trimmed.frame_miss_limit = configuration.frame_miss_limit;
    trimmed.freq_blocks_log2 = configuration.freq_blocks_log2;
    trimmed.gain_freeze = configuration.gain_freeze;
    trimmed.phase_alpha = configuration.phase_alpha;
    trimmed.phase_beta = configuration.phase_beta;
    trimmed.timing_alpha = configuration.timing_alpha;
    trimmed.timing_beta = configuration.timing_beta;
    trimmed.gain_target = configuration.gain_target;
    trimmed.gain_block_code = configuration.gain_block_code;
    return trimmed;
  endfunction

  // Drop the timing loop gains after timing recovery
  function automatic symbol_config_t symbol_config(input gained_config_t configuration);
    symbol_config_t trimmed;
    trimmed.iq_enable = configuration.iq_enable;
    trimmed.iq_hold = configuration.iq_hold;
    trimmed.iq_rate = configuration.iq_rate;
    trimmed.constellation_mode = configuration.constellation_mode;
    trimmed.detector = configuration.detector;
    trimmed.hierarchical = configuration.hierarchical;
    trimmed.frame_miss_limit = configuration.frame_miss_limit;
    trimmed.freq_blocks_log2 = configuration.freq_blocks_log2;
    trimmed.gain_freeze = configuration.gain_freeze;
    trimmed.phase_alpha = configuration.phase_alpha;
    trimmed.phase_beta = configuration.phase_beta;
    trimmed.gain_target = configuration.gain_target;
    trimmed.gain_block_code = configuration.gain_block_code;
    return trimmed;
  endfunction

  // Drop the phase loop gains and the frame sync fields after the derotator
  function automatic rotated_config_t rotated_config(input symbol_config_t configuration);
    rotated_config_t trimmed;
    trimmed.constellation_mode = configuration.constellation_mode;
    trimmed.detector = configuration.detector;
    trimmed.hierarchical = configuration.hierarchical;
    trimmed.gain_freeze = configuration.gain_freeze;
    trimmed.gain_target = configuration.gain_target;
    trimmed.gain_block_code = configuration.gain_block_code;
    return trimmed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ingress to gain control
  typedef struct packed {
    logic            valid;
    logic            drain;
    channel_t        channel;
    sample_count_t   sample_count;
    logic            loop_hold;
    logic            commit_pending;
    logic            fresh;
    chan_config_t    configuration;
    sample_t sample;
  } issue_pass_t;

  // Gain control to timing recovery
  typedef struct packed {
    logic             valid;
    logic             drain;
    channel_t         channel;
    sample_count_t    sample_count;
    logic             loop_hold;
    logic             commit_pending;
    gained_config_t   configuration;
    complex_t sample;
  } gained_pass_t;

  // Timing recovery to the symbol section
  typedef struct packed {
    logic           valid;
    logic           drain;
    logic           strobe;
    channel_t       channel;
    sample_count_t  sample_count;
    symbol_count_t  symbol_count;
    logic           loop_hold;
    logic           commit_pending;
    symbol_config_t configuration;
    complex_t       symbol;
  } symbol_pass_t;

  // Frame position of a symbol, from frame sync
  localparam int unsigned PILOT_LENGTH = 36;
  localparam int unsigned PAYLOAD_LENGTH = 1440;
  localparam int unsigned FRAME_LENGTH = PILOT_LENGTH + PAYLOAD_LENGTH;
  localparam int unsigned FRAME_COUNT_WIDTH = $clog2(FRAME_LENGTH);
  localparam int unsigned ROTATION_WIDTH = 3;

  typedef struct packed {
    logic                         frame_lock;
    logic                         frame_start;
    logic                         pilot;
    logic                         first_payload;
    logic [1:0]                   pilot_label;
    logic [FRAME_COUNT_WIDTH-1:0] frame_position;
    logic [ROTATION_WIDTH-1:0]    slip;
    logic                         class_window;
    logic                         coast;
    logic                         class_applied;
    constellation_e               class_constellation;
  } frame_flags_t;

  // Derotator output, also the input of every unit that follows it in the
  // symbol section (phase detector, frequency estimator, SNR)
  localparam int unsigned DEROTATOR_LATENCY = 10;
  typedef struct packed {
    logic            valid;
    logic            drain;
    logic            strobe;
    channel_t        channel;
    sample_count_t   sample_count;
    symbol_count_t   symbol_count;
    logic            loop_hold;
    logic            commit_pending;
    rotated_config_t configuration;
    complex_t        symbol;
  } rotated_pass_t;

  // Symbol section to output section
  localparam int unsigned LLR_SCALE_WIDTH = 16;
  typedef logic [LLR_SCALE_WIDTH-1:0] llr_scale_t;

  typedef struct packed {
    logic           valid;
    logic           drain;
    logic           strobe;
    channel_t       channel;
    symbol_count_t  symbol_count;
    complex_t       symbol;
    frame_flags_t   frame;
    logic           phase_lock;
    constellation_e constellation;
    llr_scale_t     llr_scale;
  } output_pass_t;

  // Output section to egress
  typedef struct packed {
    logic [5:0]                          reserved;
    logic [HARD_WIDTH-1:0]               hard;
    logic [LLR_COUNT-1:0][LLR_WIDTH-1:0] llr;
  } out_tdata_t;

  typedef struct packed {
    logic [ROTATION_WIDTH-1:0] slip;
    logic                      frame_lock;
    logic                      phase_lock;
    constellation_e            constellation;
    logic                      pilot;
    logic                      frame_start;
  } out_tuser_t;

  typedef struct packed {
    channel_t   tdest;
    out_tuser_t tuser;
    out_tdata_t tdata;
  } egress_beat_t;

  // Every pass retires at the egress, with or without a beat
  typedef struct packed {
    logic         retire;
    logic         beat_valid;
    egress_beat_t beat;
  } egress_entry_t;

  // Channel-wide clear after a restart, once no pass of the channel is in flight
  typedef struct packed {
    logic     valid;
    channel_t channel;
  } channel_clear_t;

  // Timing hold of the symbol two after a frame pass, from the frame sync
  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     parity;
    logic     hold;
  } timing_hold_write_t;

  // ---------------------------------------------------------------------------
  // Status and events toward the registers
  // ---------------------------------------------------------------------------
  localparam int unsigned PHASE_WIDTH = 24;
  typedef logic [PHASE_WIDTH-1:0] phase_t;

  typedef struct packed {
    logic     valid;
    channel_t channel;
    gain_t    gain;
  } agc_status_t;

  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     strobe;
  } timing_status_t;

  localparam int unsigned FREQ_STATUS_WIDTH = 32;
  localparam int unsigned PHASE_ERROR_WIDTH = 10;
  typedef logic signed [PHASE_ERROR_WIDTH-1:0] phase_error_t;
  // Phase loop's queue word, the error word clamped to a symmetric range
  localparam int unsigned LOOP_ERROR_WIDTH = 9;
  localparam int unsigned LOOP_ERROR_LIMIT = 255;
  typedef logic signed [LOOP_ERROR_WIDTH-1:0] loop_error_t;

  typedef struct packed {
    logic                                valid;
    channel_t                            channel;
    logic                                loop_hold;
    phase_error_t                        error;
    logic signed [FREQ_STATUS_WIDTH-1:0] freq;
  } phase_status_t;

  typedef struct packed {
    logic                      valid;
    channel_t                  channel;
    logic                      frame_lock;
    logic [ROTATION_WIDTH-1:0] rotation;
    logic                      lock_acquired;
    logic                      lock_lost;
    logic                      slip;
    logic                      correction;
  } frame_status_t;

  localparam int unsigned NOISE_WIDTH = 16;
  typedef struct packed {
    logic                   valid;
    channel_t               channel;
    logic [NOISE_WIDTH-1:0] noise;
    llr_scale_t             llr_scale;
  } snr_status_t;

  typedef struct packed {
    logic           valid;
    channel_t       channel;
    constellation_e constellation;
    logic           hold_filled;
  } output_status_t;

  // Classifier verdict at the end of a blind channel's window
  typedef struct packed {
    logic           valid;
    channel_t       channel;
    logic           change;
    logic           ambiguous;
    constellation_e constellation;
  } class_event_t;

  // Status row of one channel in the register block's status RAM
  localparam int unsigned HALF_COUNT_WIDTH = 16;
  typedef logic [HALF_COUNT_WIDTH-1:0] half_count_t;
  typedef struct packed {
    half_count_t                  corrections;
    logic [31:0]                  symbol_count;
    half_count_t                  slips;
    half_count_t                  lock_losses;
    half_count_t                  class_changes;
    half_count_t                  ambiguous_frames;
    logic [31:0]                  scurve_sum;
    logic [31:0]                  scurve_count;
    logic                         frame_lock;
    logic                         phase_lock;
    constellation_e               constellation;
    logic [ROTATION_WIDTH-1:0]    rotation;
    logic                         hold_filled;
    logic                         winner_found;
    constellation_e               class_constellation;
    logic [NOISE_WIDTH-1:0]       noise;
    llr_scale_t                   llr_scale;
    logic [FREQ_STATUS_WIDTH-1:0] freq;
    gain_t                        gain;
    iq_coeff_t                    iq_coeff;
  } status_row_t;

  // Event bits of the EVENT register
  localparam int unsigned EVENT_WIDTH = 8;
  localparam int unsigned EVENT_FRAME_LOCK_ACQUIRED = 0;
  localparam int unsigned EVENT_FRAME_LOCK_LOST = 1;
  localparam int unsigned EVENT_PHASE_LOCK_LOST = 2;
  localparam int unsigned EVENT_SLIP = 3;
  localparam int unsigned EVENT_CONSTELLATION_CHANGE = 4;
  localparam int unsigned EVENT_AMBIGUITY = 5;
  localparam int unsigned EVENT_FALSE_LOCK_CORRECTION = 6;
  localparam int unsigned EVENT_IQ_CLAMP = 7;
  typedef logic [EVENT_WIDTH-1:0] event_bits_t;

  // Configuration read of the ingress at issue, answered in the next cycle
  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     copy;
  } config_read_t;

  // Deferred-update writes from producers to the slots of their consumers
  typedef struct packed {
    logic          valid;
    channel_t      channel;
    symbol_count_t symbol_count;
    loop_error_t   error;
  } phase_error_write_t;

  localparam int unsigned FREQ_WIDTH = 32;
  localparam int unsigned PHASE_STEP_WIDTH = 5;
  localparam int unsigned ROTATION_STEP_WIDTH = 4;
  typedef logic signed [FREQ_WIDTH-1:0] freq_t;

  // Derotator update slot: a phase step in steps of 11.25 degrees, the apply
  // of a frequency handoff, or the real part of a coefficient increment
  localparam int unsigned UPDATE_PAYLOAD_WIDTH = IQ_INCREMENT_WIDTH;
  typedef enum logic [1:0] {
    UPDATE_PHASE_STEP = 2'd0,
    UPDATE_HANDOFF    = 2'd1,
    UPDATE_INCREMENT  = 2'd2
  } update_kind_e;
  typedef struct packed {
    update_kind_e                    kind;
    logic [UPDATE_PAYLOAD_WIDTH-1:0] payload;
  } update_value_t;

  // Frame sync to the derotator's update slot, applied at the symbol of apply_count.
  // An increment also writes its imaginary part into the update store.
  typedef struct packed {
    logic               valid;
    channel_t           channel;
    symbol_count_t      apply_count;
    update_value_t      value;
    iq_increment_word_t increment_q;
  } update_write_t;

  // Decision-error sign pair of one symbol, phase detector to frame sync at Y12
  typedef logic signed [IQ_PAIR_WIDTH-1:0] iq_pair_t;
  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     locked;
    iq_pair_t pair_re;
    iq_pair_t pair_im;
  } iq_signs_t;

  // Coefficient used by a symbol pass and its clamp event, derotator to registers
  typedef struct packed {
    logic      valid;
    channel_t  channel;
    iq_coeff_t coeff;
    logic      clamp;
  } derotator_status_t;

  // Frequency residual for the phase loop's integrator, into the update store
  typedef struct packed {
    logic     valid;
    channel_t channel;
    freq_t    freq;
  } freq_handoff_write_t;

  localparam int unsigned POWER_WIDTH = 18;
  typedef struct packed {
    logic                         valid;
    channel_t                     channel;
    sample_count_t                sample_count;
    logic                         gain_freeze;
    logic [7:0]                   gain_target;
    logic [2:0]                   gain_block_code;
    logic                         frame_lock;
    logic [FRAME_COUNT_WIDTH-1:0] frame_position;
    logic [POWER_WIDTH-1:0]       power;
  } power_measure_t;

  // Commit timing request from frame sync, applied by the ingress
  // The lead covers the frame-start pass's latency to frame sync at the
  // four-cycle spacing plus the nine samples that can wait in the ingress.
  localparam int unsigned COMMIT_LEAD_SAMPLES = 32;
  typedef struct packed {
    logic          valid;
    channel_t      channel;
    sample_count_t apply_count;
  } commit_request_t;

  // Ingress commit record per channel
  // The count keeps six bits, enough to tell a stale request (up to 31 samples
  // before the last apply) from a fresh one inside a 32-sample window.
  localparam int unsigned COMMIT_COUNT_WIDTH = $clog2(COMMIT_LEAD_SAMPLES) + 1;
  localparam int unsigned COMMIT_WINDOW_SAMPLES = 1 << (COMMIT_COUNT_WIDTH - 1);
  typedef logic [COMMIT_COUNT_WIDTH-1:0] commit_count_t;
  // A restarted channel's record stays FRESH until its first sample is queued
  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_SCHEDULED,
    COMMIT_WINDOW,
    COMMIT_FRESH
  } commit_state_e;
  typedef struct packed {
    commit_state_e state;
    commit_count_t count;
  } commit_record_t;

  // ---------------------------------------------------------------------------
  // Context banks, bits per channel
  // Each section below is owned by one unit and changed only with it. The
  // budgets split the 640-bit limit and give each owner the bits of its
  // fields, with the sample and symbol counts at six bits.
  // ---------------------------------------------------------------------------
  localparam int unsigned INGRESS_CONTEXT_BUDGET = 14;
  localparam int unsigned AGC_CONTEXT_BUDGET = 56;
  localparam int unsigned TIMING_CONTEXT_BUDGET = 172;
  localparam int unsigned DEROTATOR_CONTEXT_BUDGET = 140;
  localparam int unsigned LOCK_CONTEXT_BUDGET = 26;
  localparam int unsigned FRAME_CONTEXT_BUDGET = 72;
  localparam int unsigned OUTPUT_CONTEXT_BUDGET = 40;
  localparam int unsigned UNION_CONTEXT_BUDGET = 120;

  // Ingress
  localparam int unsigned INGRESS_CONTEXT_BITS = SAMPLE_COUNT_WIDTH + $bits(commit_record_t);

  // Gain control
  localparam int unsigned AGC_LATENCY = 6;
  localparam int unsigned GAIN_LEAD_SAMPLES = 16;
  localparam int unsigned AGC_LOG_WIDTH = 10;
  localparam int unsigned AGC_LOG_FRAC_BITS = 7;
  localparam int unsigned AGC_STEP_WIDTH = 6;
  localparam int unsigned AGC_SLOT_COUNT_WIDTH = 5;
  localparam int unsigned AGC_POWER_WIDTH = 11;
  localparam int unsigned AGC_PILOT_POWER_WIDTH = 15;
  localparam int unsigned AGC_ACCUMULATOR_WIDTH = 22;
  localparam int unsigned AGC_BLOCK_COUNT_WIDTH = 11;
  typedef logic signed [AGC_LOG_WIDTH-1:0] agc_log_gain_t;
  typedef logic signed [AGC_STEP_WIDTH-1:0] agc_step_t;
  typedef struct packed {agc_log_gain_t log_gain;} agc_gain_ctx_t;
  typedef struct packed {
    logic      coarse;
    agc_step_t step;
  } agc_slot_step_t;
  typedef struct packed {
    agc_slot_step_t                  step;
    logic [AGC_SLOT_COUNT_WIDTH-1:0] apply_count;
    logic                            pending;
  } agc_slot_ctx_t;
  typedef struct packed {
    logic [AGC_BLOCK_COUNT_WIDTH-1:0] block_count;
    logic [AGC_ACCUMULATOR_WIDTH-1:0] accumulator;
  } agc_power_ctx_t;

  // Pilot step under frame lock
  // The vote state sits in the top bit of each power bank field at frame
  // positions 0 to 35, which no block reaches because a locked block is at
  // most 1024 symbols long.
  localparam int unsigned GAIN_VOTE_LAST = 3;
  localparam int unsigned GAIN_PILOT_FIRST = 4;
  localparam int unsigned GAIN_PILOT_LAST = 19;
  localparam int unsigned GAIN_IDLE_LAST = PILOT_LENGTH - 1;
  localparam int unsigned GAIN_VOTES_NEEDED = 3;
  localparam int unsigned GAIN_VOTE_MARGIN = 128;
  localparam int unsigned GAIN_PILOT_DEAD_BAND = 62;
  localparam int unsigned GAIN_COARSE_SHIFT = 3;
  localparam int unsigned GAIN_LOCKED_BLOCK_CODE_MAX = 6;
  localparam int unsigned AGC_GAIN_BANK_BITS = $bits(agc_gain_ctx_t);
  localparam int unsigned AGC_GAIN_SLOT_BITS = $bits(agc_slot_ctx_t);
  localparam int unsigned AGC_POWER_BANK_BITS = $bits(agc_power_ctx_t);
  localparam int unsigned AGC_CONTEXT_BITS = AGC_GAIN_BANK_BITS + AGC_GAIN_SLOT_BITS
      + AGC_POWER_BANK_BITS;

  // Timing recovery
  localparam int unsigned TIMING_LATENCY = 12;
  localparam int unsigned NCO_WIDTH = 32;
  localparam int unsigned TIMING_INTEGRATOR_WIDTH = 21;
  localparam int unsigned TIMING_ERROR_WIDTH = 7;
  localparam int unsigned HISTORY_WIDTH = 9;
  localparam int unsigned HISTORY_FRAC_BITS = 7;
  localparam int unsigned GARDNER_WIDTH = 7;
  localparam int unsigned GARDNER_FRAC_BITS = 5;
  localparam int unsigned FRACTION_WIDTH = 15;
  typedef logic signed [HISTORY_WIDTH-1:0] history_word_t;
  typedef struct packed {
    history_word_t q;
    history_word_t i;
  } history_t;

  // History level of the timing samples, 0 to 2 octaves of amplitude above unit energy
  localparam int unsigned HISTORY_LEVEL_MAX = 2;
  typedef logic [1:0] history_level_t;

  // Step the level with the Gardner word shift, never below zero
  function automatic history_level_t history_level(input logic [POWER_TARGET_WIDTH-1:0] target);
    logic signed [POWER_LEVEL_WIDTH:0] step;
    step = ((POWER_LEVEL_WIDTH + 1)'(power_level(target)) + (POWER_LEVEL_WIDTH + 1)'(2)) >>> 2;
    return step[POWER_LEVEL_WIDTH] ? '0 : history_level_t'(step);
  endfunction
  typedef logic signed [GARDNER_WIDTH-1:0] gardner_word_t;
  typedef struct packed {
    gardner_word_t q;
    gardner_word_t i;
  } gardner_t;
  typedef struct packed {
    logic [NCO_WIDTH-1:0]                      nco;
    logic signed [TIMING_INTEGRATOR_WIDTH-1:0] integrator;
    symbol_count_t                             symbol_count;
    history_t [2:0]                            history;
  } timing_nco_ctx_t;
  typedef struct packed {
    gardner_t strobe_previous;
    gardner_t mid_previous;
    logic     mid_valid;
  } timing_gardner_ctx_t;
  typedef struct packed {
    timing_nco_ctx_t     nco_bank;
    timing_gardner_ctx_t gardner_bank;
  } timing_ctx_t;
  typedef logic signed [TIMING_ERROR_WIDTH-1:0] timing_error_t;
  localparam int unsigned TIMING_HOLD_BITS = 2;
  localparam int unsigned TIMING_BANK_BITS = $bits(timing_ctx_t);
  localparam int unsigned TIMING_ERROR_QUEUE_BITS = ERROR_SLOTS * TIMING_ERROR_WIDTH;
  localparam int unsigned TIMING_CONTEXT_BITS = TIMING_BANK_BITS + TIMING_ERROR_QUEUE_BITS
      + TIMING_HOLD_BITS;

  // Derotator and phase loop
  localparam int unsigned FREQ_LEAD_SYMBOLS = 12;
  localparam int unsigned STEP_LEAD_SYMBOLS = 4;
  localparam int unsigned UPDATE_LEAD_SYMBOLS = 4;
  localparam int unsigned HANDOFF_APPLY_WRITER = PILOT_LENGTH - 1 + FREQ_LEAD_SYMBOLS - UPDATE_LEAD_SYMBOLS;
  // Four symbols ahead of CLASS_APPLY_POSITION, which the classifier's constants give below
  localparam int unsigned REESTIMATE_APPLY_WRITER = 162;
  localparam int unsigned FREQ_INTEGRATOR_WIDTH = 28;
  localparam int unsigned FREQ_FRAC_BITS = 7;
  localparam int unsigned HANDOFF_WIDTH = 12;
  localparam int unsigned HANDOFF_SHIFT = 17;
  localparam int unsigned UPDATE_SLOT_COUNT_WIDTH = 3;
  typedef logic signed [FREQ_INTEGRATOR_WIDTH-1:0] freq_integrator_t;
  typedef logic signed [HANDOFF_WIDTH-1:0] freq_handoff_t;
  typedef struct packed {
    phase_t           phase;
    freq_integrator_t freq;
    iq_coeff_t        coeff;
  } derotator_ctx_t;

  typedef struct packed {
    update_value_t                      value;
    logic [UPDATE_SLOT_COUNT_WIDTH-1:0] apply_count;
    logic                               pending;
  } update_slot_ctx_t;
  typedef logic [HANDOFF_WIDTH-1:0] update_store_t;
  localparam int unsigned DEROTATOR_BANK_BITS = $bits(derotator_ctx_t);
  localparam int unsigned DEROTATOR_ERROR_QUEUE_BITS = ERROR_SLOTS * LOOP_ERROR_WIDTH;
  localparam int unsigned DEROTATOR_UPDATE_BITS = $bits(update_slot_ctx_t) + $bits(update_store_t);
  localparam int unsigned DEROTATOR_CONTEXT_BITS = DEROTATOR_BANK_BITS + DEROTATOR_ERROR_QUEUE_BITS
      + DEROTATOR_UPDATE_BITS;

  // Lock detector
  localparam int unsigned LOCK_MEAN_WIDTH = 10;
  localparam int unsigned LOCK_MOMENT_WIDTH = 12;
  localparam int unsigned LOCK_COUNT_WIDTH = 3;
  typedef struct packed {
    logic signed [LOCK_MEAN_WIDTH-1:0] mean;
    logic [LOCK_MOMENT_WIDTH-1:0]      moment;
    logic                              locked;
    logic [LOCK_COUNT_WIDTH-1:0]       count;
  } lock_ctx_t;
  localparam int unsigned LOCK_CONTEXT_BITS = $bits(lock_ctx_t);

  typedef struct packed {
    logic     valid;
    channel_t channel;
    logic     acquired;
    logic     lost;
  } lock_event_t;

  // Frame sync
  // Pilot labels from scripts/jd_pilot_search.py (seed 1476), first pilot at index 0
  localparam logic [1:0] PILOT_LABELS[PILOT_LENGTH] = '{
      2'd0,
      2'd3,
      2'd0,
      2'd2,
      2'd3,
      2'd0,
      2'd3,
      2'd1,
      2'd3,
      2'd0,
      2'd0,
      2'd0,
      2'd3,
      2'd1,
      2'd3,
      2'd3,
      2'd1,
      2'd2,
      2'd3,
      2'd0,
      2'd3,
      2'd3,
      2'd0,
      2'd1,
      2'd3,
      2'd1,
      2'd1,
      2'd0,
      2'd1,
      2'd0,
      2'd1,
      2'd1,
      2'd3,
      2'd2,
      2'd0,
      2'd2
  };
  localparam int unsigned PILOT_DIFF_LENGTH = PILOT_LENGTH - 1;
  localparam int unsigned PILOT_RESOLVE_LENGTH = PILOT_LENGTH - STEP_LEAD_SYMBOLS;
  localparam int unsigned FRAME_DETECT_THRESHOLD = 24;
  localparam int unsigned FRAME_CONFIRM_THRESHOLD = 18;
  localparam int unsigned FRAME_MISS_WIDTH = 3;
  localparam int unsigned FRAME_BLOCK_WIDTH = 4;
  localparam int unsigned FRAME_MATCH_WIDTH = 6;
  localparam int unsigned FRAME_ANGLE_WIDTH = 8;
  localparam int unsigned PILOT_SUM_WIDTH = 14;
  typedef struct packed {
    logic [FRAME_COUNT_WIDTH-1:0] position;
    logic                         locked;
    logic [FRAME_MISS_WIDTH-1:0]  misses;
    logic [FRAME_BLOCK_WIDTH-1:0] blocks;
    logic [FRAME_MATCH_WIDTH-1:0] match_count;
    logic [FRAME_ANGLE_WIDTH-1:0] angle;
    logic                         handed_off;
    logic                         armed;
    constellation_e               class_constellation;
    logic                         class_known;
  } frame_track_ctx_t;
  typedef struct packed {
    logic signed [PILOT_SUM_WIDTH-1:0] sum_i;
    logic signed [PILOT_SUM_WIDTH-1:0] sum_q;
  } pilot_sum_t;
  typedef struct packed {
    logic [2*PILOT_SUM_WIDTH-4:0] unused;
    logic                         pilots_quadrant;
    logic                         pilots_aligned;
    logic                         iq_spoiled;
  } pilot_spoil_t;
  // The coherent sum is idle from position 33 to the next frame start. The pass
  // at position 32 leaves its alignment flag in bit 1 and its quadrant flag in
  // bit 2 for the frequency estimator, and the corrector keeps its spoil flag in
  // bit 0 from 33 to 163.
  typedef union packed {
    pilot_sum_t   total;
    pilot_spoil_t spoil;
  } pilot_coherent_t;
  typedef struct packed {
    pilot_coherent_t           coherent;
    logic [ROTATION_WIDTH-1:0] rotation;
    logic                      slipped;
    logic                      octant_symmetry;
    logic                      octant_unit;
  } frame_pilot_ctx_t;
  typedef struct packed {
    frame_track_ctx_t track;
    frame_pilot_ctx_t pilot;
  } frame_ctx_t;
  localparam int unsigned FRAME_CONTEXT_BITS = $bits(frame_ctx_t);

  // SNR and output
  localparam int unsigned HOLD_DEPTH = 143;
  localparam int unsigned HOLD_SLOTS = HOLD_DEPTH + 1;
  localparam int unsigned HOLD_FILL_WIDTH = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned HOLD_SYMBOL_WIDTH = 14;
  localparam int unsigned NOISE_EXPONENT_WIDTH = 4;
  localparam int unsigned NOISE_MANTISSA_WIDTH = 11;
  localparam int unsigned SCALE_MANTISSA_WIDTH = LLR_SCALE_WIDTH - NOISE_EXPONENT_WIDTH;
  localparam int unsigned SNR_LATENCY = 14;
  localparam int unsigned HOLD_LATENCY = 5;
  localparam int unsigned DEMAPPER_LATENCY = 13;
  typedef struct packed {
    logic [NOISE_EXPONENT_WIDTH-1:0] exponent;
    logic [NOISE_MANTISSA_WIDTH-1:0] mantissa;
  } noise_t;
  // The spare bit makes the word 16 bits wide, so that its RAM is a macro and not flops
  typedef struct packed {
    logic   spare;
    noise_t noise;
  } snr_ctx_t;
  typedef struct packed {
    logic [HOLD_FILL_WIDTH-1:0] fill;
    logic [HOLD_FILL_WIDTH-1:0] write_slot;
    logic                       parity;
    constellation_e             constellation_current;
    constellation_e             constellation_previous;
    logic [ROTATION_WIDTH-1:0]  slip;
  } hold_ctx_t;
  localparam int unsigned OUTPUT_CONTEXT_BITS = $bits(snr_ctx_t) + $bits(hold_ctx_t);

  typedef logic signed [HOLD_SYMBOL_WIDTH-1:0] hold_word_t;
  typedef struct packed {
    logic       parity;
    logic       phase_lock;
    logic       frame_lock;
    logic       pilot;
    logic       frame_start;
    hold_word_t q;
    hold_word_t i;
  } hold_entry_t;

  // Hold buffer to demapper
  typedef struct packed {
    logic                      valid;
    logic                      beat_valid;
    channel_t                  channel;
    constellation_e            constellation;
    logic [ROTATION_WIDTH-1:0] slip;
    llr_scale_t                llr_scale;
    hold_entry_t               entry;
  } held_pass_t;

  // Constellation classifier
  localparam int unsigned CLASS_CANDIDATES = 4;
  localparam int unsigned CLASS_WINDOW_FIRST = PILOT_LENGTH;
  localparam int unsigned CLASS_WINDOW_LENGTH = 128;
  localparam int unsigned CLASS_VERDICT_POSITION = CLASS_WINDOW_FIRST + CLASS_WINDOW_LENGTH;
  localparam int unsigned CLASS_STORE_POSITION = CLASS_VERDICT_POSITION + 1;
  localparam int unsigned CLASS_APPLY_POSITION = CLASS_STORE_POSITION + 1;
  localparam int unsigned CLASS_ERROR_WIDTH = 6;
  localparam int unsigned CLASS_ERROR_LIMIT = 31;
  localparam int unsigned CLASS_SUM_WIDTH = 13;
  localparam int unsigned CLASS_SQUARE_WIDTH = 17;
  localparam int unsigned CLASS_VERDICT_BITS = 3;
  typedef logic signed [CLASS_ERROR_WIDTH-1:0] class_error_t;

  // Confirmation ceilings on log2 of the square sums, unsigned, 8 fraction bits
  // Candidate 0 sits in the low field. The level ceiling applies to the
  // 8PSK square sum whichever candidate wins.
  localparam int unsigned CLASS_LOG_WIDTH = 13;
  typedef logic [CLASS_LOG_WIDTH-1:0] class_log_t;
  localparam class_log_t [CLASS_CANDIDATES-1:0] CLASS_CEILINGS = {
    13'd3136, 13'd3584, 13'd3584, 13'd3840
  };
  localparam int unsigned CLASS_LEVEL_CANDIDATE = 1;
  localparam class_log_t CLASS_LEVEL_CEILING = 13'd3712;
  typedef struct packed {
    logic signed [CLASS_SUM_WIDTH-1:0] error_sum;
    logic [CLASS_SQUARE_WIDTH-1:0]     square_sum;
  } class_sums_t;
  typedef struct packed {
    logic                                               held;
    logic [UNION_CONTEXT_BUDGET-CLASS_VERDICT_BITS-2:0] unused;
    logic                                               winner;
    constellation_e                                     constellation;
  } class_verdict_word_t;

  // Shared union: differential history, classifier sums and lag-one fields
  localparam int unsigned FREQ_SYMBOL_WIDTH = 12;
  localparam int unsigned FREQ_SUM_WIDTH = 22;
  typedef struct packed {
    logic [UNION_CONTEXT_BUDGET-2*PILOT_DIFF_LENGTH-1:0] unused;
    logic [PILOT_DIFF_LENGTH-1:0][1:0]                   window;
  } union_window_t;
  // The estimator's fields leave the verdict bits and the corrector's field where the
  // classifier's verdict word has them, and every estimator write puts the kept bits back
  localparam int unsigned FREQ_KEPT_LOW_BITS = CLASS_VERDICT_BITS;
  localparam int unsigned FREQ_KEPT_HIGH_BITS = 1;
  localparam int unsigned FREQ_KEPT_MIDDLE_LSB = FREQ_KEPT_LOW_BITS + FREQ_SUM_WIDTH
      + 2 * FREQ_SYMBOL_WIDTH;
  localparam int unsigned FREQ_KEPT_MIDDLE_BITS = UNION_CONTEXT_BUDGET - FREQ_KEPT_MIDDLE_LSB
      - FREQ_SUM_WIDTH - FREQ_KEPT_HIGH_BITS;
  typedef struct packed {
    logic [FREQ_KEPT_HIGH_BITS-1:0]      kept_high;
    logic signed [FREQ_SUM_WIDTH-1:0]    sum_q;
    logic [FREQ_KEPT_MIDDLE_BITS-1:0]    kept_middle;
    logic signed [FREQ_SYMBOL_WIDTH-1:0] previous_q;
    logic signed [FREQ_SYMBOL_WIDTH-1:0] previous_i;
    logic signed [FREQ_SUM_WIDTH-1:0]    sum_i;
    logic [FREQ_KEPT_LOW_BITS-1:0]       kept_low;
  } union_freq_t;
  typedef union packed {
    class_sums_t [CLASS_CANDIDATES-1:0] sums;
    class_verdict_word_t                verdict;
  } union_classifier_t;
  // I/Q corrector sums, at the same place in every member that carries them
  localparam int unsigned IQ_FIELD_LSB = 70;
  typedef struct packed {
    logic                           live;
    logic signed [IQ_SUM_WIDTH-1:0] sum_re;
    logic signed [IQ_SUM_WIDTH-1:0] sum_im;
  } iq_field_t;
  localparam int unsigned IQ_FIELD_BITS = $bits(iq_field_t);
  typedef struct packed {
    logic [UNION_CONTEXT_BUDGET-IQ_FIELD_LSB-IQ_FIELD_BITS-1:0] upper;
    iq_field_t                                                  field;
    logic [IQ_FIELD_LSB-1:0]                                    lower;
  } union_iq_t;
  typedef union packed {
    union_window_t     window;
    union_freq_t       freq;
    union_classifier_t classifier;
    union_iq_t         iq;
  } union_ctx_t;
  localparam int unsigned UNION_CONTEXT_BITS = $bits(union_ctx_t);

  localparam int unsigned CONTEXT_BITS_TOTAL =
      INGRESS_CONTEXT_BITS + AGC_CONTEXT_BITS + TIMING_CONTEXT_BITS
      + DEROTATOR_CONTEXT_BITS + LOCK_CONTEXT_BITS + FRAME_CONTEXT_BITS
      + OUTPUT_CONTEXT_BITS + UNION_CONTEXT_BITS;
  localparam int unsigned CONTEXT_BITS_LIMIT = 640;

endpackage
