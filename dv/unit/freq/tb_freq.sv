// Frequency estimator testbench
module tb_freq;
  import jd_pkg::*;
  import tb_frame_pkg::*;
  import tb_freq_model_pkg::*;

  localparam int NUM_CARRIERS = 16;
  localparam int ESTIMATE_TRIALS = 3;
  localparam int LOCKED_TRIAL = ESTIMATE_TRIALS;
  localparam int RESTART_TRIAL = ESTIMATE_TRIALS + 1;
  localparam int REESTIMATE_TRIAL = ESTIMATE_TRIALS + 2;
  localparam int LEVEL_TRIAL = ESTIMATE_TRIALS + 3;
  localparam int SETTLED_TRIAL = ESTIMATE_TRIALS + 4;
  localparam int PILOT_TRIAL = ESTIMATE_TRIALS + 5;
  localparam int QUADRANT_TRIAL = ESTIMATE_TRIALS + 6;
  localparam int TRIALS = ESTIMATE_TRIALS + 7;
  localparam int PAUSE_CYCLES = 32;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam real ES_N0_DB = 10.0;
  localparam real MAX_OFFSET = 0.05;
  localparam int RESET_CYCLE = 150000;
  localparam int RESET_LENGTH = 4;
  localparam int RESET_QUIET = 12;
  localparam int RING = 32;
  // Idle cycles after each reset, while the banks sweep their clear words into every row
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS;
  // Cycles from a channel's clear to its next pass
  localparam int RESTART_GAP = 2;

  // Standard deviation of the lag-one estimate at 10 dB for 1, 2, 4 and 8 blocks
  localparam real SIGMA[4] = '{0.0024, 0.0017, 0.0012, 0.00084};
  localparam real ERROR_LIMIT_SIGMAS = 5.0;
  localparam real RMS_LIMIT_SIGMAS = 1.5;

  // The restart trial sends block 1 at an eighth of the level, found but weak, and block 2
  // without pilots, missed. Each restarts the sum, and the block count runs on, so B = 1 hands
  // off from block 3 and B = 4 from block 4, over blocks 3 and 4. The block after the handoff
  // holds the loop at its first payload symbol, so its re-estimate is zero.
  localparam real WEAK_LEVEL = 0.125;
  localparam int RESTART_HANDOFF_BLOCK[4] = '{3, 4, 4, 4};
  localparam int RESTARTS_EXPECTED = 2;

  // The re-estimate trial runs every channel with B = 1 and L clear through block 8, then L set.
  // Even channels carry an I/Q image of 1 dB and 5 degrees at zero offset and 30 dB, with a new
  // residual phase within half a 45-degree step of the pilots' frame in every block. Odd channels
  // carry an offset without an image at 20 dB.
  localparam int REESTIMATE_BLOCKS = 10;
  localparam int UNLOCKED_BLOCKS = 8;
  localparam int EXPECTED_SHIFTS[2:UNLOCKED_BLOCKS] = '{1, 1, 2, 2, 2, 2, 3};
  localparam real IMAGE_GAIN_DB = 1.0;
  localparam real IMAGE_PHASE_DEGREES = 5.0;
  localparam real IMAGE_ES_N0_DB = 30.0;
  localparam real OFFSET_ES_N0_DB = 20.0;
  localparam real RESIDUAL_SPAN_DEGREES = 22.5;
  localparam real REESTIMATE_OFFSET = 0.02;
  localparam real BIAS_SIGMAS = 4.0;
  localparam real TERM_ROUNDING_BIAS = 1.0 / 128.0;

  // The level trial runs noise-free blocks whose sums lie one below the weak threshold W of the
  // channel's power target and exactly at it, in blocks 1 to 4, with B = 1
  localparam int LEVEL_TARGETS[4] = '{-32, -48, -64, 32};
  localparam int LEVEL_BLOCKS = 4;

  // The settled trial gives the first payload symbol the settled judgement and L of a table, from
  // the block of the first handoff on, in four groups of channels by c % 4: QPSK with B = 1 and
  // B = 4, which make the first handoff and three re-estimates, and blind with B = 1 and B = 4,
  // which end at the first handoff. Every other pass reads the opposite judgement.
  localparam int SETTLED_HANDOFFS = 4;
  localparam int SETTLED_GROUPS = 4;
  localparam bit SETTLED_PLAN[SETTLED_GROUPS][SETTLED_HANDOFFS] = '{
      '{1, 0, 1, 1},
      '{0, 1, 0, 1},
      '{1, 0, 0, 0},
      '{0, 0, 0, 0}
  };
  localparam bit SETTLED_LOCK_PLAN[SETTLED_GROUPS][SETTLED_HANDOFFS] = '{
      '{0, 0, 0, 1},
      '{0, 0, 0, 1},
      '{0, 0, 0, 0},
      '{1, 0, 0, 0}
  };
  localparam real SETTLED_OFFSET = 0.01;

  // The pilot trial sends noise-free blocks of a kind built at the start for an angle z of the
  // estimate and a residual r32 of the pilot sum at position 32 (0 and 31 aligned, 1 and 30
  // not). The CORDIC forms every angle as a sum of +-A(i), which is even and never lies from
  // 2045 to 2049, so no block gives 2047 or 2048. The build finds 2044 and 2054 and their
  // negatives as the nearest on either side of the bound. The other kinds lie within 64 of 600
  // or -900. The damaged kind turns pilots 2, 6, ... 30 by 90
  // degrees either way, so its block is found with 19 matches but untrusted with 16 through
  // pilot 32, while its sum stays aligned and strong. Kinds 13 to 19 serve the quadrant trial,
  // turned by 90, 180 and 270 degrees to r32 of 8, 7, 16, 15, 24, 23 and 16, and kind 20 is
  // aligned. Kinds 19 and 20 lie within 64 of 3000, outside the bound.
  localparam int PILOT_KINDS = 21;
  localparam int PILOT_ANGLES[PILOT_KINDS] = '{
      2044,
      -2044,
      2054,
      -2054,
      2044,
      -2044,
      2054,
      -2054,
      600,
      -900,
      600,
      -900,
      600,
      600,
      -900,
      600,
      -900,
      600,
      -900,
      3000,
      3000
  };
  localparam int PILOT_RESIDUALS[PILOT_KINDS] = '{
      0,
      31,
      0,
      31,
      31,
      0,
      31,
      0,
      0,
      31,
      1,
      30,
      0,
      8,
      7,
      16,
      15,
      24,
      23,
      16,
      0
  };
  localparam bit PILOT_EXACT[PILOT_KINDS] = '{
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  localparam bit PILOT_DAMAGED[PILOT_KINDS] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  localparam int PILOT_NEAR = 64;
  localparam int PILOT_TURNED[8] = '{2, 6, 10, 14, 18, 22, 26, 30};
  localparam int PILOT_RADIUS_FIRST = 300;
  localparam int PILOT_RADIUS_LAST = 340;
  localparam int PILOT_STEP_TRIES = 480;
  localparam int PILOT_PAYLOAD_LEVEL = 212;

  // Every channel of the pilot trial acquires on the kind 600 aligned and then runs blocks 1 to
  // 4 of its plan with B = 1, L and the settled judgement clear, so block 1 makes the first
  // handoff and blocks 2 to 4 re-estimate. Channels 0 to 7 and 13 to 15 are hierarchical 16-QAM
  // or nested 64-QAM, 8 and 9 the same modes without the hierarchical bit, and 10 to 12 set the
  // bit on QPSK, 8PSK and blind.
  localparam int PILOT_BLOCKS = 4;
  localparam int PILOT_ACQUIRE_KIND = 8;
  localparam int PILOT_PLAN[NUM_CARRIERS][PILOT_BLOCKS] = '{
      '{0, 1, 2, 3},
      '{3, 2, 1, 0},
      '{4, 5, 6, 7},
      '{7, 6, 5, 4},
      '{8, 10, 9, 11},
      '{10, 8, 11, 9},
      '{12, 8, 12, 9},
      '{9, 12, 8, 12},
      '{8, 0, 9, 1},
      '{9, 1, 8, 0},
      '{8, 0, 9, 1},
      '{9, 1, 8, 0},
      '{8, 0, 9, 1},
      '{11, 4, 10, 5},
      '{5, 11, 4, 10},
      '{2, 7, 0, 1}
  };
  localparam constellation_mode_e PILOT_MODES[NUM_CARRIERS] = '{
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_QPSK,
      MODE_8PSK,
      MODE_BLIND,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM
  };
  localparam bit PILOT_HIERARCHICAL[NUM_CARRIERS] = '{
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      1
  };

  // The quadrant trial acquires on kind 8 like the pilot trial and sends the six blocks of its
  // plan, with L and the settled judgement clear. QUADRANT_FIRST gives the block of the first
  // handoff by the handoff rule: block B, or block B + 1 where a hierarchical or nested 16-QAM
  // or 64-QAM channel meets a turned block at block B. Channels 0 to 3, 7 and 15 defer at B = 1,
  // 4 and 14 at B = 2 and 6 at B = 4, and 3 and 14 meet a turned block again at B + 1, which
  // hands off. Channel 5 is turned in block 1 before its B = 2. Channels 8 to 12 are turned at
  // block B without deferral: 16-QAM and 64-QAM without the hierarchical bit, and QPSK, 8PSK and
  // blind with it. Channel 13 hands off at block 1 and is raised to B = 2 in block 2, whose
  // turned re-estimate must still carry its value.
  localparam int QUADRANT_BLOCKS = 6;
  localparam int QUADRANT_RAISED = 13;
  localparam int QUADRANT_PLAN[NUM_CARRIERS][QUADRANT_BLOCKS] = '{
      '{13, 8, 9, 8, 10, 9},
      '{15, 9, 13, 8, 9, 8},
      '{17, 8, 8, 15, 9, 8},
      '{14, 13, 8, 9, 8, 9},
      '{8, 16, 9, 8, 13, 8},
      '{13, 8, 9, 8, 9, 8},
      '{8, 9, 8, 18, 9, 8},
      '{19, 20, 20, 8, 9, 8},
      '{13, 8, 9, 8, 9, 8},
      '{15, 8, 9, 8, 9, 8},
      '{8, 17, 8, 9, 8, 9},
      '{14, 8, 9, 8, 9, 8},
      '{16, 8, 9, 8, 9, 8},
      '{10, 13, 8, 9, 8, 9},
      '{8, 14, 16, 8, 9, 8},
      '{16, 11, 8, 9, 8, 9}
  };
  localparam constellation_mode_e QUADRANT_MODES[NUM_CARRIERS] = '{
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_64QAM,
      MODE_16QAM,
      MODE_QPSK,
      MODE_64QAM,
      MODE_8PSK,
      MODE_BLIND,
      MODE_16QAM,
      MODE_64QAM,
      MODE_64QAM
  };
  localparam bit QUADRANT_HIERARCHICAL[NUM_CARRIERS] = '{
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      1,
      0,
      1,
      1,
      1,
      1,
      1
  };
  localparam int QUADRANT_BLOCKS_LOG2[NUM_CARRIERS] = '{
      0,
      0,
      0,
      0,
      1,
      1,
      2,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      1,
      0
  };
  localparam int QUADRANT_FIRST[NUM_CARRIERS] = '{2, 2, 2, 2, 3, 2, 5, 2, 1, 1, 2, 1, 1, 1, 3, 2};

  // Outcomes of a quadrant trial pass 36: a deferral, a first handoff one block later from a
  // block without a step (zero or a value), from a turned block past B, and from a turned block
  // of a channel outside the rule, a first handoff at B from a block without a step, and
  // re-estimates from a turned block or any other
  typedef enum int {
    QUADRANT_DEFERRED,
    QUADRANT_LATE_ZERO,
    QUADRANT_LATE_VALUE,
    QUADRANT_TURNED_LATE,
    QUADRANT_TURNED_OTHER_SET,
    QUADRANT_ON_TIME,
    QUADRANT_TURNED_REESTIMATE,
    QUADRANT_OTHER_REESTIMATE,
    QUADRANT_OUTCOMES
  } quadrant_outcome_e;

  // Outcomes of a pilot trial handoff
  typedef enum int {
    PILOT_SETTLED,
    PILOT_OUTSIDE,
    PILOT_TURNED_SUM,
    PILOT_UNTRUSTED,
    PILOT_OTHER_SET,
    PILOT_BLIND_ZERO,
    PILOT_OUTCOMES
  } pilot_outcome_e;

  localparam int CONFIRM_THRESHOLD = 18;
  localparam int HANDOFF_DELAY = 16;
  localparam int UPDATE_DELAY = 3;
  localparam int UNION_DELAY = 4;

  typedef enum int {
    UNION_FREE,
    UNION_NONE,
    UNION_SUM,
    UNION_RESTART
  } union_check_e;

  typedef struct {
    union_check_e check;
    bit frame;
    int channel;
    int position;
    longint sum_i;
    longint sum_q;
    longint previous_i;
    longint previous_q;
  } union_expect_t;

  typedef struct {
    int cycle;
    int block;
    freq_outcome_t handoff;
  } handoff_expect_t;

  typedef struct {
    bit valid;
    int channel;
    int position;
    symbol_count_t apply_count;
  } apply_expect_t;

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
  logic detector_frame_settled_s14;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (timing_frame_pass_s0),
      .derotator_frame_pass_s10  (derotator_frame_pass_s10),
      .detector_frame_iq_s12     (detector_frame_iq_s12),
      .detector_frame_settled_s14(detector_frame_settled_s14),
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
  int handoffs_decided[NUM_CARRIERS];
  bit phase_lock_first_payload[NUM_CARRIERS];
  bit settled_first_payload[NUM_CARRIERS];
  int tx_block[NUM_CARRIERS];
  rotated_pass_t rotated_delay[DEROTATOR_LATENCY];

  int cycle;
  int errors;
  int estimates[4];
  real squared_error[4];
  int zero_handoffs;
  int restart_handoffs;
  int held_reestimates;
  int unlocked_reestimates;
  int locked_reestimates;
  int level_checks;
  int settled_zeros[2];
  int clear_values[2];
  int blind_values;
  int settled_locked_zeros;
  int reestimate_applies;
  int union_checks;
  int apply_checks;
  int reset_cycle;
  int traffic_start;
  int last_clear;
  bit summed_s10;
  bit summed_before;

  // Blocks of the pilot trial: the stripped pilot p lies at radius * exp(j * (start + step * p))
  real pilot_radius[PILOT_KINDS];
  real pilot_start[PILOT_KINDS];
  real pilot_step[PILOT_KINDS];
  int pilot_angle[PILOT_KINDS];
  longint pilot_sum_i[PILOT_KINDS];
  longint pilot_sum_q[PILOT_KINDS];
  int quadrant_counts[QUADRANT_OUTCOMES];
  int quadrant_expected[QUADRANT_OUTCOMES];
  real pilot_turn[NUM_CARRIERS];
  int pilot_counts[PILOT_OUTCOMES][2];
  int pilot_expected[PILOT_OUTCOMES][2];
  bit built_valid;
  complex_t built_symbol;

  // Image bias statistics over the one-block estimates of the image channels
  int image_estimates;
  real image_sum;
  real image_square_sum;
  real image_read_sum;

  // Weak threshold of each level target, and the blocks that sum to W - 1 and W
  longint level_limit[4];
  int level_amplitude[4][2];
  int level_split[4][2];
  int level_tail[4][2];

  // Rule reference, fed from the frame passes at stage 10
  bit reference_locked[NUM_CARRIERS];
  freq_model_t models[NUM_CARRIERS];
  int reference_matches[NUM_CARRIERS];
  int reference_restarts[NUM_CARRIERS];
  bit block_found[NUM_CARRIERS];
  handoff_expect_t expected[NUM_CARRIERS];
  bit weak_block[NUM_CARRIERS];
  union_expect_t union_ring[RING];
  apply_expect_t apply_ring[RING];
  union_ctx_t last_union[NUM_CARRIERS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Spread the offsets of the estimate trials over the range, and repeat them under phase lock
  function automatic real trial_offset(int c, int t);
    int index;
    if (t == REESTIMATE_TRIAL)
      return (c % 2 == 0) ? 0.0
          : -REESTIMATE_OFFSET + 2.0 * REESTIMATE_OFFSET * real'(c / 2) / real'(NUM_CARRIERS / 2 - 1);
    if (t == LEVEL_TRIAL || t == PILOT_TRIAL || t == QUADRANT_TRIAL) return 0.0;
    if (t == SETTLED_TRIAL)
      return ((c % 2 == 0) ? 1.0 : -1.0) * (SETTLED_OFFSET + 0.002 * real'(c));
    index = (t % ESTIMATE_TRIALS) * NUM_CARRIERS + c;
    return -MAX_OFFSET + 2.0 * MAX_OFFSET * real'((index * 7) % (NUM_CARRIERS * ESTIMATE_TRIALS))
        / real'(NUM_CARRIERS * ESTIMATE_TRIALS - 1);
  endfunction

  function automatic bit locked_trial(int c);
    return trial[c] == LOCKED_TRIAL;
  endfunction

  function automatic bit restart_trial(int c);
    return trial[c] == RESTART_TRIAL;
  endfunction

  function automatic bit image_channel(int c);
    return trial[c] == REESTIMATE_TRIAL && c % 2 == 0;
  endfunction

  // Blind channels of the settled trial, the groups 2 and 3
  function automatic bit blind_channel(int c);
    return trial[c] == SETTLED_TRIAL && c % SETTLED_GROUPS >= 2;
  endfunction

  // Handoffs that end a trial: the first, the held re-estimate after it, or every block's
  function automatic int trial_handoffs(int c);
    unique case (trial[c])
      RESTART_TRIAL: return 2;
      REESTIMATE_TRIAL: return REESTIMATE_BLOCKS;
      LEVEL_TRIAL: return LEVEL_BLOCKS - 1;
      SETTLED_TRIAL: return blind_channel(c) ? 1 : SETTLED_HANDOFFS;
      PILOT_TRIAL: return PILOT_BLOCKS;
      QUADRANT_TRIAL: return QUADRANT_BLOCKS - QUADRANT_FIRST[c] + 1;
      default: return 1;
    endcase
  endfunction

  function automatic void start_trial(int c);
    real phase;
    real es_n0;
    phase = 360.0 * uniform();
    es_n0 = ES_N0_DB;
    configs[c].freq_blocks_log2 = (c % 2 == 0) ? 2'd0 : 2'd2;
    configs[c].gain_target = 8'd0;
    configs[c].constellation_mode = blind_channel(c) ? MODE_BLIND : MODE_QPSK;
    configs[c].hierarchical = 1'b0;
    if (trial[c] == REESTIMATE_TRIAL) begin
      configs[c].freq_blocks_log2 = 2'd0;
      es_n0 = (c % 2 == 0) ? IMAGE_ES_N0_DB : OFFSET_ES_N0_DB;
    end
    if (trial[c] == SETTLED_TRIAL) configs[c].freq_blocks_log2 = (c % 2 == 0) ? 2'd0 : 2'd2;
    if (trial[c] == LEVEL_TRIAL) begin
      configs[c].freq_blocks_log2 = 2'd0;
      configs[c].gain_target = 8'(LEVEL_TARGETS[c%4]);
      es_n0 = 200.0;
    end
    if (trial[c] == PILOT_TRIAL) begin
      configs[c].freq_blocks_log2 = 2'd0;
      configs[c].constellation_mode = PILOT_MODES[c];
      configs[c].hierarchical = PILOT_HIERARCHICAL[c];
      es_n0 = 200.0;
    end
    if (trial[c] == QUADRANT_TRIAL) begin
      configs[c].freq_blocks_log2 = 2'(QUADRANT_BLOCKS_LOG2[c]);
      configs[c].constellation_mode = QUADRANT_MODES[c];
      configs[c].hierarchical = QUADRANT_HIERARCHICAL[c];
      es_n0 = 200.0;
    end
    carriers[c] = new(c, MODE_QPSK, phase, trial_offset(c, trial[c]), es_n0,
                      $urandom_range(FRAME_LENGTH - 1));
    handoffs_in_trial[c] = 0;
    handoffs_decided[c] = 0;
    reference_locked[c] = 1'b0;
    model_lock(models[c]);
    reference_restarts[c] = 0;
    expected[c].cycle = -1;
    weak_block[c] = 1'b0;
    tx_block[c] = 0;
    $display(
        "channel %0d trial %0d: offset %0.5f blocks %0d phase %0.1f target %0d mode %s hierarchical %0d",
        c, trial[c], carriers[c].offset, 1 << configs[c].freq_blocks_log2, phase,
        $signed(configs[c].gain_target), configs[c].constellation_mode.name(),
        configs[c].hierarchical);
  endfunction

  // Stripped sums of a level block: z(p) = (A, p) up to the split, (A + 1, p) after it, and
  // (A + 1, tail) at pilot 34
  function automatic void level_pilot(int amplitude, int split, int tail, int position,
                                      output longint a, output longint b);
    a = (position <= split) ? amplitude : amplitude + 1;
    b = (position == LAST_SUMMED) ? tail : position;
  endfunction

  function automatic longint level_sum(int amplitude, int split, int tail, output longint sum_q);
    longint a;
    longint b;
    longint c;
    longint d;
    longint product_i;
    longint product_q;
    longint sum_i;
    sum_i = 0;
    sum_q = 0;
    level_pilot(amplitude, split, tail, 0, c, d);
    for (int p = 1; p <= LAST_SUMMED; p++) begin
      level_pilot(amplitude, split, tail, p, a, b);
      lag_product(a, b, c, d, product_i, product_q);
      sum_i += product_term(product_i);
      sum_q += product_term(product_q);
      c = a;
      d = b;
    end
    return sum_i;
  endfunction

  // Find a block whose real sum is exactly the target
  function automatic void find_level_block(longint target, output int amplitude, output int split,
                                           output int tail);
    longint sum_i;
    longint sum_q;
    int start;
    start = $rtoi($sqrt(real'(target) * 64.0 / real'(LAST_SUMMED)));
    for (int a = start - 3; a <= start + 1; a++) begin
      for (int j = 0; j <= LAST_SUMMED; j++) begin
        for (int t = LAST_SUMMED; t < 400; t++) begin
          sum_i = level_sum(a, j, t, sum_q);
          if (sum_i == target) begin
            amplitude = a;
            split = j;
            tail = t;
            return;
          end
          if (sum_i > target) break;
        end
      end
    end
    amplitude = 0;
    split = 0;
    tail = 0;
    fail($sformatf("no level block sums to %0d", target));
  endfunction

  function automatic longint round_real(real value);
    return (value >= 0.0) ? longint'($rtoi(value + 0.5)) : -longint'($rtoi(0.5 - value));
  endfunction

  // Stripped pilot of a pilot trial block, turned by 90 degrees at the damaged positions
  function automatic void pilot_stripped(int kind, int position, output longint a,
                                         output longint b);
    real angle;
    longint kept;
    angle = pilot_start[kind] + pilot_step[kind] * real'(position);
    a = round_real(pilot_radius[kind] * $cos(angle));
    b = round_real(pilot_radius[kind] * $sin(angle));
    if (PILOT_DAMAGED[kind]) begin
      foreach (PILOT_TURNED[n]) begin
        if (position == PILOT_TURNED[n]) begin
          kept = a;
          a = (n % 2 == 0) ? -b : b;
          b = (n % 2 == 0) ? kept : -kept;
        end
      end
    end
  endfunction

  // Run a pilot trial block through the reference: the angle of its sum, its residual at
  // position 32 and its matches through pilots 32 and 35
  function automatic void pilot_block_outcome(int kind, output longint angle, output int residual,
                                              output bit weak_read, output int trusted_matches,
                                              output int found_matches, output longint sum_i,
                                              output longint sum_q);
    freq_model_t model;
    longint a;
    longint b;
    longint previous_a;
    longint previous_b;
    longint product_i;
    longint product_q;
    int symbol_i;
    int symbol_q;
    bit summed;
    model_lock(model);
    model.coherent_i = 0;
    model.coherent_q = 0;
    trusted_matches = 0;
    found_matches = 0;
    previous_a = 0;
    previous_b = 0;
    for (int p = 0; p < PILOT_LENGTH; p++) begin
      pilot_stripped(kind, p, a, b);
      if (p > 0) begin
        lag_product(a, b, previous_a, previous_b, product_i, product_q);
        if (product_i > product_q && product_i > -product_q) begin
          found_matches++;
          if (p <= PILOT_RESOLVE_LENGTH) trusted_matches++;
        end
      end
      previous_a = a;
      previous_b = b;
      unstrip_pilot(a, b, p, symbol_i, symbol_q);
      summed = model_pilot(model, p, longint'(symbol_i), longint'(symbol_q));
      if (p == PILOT_RESOLVE_LENGTH) model_resolve(model, trusted_matches >= CONFIRM_THRESHOLD);
    end
    angle = sum_angle(model.sum_i, model.sum_q);
    residual = model.residual;
    weak_read = weak_sum(model.sum_i, model.sum_q, weak_limit(8'd0));
    sum_i = model.sum_i;
    sum_q = model.sum_q;
  endfunction

  // Find a block of each kind: a radius and a step around the kind's angle, with the pilots of 0
  // to 31 centred on the residual's sector
  function automatic void build_pilot_kind(int kind);
    real centre;
    longint angle;
    int residual;
    bit weak_read;
    int trusted_matches;
    int found_matches;
    int offset;
    int signed_residual;
    signed_residual = (PILOT_RESIDUALS[kind] >= 16) ? PILOT_RESIDUALS[kind] - 32
        : PILOT_RESIDUALS[kind];
    centre = (45.0 + 11.25 * real'(signed_residual) + 5.625) * PI / 180.0;
    for (int radius = PILOT_RADIUS_FIRST; radius <= PILOT_RADIUS_LAST; radius++) begin
      for (int k = 0; k <= PILOT_STEP_TRIES; k++) begin
        offset = ((k + 1) / 2) * ((k % 2 == 1) ? 1 : -1);
        pilot_radius[kind] = real'(radius);
        pilot_step[kind] = 2.0 * PI * (real'(PILOT_ANGLES[kind]) + 0.25 * real'(offset))
            / 1048576.0;
        pilot_start[kind] = centre - 15.5 * pilot_step[kind];
        pilot_block_outcome(kind, angle, residual, weak_read, trusted_matches, found_matches,
                            pilot_sum_i[kind], pilot_sum_q[kind]);
        if (residual == PILOT_RESIDUALS[kind] && !weak_read && found_matches >= CONFIRM_THRESHOLD
            && (trusted_matches < CONFIRM_THRESHOLD) == PILOT_DAMAGED[kind]
            && (PILOT_EXACT[kind] ? angle == PILOT_ANGLES[kind]
                : angle >= PILOT_ANGLES[kind] - PILOT_NEAR && angle <= PILOT_ANGLES[kind] + PILOT_NEAR))
        begin
          pilot_angle[kind] = int'(angle);
          $display(
              "pilot kind %0d: angle %0d residual %0d, %0d and %0d matches, radius %0d step %0.3e",
              kind, angle, residual, trusted_matches, found_matches, radius, pilot_step[kind]);
          return;
        end
      end
    end
    pilot_angle[kind] = 0;
    fail($sformatf(
         "no block of pilot kind %0d for angle %0d and residual %0d",
         kind,
         PILOT_ANGLES[kind],
         PILOT_RESIDUALS[kind]
         ));
  endfunction

  // Outcome of block b of a pilot trial channel by its plan: zero for a hierarchical or nested
  // 16-QAM or 64-QAM channel whose trusted block is aligned with an angle inside the bound and
  // for a blind re-estimate, and otherwise the estimate for the reason named
  function automatic pilot_outcome_e pilot_plan_outcome(int c, int block);
    int kind;
    kind = PILOT_PLAN[c][block-1];
    if (PILOT_MODES[c] == MODE_BLIND && block > 1) return PILOT_BLIND_ZERO;
    if (!PILOT_HIERARCHICAL[c] || !(PILOT_MODES[c] inside {MODE_16QAM, MODE_64QAM}))
      return PILOT_OTHER_SET;
    if (PILOT_DAMAGED[kind]) return PILOT_UNTRUSTED;
    if (PILOT_RESIDUALS[kind] != 0 && PILOT_RESIDUALS[kind] != 31) return PILOT_TURNED_SUM;
    if (pilot_angle[kind] <= -2048 || pilot_angle[kind] >= 2048) return PILOT_OUTSIDE;
    return PILOT_SETTLED;
  endfunction

  // Expect a pilot trial handoff by the plan, and count it by its outcome
  function automatic void check_pilot(int c, handoff_expect_t e);
    int kind;
    bit first;
    pilot_outcome_e outcome;
    if (e.block < 1 || e.block > PILOT_BLOCKS) begin
      fail($sformatf(
           "channel %0d: %s in block %0d, outside the pilot plan",
           c,
           e.handoff.decision.name(),
           e.block
           ));
      return;
    end
    kind = PILOT_PLAN[c][e.block-1];
    first = (e.block == 1);
    outcome = pilot_plan_outcome(c, e.block);
    $display("channel %0d block %0d: %s %0d, kind %0d angle %0d residual %0d aligned %0d, %s", c,
             e.block, e.handoff.decision.name(), $signed(freq_derotator_handoff_s26.freq), kind,
             e.handoff.angle, e.handoff.residual, e.handoff.aligned, outcome.name());
    if (first != (e.handoff.decision == FREQ_HANDOFF) || !e.handoff.eligible
        || e.handoff.angle != pilot_angle[kind] || e.handoff.residual != PILOT_RESIDUALS[kind])
      fail($sformatf(
           "channel %0d block %0d: %s of angle %0d and residual %0d, the plan's kind %0d has %0d and %0d",
           c,
           e.block,
           e.handoff.decision.name(),
           e.handoff.angle,
           e.handoff.residual,
           kind,
           pilot_angle[kind],
           PILOT_RESIDUALS[kind]
           ));
    if (e.handoff.pilot_settled != (outcome == PILOT_SETTLED))
      fail($sformatf(
           "channel %0d block %0d: the reference settles %0d on the pilots, the plan %s",
           c,
           e.block,
           e.handoff.pilot_settled,
           outcome.name()
           ));
    if ((outcome == PILOT_SETTLED || outcome == PILOT_BLIND_ZERO) != (freq_derotator_handoff_s26.freq == '0))
      fail($sformatf(
           "channel %0d block %0d: handoff %0d, the plan gives %s",
           c,
           e.block,
           $signed(
               freq_derotator_handoff_s26.freq
           ),
           outcome.name()
           ));
    pilot_counts[outcome][!first]++;
  endfunction

  // A quadrant trial channel whose pilots the rule judges: hierarchical or nested 16-QAM or
  // 64-QAM
  function automatic bit quadrant_judged(int c);
    return QUADRANT_HIERARCHICAL[c] && (QUADRANT_MODES[c] inside {MODE_16QAM, MODE_64QAM});
  endfunction

  // A kind turned by 90, 180 or 270 degrees, and one that needs no step
  function automatic bit kind_turned(int kind);
    return PILOT_RESIDUALS[kind] inside {7, 8, 15, 16, 23, 24};
  endfunction

  function automatic bit kind_aligned(int kind);
    return !PILOT_DAMAGED[kind] && (PILOT_RESIDUALS[kind] inside {0, 31});
  endfunction

  // Angle of the first handoff of a quadrant trial channel, from the sums of its blocks 1 to the
  // handoff block, as the rule spans them
  function automatic longint quadrant_first_angle(int c);
    longint sum_i;
    longint sum_q;
    sum_i = 0;
    sum_q = 0;
    for (int block = 1; block <= QUADRANT_FIRST[c]; block++) begin
      sum_i += pilot_sum_i[QUADRANT_PLAN[c][block-1]];
      sum_q += pilot_sum_q[QUADRANT_PLAN[c][block-1]];
    end
    return sum_angle(sum_i, sum_q);
  endfunction

  // Angle, zero and outcome that the plan gives a quadrant trial handoff of a block from the
  // first on. The first handoff is zero where the rule judges the channel, its block is aligned
  // and the angle of all its blocks lies inside the bound. A re-estimate is zero on the same
  // terms for its own block, and on a blind channel.
  function automatic void quadrant_plan(int c, int block, output longint angle, output bit zero,
                                        output quadrant_outcome_e outcome);
    int kind;
    bit late;
    kind = QUADRANT_PLAN[c][block-1];
    late = QUADRANT_FIRST[c] > (1 << QUADRANT_BLOCKS_LOG2[c]);
    if (block == QUADRANT_FIRST[c]) begin
      angle = quadrant_first_angle(c);
      if (kind_turned(kind)) outcome = late ? QUADRANT_TURNED_LATE : QUADRANT_TURNED_OTHER_SET;
    end else begin
      angle = longint'(pilot_angle[kind]);
      outcome = (kind_turned(kind) && QUADRANT_MODES[c] != MODE_BLIND) ?
          QUADRANT_TURNED_REESTIMATE : QUADRANT_OTHER_REESTIMATE;
    end
    zero = quadrant_judged(c) && kind_aligned(kind) && angle > -2048 && angle < 2048;
    if (block != QUADRANT_FIRST[c] && QUADRANT_MODES[c] == MODE_BLIND) zero = 1'b1;
    if (block == QUADRANT_FIRST[c] && !kind_turned(kind))
      outcome = !late ? QUADRANT_ON_TIME : zero ? QUADRANT_LATE_ZERO : QUADRANT_LATE_VALUE;
  endfunction

  // Expect a quadrant trial handoff by the plan, and count it by its outcome
  function automatic void check_quadrant(int c, handoff_expect_t e);
    longint angle;
    bit zero;
    quadrant_outcome_e outcome;
    if (e.block < QUADRANT_FIRST[c] || e.block > QUADRANT_BLOCKS) begin
      fail($sformatf(
           "channel %0d: %s in block %0d, the quadrant plan hands off from block %0d to %0d",
           c,
           e.handoff.decision.name(),
           e.block,
           QUADRANT_FIRST[c],
           QUADRANT_BLOCKS
           ));
      return;
    end
    quadrant_plan(c, e.block, angle, zero, outcome);
    $display("channel %0d block %0d: %s %0d, kind %0d angle %0d residual %0d, %s", c, e.block,
             e.handoff.decision.name(), $signed(freq_derotator_handoff_s26.freq),
             QUADRANT_PLAN[c][e.block-1], e.handoff.angle, e.handoff.residual, outcome.name());
    if ((e.block == QUADRANT_FIRST[c]) != (e.handoff.decision == FREQ_HANDOFF)
        || !e.handoff.eligible || e.handoff.angle != angle)
      fail($sformatf(
           "channel %0d block %0d: %s of angle %0d, the plan gives %s of angle %0d",
           c,
           e.block,
           e.handoff.decision.name(),
           e.handoff.angle,
           (e.block == QUADRANT_FIRST[c]) ? "FREQ_HANDOFF" : "FREQ_REESTIMATE",
           angle
           ));
    if (zero != (freq_derotator_handoff_s26.freq == '0))
      fail($sformatf(
           "channel %0d block %0d: handoff %0d, the plan gives %s",
           c,
           e.block,
           $signed(
               freq_derotator_handoff_s26.freq
           ),
           zero ? "zero" : "the estimate"
           ));
    quadrant_counts[outcome]++;
  endfunction

  // Expect a quadrant trial pass 36 that hands nothing off to be block B of a deferral, or a
  // block before B
  function automatic void check_quadrant_pass(int c, freq_outcome_t result);
    int block;
    int needed;
    bit deferral;
    block = models[c].blocks;
    needed = 1 << configs[c].freq_blocks_log2;
    deferral = block == needed && QUADRANT_FIRST[c] > needed;
    if (result.decision == FREQ_RESTART
        || (result.decision == FREQ_CONTINUE && (block >= QUADRANT_FIRST[c]
                                                 || result.deferred != deferral)))
      fail($sformatf(
           "channel %0d block %0d: %s with deferral %0d, the plan hands off first at block %0d",
           c,
           block,
           result.decision.name(),
           result.deferred,
           QUADRANT_FIRST[c]
           ));
    if (result.decision == FREQ_CONTINUE && result.deferred) begin
      $display("channel %0d block %0d: first handoff deferred, kind %0d residual %0d", c, block,
               QUADRANT_PLAN[c][block-1], result.residual);
      quadrant_counts[QUADRANT_DEFERRED]++;
    end
  endfunction

  // Judge one handoff against the rule's pass 36 and, for an estimate, the true offset
  function automatic void check_handoff();
    int c;
    int log2_blocks;
    real estimate;
    real error_value;
    handoff_expect_t e;
    c = int'(freq_derotator_handoff_s26.channel);
    if (c >= NUM_CARRIERS) begin
      fail($sformatf("handoff for channel %0d, which carries no traffic", c));
      return;
    end
    e = expected[c];
    estimate = real'(freq_derotator_handoff_s26.freq) / 4294967296.0;

    // Take one block's estimate of an image channel back from its gain, whenever it comes
    if (image_channel(c) && models[c].blocks >= 1 && models[c].blocks <= UNLOCKED_BLOCKS) begin
      if (cycle == e.cycle) estimate = estimate * real'(1 << e.handoff.shift);
      image_estimates++;
      image_sum += estimate;
      image_square_sum += estimate * estimate;
      image_read_sum += real'(models[c].sum_i);
    end
    if (cycle != e.cycle) begin
      fail($sformatf(
           "channel %0d: handoff %0d at cycle %0d, the rule expects one at cycle %0d",
           c,
           freq_derotator_handoff_s26.freq,
           cycle,
           e.cycle
           ));
      return;
    end
    expected[c].cycle = -1;
    if (freq_derotator_handoff_s26.freq != e.handoff.value)
      fail($sformatf(
           "channel %0d block %0d: %s %0d, the reference gives %0d (angle %0d, shift %0d)",
           c,
           e.block,
           e.handoff.decision.name(),
           freq_derotator_handoff_s26.freq,
           e.handoff.value,
           e.handoff.angle,
           e.handoff.shift
           ));
    handoffs_in_trial[c]++;
    log2_blocks = int'(configs[c].freq_blocks_log2);
    estimate = real'(freq_derotator_handoff_s26.freq) / 4294967296.0;
    error_value = estimate - carriers[c].offset;

    unique case (trial[c])
      LOCKED_TRIAL: begin
        zero_handoffs++;
        $display("channel %0d trial %0d: handoff %0d under phase lock", c, trial[c],
                 freq_derotator_handoff_s26.freq);
        if (freq_derotator_handoff_s26.freq != '0)
          fail($sformatf(
               "channel %0d: handoff %0d under phase lock, expected 0",
               c,
               freq_derotator_handoff_s26.freq
               ));
      end
      RESTART_TRIAL: begin
        if (e.handoff.decision == FREQ_HANDOFF) begin
          restart_handoffs++;
          $display("channel %0d trial %0d: handoff from block %0d after %0d restarts", c, trial[c],
                   e.block, reference_restarts[c]);
          if (e.block != RESTART_HANDOFF_BLOCK[log2_blocks]
              || reference_restarts[c] != RESTARTS_EXPECTED)
            fail($sformatf(
                 "channel %0d: handoff from block %0d after %0d restarts, expected block %0d after %0d",
                 c,
                 e.block,
                 reference_restarts[c],
                 RESTART_HANDOFF_BLOCK[log2_blocks],
                 RESTARTS_EXPECTED
                 ));
        end else begin
          held_reestimates++;
          $display("channel %0d trial %0d: re-estimate %0d of block %0d under loop hold", c,
                   trial[c], freq_derotator_handoff_s26.freq, e.block);
          if (freq_derotator_handoff_s26.freq != '0)
            fail($sformatf(
                 "channel %0d: re-estimate %0d under loop hold, expected 0",
                 c,
                 freq_derotator_handoff_s26.freq
                 ));
        end
      end
      REESTIMATE_TRIAL: begin
        $display("channel %0d block %0d: %s %0d, shift %0d, angle %0d", c, e.block,
                 e.handoff.decision.name(), freq_derotator_handoff_s26.freq, e.handoff.shift,
                 e.handoff.angle);
        if ((e.block == 1) != (e.handoff.decision == FREQ_HANDOFF))
          fail($sformatf("channel %0d: %s in block %0d", c, e.handoff.decision.name(), e.block));
        if (e.block >= 2 && e.block <= UNLOCKED_BLOCKS) begin
          unlocked_reestimates++;
          if (e.handoff.shift != EXPECTED_SHIFTS[e.block])
            fail($sformatf(
                 "channel %0d block %0d: shift %0d, the sequence gives %0d",
                 c,
                 e.block,
                 e.handoff.shift,
                 EXPECTED_SHIFTS[e.block]
                 ));
        end
        if (e.block > UNLOCKED_BLOCKS) begin
          locked_reestimates++;
          if (freq_derotator_handoff_s26.freq != '0)
            fail($sformatf(
                 "channel %0d block %0d: re-estimate %0d under phase lock",
                 c,
                 e.block,
                 freq_derotator_handoff_s26.freq
                 ));
        end
      end
      SETTLED_TRIAL: begin
        check_settled(c, e);
      end
      PILOT_TRIAL: begin
        check_pilot(c, e);
      end
      QUADRANT_TRIAL: begin
        check_quadrant(c, e);
      end
      LEVEL_TRIAL: begin
        $display("channel %0d block %0d: %s %0d at target %0d", c, e.block,
                 e.handoff.decision.name(), freq_derotator_handoff_s26.freq,
                 $signed(configs[c].gain_target));
      end
      default: begin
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
    endcase
  endfunction

  // Step of the settled trial's table that a block's first payload symbol reads, or -1 before it
  function automatic int settled_step(int c, int block);
    return block - ((c % 2 == 0) ? 1 : 4);
  endfunction

  // Expect the settled trial's handoffs: zero under L, zero under the settled judgement on a QPSK
  // channel, first handoff or re-estimate, and the reference's value, which is not zero, with
  // both clear and for a blind first handoff under the judgement alone
  function automatic void check_settled(int c, handoff_expect_t e);
    int step;
    int group;
    int kind;
    bit settled;
    bit locked;
    bit blind;
    group = c % SETTLED_GROUPS;
    blind = blind_channel(c);
    step  = settled_step(c, e.block);
    if (step < 0 || step >= (blind ? 1 : SETTLED_HANDOFFS)) begin
      fail($sformatf(
           "channel %0d: %s in block %0d, outside the settled table",
           c,
           e.handoff.decision.name(),
           e.block
           ));
      return;
    end
    settled = SETTLED_PLAN[group][step];
    locked = SETTLED_LOCK_PLAN[group][step];
    kind = (step == 0) ? 0 : 1;
    $display("channel %0d block %0d: %s %0d with L %0d settled %0d blind %0d, angle %0d shift %0d",
             c, e.block, e.handoff.decision.name(), $signed(freq_derotator_handoff_s26.freq),
             locked, settled, blind, e.handoff.angle, e.handoff.shift);
    if ((step == 0) != (e.handoff.decision == FREQ_HANDOFF) || !e.handoff.eligible
        || e.handoff.angle == 0)
      fail($sformatf(
           "channel %0d block %0d: %s, eligible %0d, angle %0d; the case wants %s with a sum to hand off",
           c,
           e.block,
           e.handoff.decision.name(),
           e.handoff.eligible,
           e.handoff.angle,
           (step == 0) ? "FREQ_HANDOFF" : "FREQ_REESTIMATE"
           ));
    if (locked || (settled && !blind)) begin
      if (locked) settled_locked_zeros++;
      else settled_zeros[kind]++;
      if (freq_derotator_handoff_s26.freq != '0)
        fail($sformatf(
             "channel %0d block %0d: %s %0d with L %0d and settled %0d, expected 0",
             c,
             e.block,
             e.handoff.decision.name(),
             $signed(
                 freq_derotator_handoff_s26.freq
             ),
             locked,
             settled
             ));
    end else begin
      if (blind) blind_values++;
      else clear_values[kind]++;
      if (freq_derotator_handoff_s26.freq == '0 || freq_derotator_handoff_s26.freq != e.handoff.value)
        fail($sformatf(
             "channel %0d block %0d: %s %0d with L clear, settled %0d and blind %0d, expected the reference's %0d",
             c,
             e.block,
             e.handoff.decision.name(),
             $signed(
                 freq_derotator_handoff_s26.freq
             ),
             settled,
             blind,
             $signed(
                 e.handoff.value
             )
             ));
    end
  endfunction

  // Expect the level trial's outcome of each block: a restart below W, the handoff at W, then a
  // zero re-estimate below W and a value at W
  function automatic void check_level(int c, freq_outcome_t result);
    int index;
    int block;
    longint want;
    freq_decision_e decision;
    index = c % 4;
    block = models[c].blocks;
    if (block < 1 || block > LEVEL_BLOCKS) return;
    want = level_limit[index] - ((block % 2 == 1) ? 1 : 0);
    decision = (block == 1) ? FREQ_RESTART : (block == 2) ? FREQ_HANDOFF : FREQ_REESTIMATE;
    level_checks++;
    $display("channel %0d block %0d: sum (%0d, %0d) against W = %0d, %s, value %0d", c, block,
             result.read_i, result.read_q, level_limit[index], result.decision.name(),
             result.value);
    if (result.read_i != want || result.decision != decision || result.weak_read != (block % 2 == 1)
        || (block == LEVEL_BLOCKS && result.value == '0))
      fail($sformatf(
           "channel %0d block %0d: the level block summed to %0d and gave %s, expected %0d and %s",
           c,
           block,
           result.read_i,
           result.decision.name(),
           want,
           decision.name()
           ));
  endfunction

  // Apply the handoff rule to a frame pass at stage 10. Only the frame position comes from the
  // flags, and the labels, sum, restarts and handoffs follow from the symbols.
  function automatic void reference_pass();
    int c;
    int position;
    longint stripped_i;
    longint stripped_q;
    longint product_i;
    longint product_q;
    freq_outcome_t result;
    union_expect_t check;
    int slot;
    summed_s10 = 1'b0;
    slot = (cycle + UNION_DELAY) % RING;
    union_ring[slot] = '{check: UNION_FREE, frame: 1'b0, channel: 0, position: 0, default: 0};
    if (!(derotator_frame_pass_s10.valid && derotator_frame_pass_s10.strobe
          && !derotator_frame_pass_s10.drain))
      return;
    c = int'(derotator_frame_pass_s10.channel);
    union_ring[slot].frame = 1'b1;
    union_ring[slot].channel = c;
    if (c >= NUM_CARRIERS) return;
    if (!frame_symbol_flags_s10.frame_lock) begin
      reference_locked[c] = 1'b0;
      return;
    end
    if (!reference_locked[c]) begin
      reference_locked[c] = 1'b1;
      model_lock(models[c]);
    end
    position = int'(frame_symbol_flags_s10.frame_position);
    check = union_ring[slot];
    check.position = position;

    // Count a label within 45 degrees of the pilot's as a match, then sum positions 0 to 34
    if (position < PILOT_LENGTH) begin
      strip_pilot(longint'(derotator_frame_pass_s10.symbol.i),
                  longint'(derotator_frame_pass_s10.symbol.q), position, stripped_i, stripped_q);
      if (position == 0) begin
        reference_matches[c] = 0;
      end else if (models[c].blocks >= 1) begin
        lag_product(stripped_i, stripped_q, models[c].previous_i, models[c].previous_q, product_i,
                    product_q);
        if (product_i > product_q && product_i > -product_q) reference_matches[c]++;
      end
      summed_s10 = model_pilot(
          models[c],
          position,
          longint'(derotator_frame_pass_s10.symbol.i),
          longint'(derotator_frame_pass_s10.symbol.q)
      );
      if (summed_s10) begin
        check.check = UNION_SUM;
        check.sum_i = models[c].sum_i;
        check.sum_q = models[c].sum_q;
        check.previous_i = models[c].previous_i;
        check.previous_q = models[c].previous_q;
      end else if (models[c].blocks >= 1) begin
        check.check = UNION_NONE;
      end
      if (position == PILOT_RESOLVE_LENGTH)
        model_resolve(models[c], reference_matches[c] >= CONFIRM_THRESHOLD);
      if (position == PILOT_LENGTH - 1) block_found[c] = reference_matches[c] >= CONFIRM_THRESHOLD;
    end

    // Restart, hand off or re-estimate at the first payload symbol
    if (position == HANDOFF_POSITION && models[c].blocks >= 1) begin
      result = model_first_payload(
          models[c],
          block_found[c],
          phase_lock_first_payload[c],
          settled_first_payload[c],
          derotator_frame_pass_s10.loop_hold,
          derotator_frame_pass_s10.configuration.constellation_mode,
          derotator_frame_pass_s10.configuration.hierarchical,
          1 << configs[c].freq_blocks_log2,
          configs[c].gain_target
      );
      // The classifier's window takes the union from pass 36 of an armed blind frame
      check.check = (result.blind && models[c].armed) ? UNION_FREE : UNION_NONE;
      if (trial[c] == LEVEL_TRIAL) check_level(c, result);
      if (trial[c] == QUADRANT_TRIAL && result.decision inside {FREQ_CONTINUE, FREQ_RESTART})
        check_quadrant_pass(c, result);
      if (result.decision == FREQ_RESTART) begin
        check.check = UNION_RESTART;
        reference_restarts[c]++;
        $display("channel %0d: block %0d with %0d matches and sum (%0d, %0d) restarts the sum", c,
                 models[c].blocks, reference_matches[c], result.read_i, result.read_q);
      end
      if (result.decision inside {FREQ_HANDOFF, FREQ_REESTIMATE}) begin
        if (expected[c].cycle >= 0)
          fail($sformatf("channel %0d: handoff of cycle %0d never came", c, expected[c].cycle));
        expected[c] = '{cycle: cycle + HANDOFF_DELAY, block: models[c].blocks, handoff: result};
        handoffs_decided[c]++;
      end
    end
    union_ring[slot] = check;

    // Expect the first handoff's apply from position 43 of its own frame, and a re-estimate's
    // from position 162 of every armed frame
    if ((position == HANDOFF_APPLY_WRITER && models[c].handed_off && !models[c].armed)
        || (position == REESTIMATE_APPLY_WRITER && models[c].armed))
      apply_ring[(cycle+UPDATE_DELAY)%RING] = '{
          valid: 1'b1,
          channel: c,
          position: position,
          apply_count: derotator_frame_pass_s10.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS)
      };

    // End the trial once its last handoff has been applied
    if (position == (models[c].armed ? REESTIMATE_APPLY_WRITER : HANDOFF_APPLY_WRITER) + 1
        && handoffs_decided[c] >= trial_handoffs(
            c
        ) && pause[c] == 0 && !clear_due[c]) begin
      pause[c] = PAUSE_CYCLES;
      clear_due[c] = 1'b1;
    end
  endfunction

  // Compare the union write of the pass that reached stage 14. A summed pilot writes the
  // reference's fields and puts back every other bit as the pass read it.
  function automatic void check_union();
    union_expect_t e;
    union_ctx_t seen;
    union_ctx_t kept;
    union_ctx_t mask;
    bit write;
    e = union_ring[cycle%RING];
    union_ring[cycle%RING].check = UNION_FREE;
    union_ring[cycle%RING].frame = 1'b0;
    write = u_dut.union_write_s14;
    seen = u_dut.union_write_data_s14;
    if (write && !e.frame) begin
      fail("union write without a frame pass");
      return;
    end
    if (!e.frame || e.channel >= NUM_CARRIERS) return;
    mask = planned_estimator_bits();
    kept = last_union[e.channel];
    unique case (e.check)
      UNION_NONE: begin
        union_checks++;
        if (write)
          fail($sformatf(
               "channel %0d: union write at position %0d, none expected", e.channel, e.position));
      end
      UNION_SUM, UNION_RESTART: begin
        union_checks++;
        if (!write) begin
          fail($sformatf("channel %0d: no union write at position %0d", e.channel, e.position));
        end else begin
          if ((seen & ~mask) != (kept & ~mask))
            fail($sformatf(
                 "channel %0d: union write at position %0d changes bits outside the estimator's: %h, read %h",
                 e.channel,
                 e.position,
                 seen & ~mask,
                 kept & ~mask
                 ));
          if (longint'(seen.freq.sum_i) != e.sum_i || longint'(seen.freq.sum_q) != e.sum_q
              || (e.check == UNION_SUM && (longint'(seen.freq.previous_i) != e.previous_i
                                           || longint'(seen.freq.previous_q) != e.previous_q)))
            fail($sformatf(
                 "channel %0d: union write at position %0d holds sum (%0d, %0d) previous (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
                 e.channel,
                 e.position,
                 seen.freq.sum_i,
                 seen.freq.sum_q,
                 seen.freq.previous_i,
                 seen.freq.previous_q,
                 e.sum_i,
                 e.sum_q,
                 e.previous_i,
                 e.previous_q
                 ));
        end
      end
      default: ;
    endcase
    if (write) last_union[e.channel] = seen;
  endfunction

  // Compare the update write at stage 13: the handoff apply from position 43 of every frame
  // from the handoff on, and no other
  function automatic void check_apply();
    apply_expect_t e;
    update_write_t write;
    e = apply_ring[cycle%RING];
    apply_ring[cycle%RING].valid = 1'b0;
    write = frame_derotator_update_s13;
    if (e.valid) begin
      apply_checks++;
      if (e.position == REESTIMATE_APPLY_WRITER) reestimate_applies++;
      if (!write.valid || write.value.kind != UPDATE_HANDOFF || int'(write.channel) != e.channel
          || write.apply_count != e.apply_count || write.value.payload != '0
          || write.increment_q != '0)
        fail($sformatf(
             "channel %0d: handoff apply %p, expected one from position %0d with count %0d",
             e.channel,
             write,
             e.position,
             e.apply_count
             ));
    end else if (write.valid && write.value.kind == UPDATE_HANDOFF) begin
      fail($sformatf("handoff apply %p not expected", write));
    end
  endfunction

  // Build the next pass of a random eligible channel
  function automatic symbol_pass_t issue();
    symbol_pass_t pass;
    int eligible[$];
    int c;
    real i_value;
    real q_value;
    real image_i;
    real image_q;
    int tp;
    bit pilot;
    int index;
    int symbol_i;
    int symbol_q;
    longint a;
    longint b;
    int kind;
    real turn;
    pass = '0;
    built_valid = 1'b0;
    if (!rst_n) return pass;
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      if (cycle - last_issue[k] >= MIN_SPACING && pause[k] == 0 && !clear_due[k]
          && trial[k] < TRIALS)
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

    // Number the block that starts, as the reference will count it
    if (carriers[c].position == 0 && carriers[c].lead.size() == 0)
      tx_block[c] = reference_locked[c] ? models[c].blocks + 1 : 0;

    // Raise B to 2 from block 2 of the quadrant trial's raised channel, after its first handoff
    if (trial[c] == QUADRANT_TRIAL && c == QUADRANT_RAISED && carriers[c].position == 0
        && tx_block[c] == 2)
      configs[c].freq_blocks_log2 = 2'd1;

    // Send block 1 weak and block 2 without pilots in the restart trial
    if (restart_trial(c) && carriers[c].position == 0 && carriers[c].lead.size() == 0) begin
      weak_block[c] = reference_locked[c] && models[c].blocks == 0;
      carriers[c].pilots_on = !(reference_locked[c] && models[c].blocks == 1);
      if (weak_block[c]) $display("channel %0d: block 1 sent at an eighth of the level", c);
      if (!carriers[c].pilots_on) $display("channel %0d: block 2 sent without pilots", c);
    end

    // Turn the image channels to a new residual phase in every block
    if (image_channel(c) && carriers[c].position == 0)
      carriers[c].phase_degrees = RESIDUAL_SPAN_DEGREES * (2.0 * uniform() - 1.0);

    // Hold the loop at the first payload symbol after the restart trial's handoff, and give
    // pass 36 the lock state and the settled judgement of its trial and block
    if (carriers[c].position == PILOT_LENGTH - 1) begin
      phase_lock_first_payload[c] = locked_trial(c) ||
          (trial[c] == REESTIMATE_TRIAL && models[c].blocks > UNLOCKED_BLOCKS);
      settled_first_payload[c] = 1'b0;
      if (trial[c] == SETTLED_TRIAL) begin
        index = settled_step(c, models[c].blocks);
        settled_first_payload[c] = (index < 0)
            || SETTLED_PLAN[c%SETTLED_GROUPS][index%SETTLED_HANDOFFS];
        phase_lock_first_payload[c] = (index >= 0)
            && SETTLED_LOCK_PLAN[c%SETTLED_GROUPS][index%SETTLED_HANDOFFS];
      end
    end
    if (carriers[c].position == HANDOFF_POSITION)
      pass.loop_hold = restart_trial(c) && models[c].handed_off;

    carriers[c].next(i_value, q_value, tp, pilot);
    if (weak_block[c] && tp >= 0 && tp < PILOT_LENGTH) begin
      i_value *= WEAK_LEVEL;
      q_value *= WEAK_LEVEL;
    end

    // Image of the modulator: I stays, Q takes g*(Q*cos(phi) - I*sin(phi))
    if (image_channel(c)) begin
      image_i = i_value;
      image_q = $pow(10.0, IMAGE_GAIN_DB / 20.0) *
          (q_value * $cos(IMAGE_PHASE_DEGREES * PI / 180.0) -
           i_value * $sin(IMAGE_PHASE_DEGREES * PI / 180.0));
      i_value = image_i;
      q_value = image_q;
    end
    pass.strobe = 1'b1;
    pass.symbol_count = symbol_count_t'(symbol_counts[c]);
    pass.symbol.i = quantize(i_value);
    pass.symbol.q = quantize(q_value);

    // Send the level trial's pilots exactly, one below W in odd blocks and at W in even ones
    if (trial[c] == LEVEL_TRIAL) begin
      index = (tx_block[c] % 2 == 1) ? 0 : 1;
      if (tp >= 0 && tp < PILOT_LENGTH) begin
        level_pilot(level_amplitude[c%4][index], level_split[c%4][index], level_tail[c%4][index],
                    (tp == PILOT_LENGTH - 1) ? 0 : tp, a, b);
        unstrip_pilot(a, b, tp, symbol_i, symbol_q);
      end else begin
        symbol_i = ($urandom_range(1) ? 16 : -16) * level_amplitude[c%4][1];
        symbol_q = ($urandom_range(1) ? 16 : -16) * level_amplitude[c%4][1];
      end
      pass.symbol.i = sample_word_t'(symbol_i);
      pass.symbol.q = sample_word_t'(symbol_q);
    end

    // Send the pilot or quadrant trial's block of the plan. The timing symbols are turned by a
    // new phase in every block, which the derotator model takes off again.
    if (trial[c] == PILOT_TRIAL || trial[c] == QUADRANT_TRIAL) begin
      if (tp == 0) pilot_turn[c] = 2.0 * PI * uniform();
      if (tp >= 0 && tp < PILOT_LENGTH) begin
        kind = PILOT_ACQUIRE_KIND;
        if (trial[c] == PILOT_TRIAL && tx_block[c] >= 1 && tx_block[c] <= PILOT_BLOCKS)
          kind = PILOT_PLAN[c][tx_block[c]-1];
        if (trial[c] == QUADRANT_TRIAL && tx_block[c] >= 1 && tx_block[c] <= QUADRANT_BLOCKS)
          kind = QUADRANT_PLAN[c][tx_block[c]-1];
        pilot_stripped(kind, tp, a, b);
        unstrip_pilot(a, b, tp, symbol_i, symbol_q);
      end else begin
        symbol_i = ($urandom_range(1) ? 16 : -16) * PILOT_PAYLOAD_LEVEL;
        symbol_q = ($urandom_range(1) ? 16 : -16) * PILOT_PAYLOAD_LEVEL;
      end
      turn = pilot_turn[c];
      built_valid = 1'b1;
      built_symbol = '{i: signal_t'(symbol_i), q: signal_t'(symbol_q)};
      pass.symbol.i =
          quantize((real'(symbol_i) * $cos(turn) - real'(symbol_q) * $sin(turn)) / SIGNAL_SCALE);
      pass.symbol.q =
          quantize((real'(symbol_i) * $sin(turn) + real'(symbol_q) * $cos(turn)) / SIGNAL_SCALE);
    end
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
    pilot_outcome_e outcome;
    quadrant_outcome_e quadrant_outcome;
    longint quadrant_angle;
    bit quadrant_zero;
    real rms[4];
    real mean;
    real deviation;
    real quantization_bias;
    real bias_bound;

    errors = 0;
    zero_handoffs = 0;
    restart_handoffs = 0;
    held_reestimates = 0;
    unlocked_reestimates = 0;
    locked_reestimates = 0;
    level_checks = 0;
    settled_zeros = '{0, 0};
    clear_values = '{0, 0};
    blind_values = 0;
    settled_locked_zeros = 0;
    reestimate_applies = 0;
    union_checks = 0;
    apply_checks = 0;
    image_estimates = 0;
    image_sum = 0.0;
    image_square_sum = 0.0;
    image_read_sum = 0.0;
    reset_cycle = -1;
    traffic_start = SWEEP_HOLD_CYCLES;
    last_clear = -CLEAR_SPAN - 1;
    summed_s10 = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    timing_frame_pass_s0 = '0;
    derotator_frame_pass_s10 = '0;
    ingress_ctx_clear = '0;
    for (int k = 0; k < DEROTATOR_LATENCY; k++) rotated_delay[k] = '0;
    for (int k = 0; k < RING; k++) begin
      union_ring[k] = '{check: UNION_FREE, frame: 1'b0, default: 0};
      apply_ring[k] = '{valid: 1'b0, channel: 0, position: 0, apply_count: '0};
    end

    // Expect the estimator's fields where the plan places them
    if (estimator_bits() != planned_estimator_bits())
      fail($sformatf(
           "union_freq_t places the estimator's fields at %h, the plan at %h",
           estimator_bits(),
           planned_estimator_bits()
           ));

    // Find the level blocks one below W and at W for each target
    for (int k = 0; k < 4; k++) begin
      level_limit[k] = weak_limit(8'(LEVEL_TARGETS[k]));
      for (int h = 0; h < 2; h++)
      find_level_block(level_limit[k] - 1 + h, level_amplitude[k][h], level_split[k][h],
                       level_tail[k][h]);
      $display("target %0d: W = %0d, blocks (%0d, %0d, %0d) and (%0d, %0d, %0d)", LEVEL_TARGETS[k],
               level_limit[k], level_amplitude[k][0], level_split[k][0], level_tail[k][0],
               level_amplitude[k][1], level_split[k][1], level_tail[k][1]);
    end

    // Build the blocks of the pilot trial and count the outcomes of its plan
    pilot_counts   = '{default: 0};
    pilot_expected = '{default: 0};
    for (int k = 0; k < PILOT_KINDS; k++) build_pilot_kind(k);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      pilot_turn[c] = 0.0;
      for (int block = 1; block <= PILOT_BLOCKS; block++)
      pilot_expected[pilot_plan_outcome(c, block)][block>1]++;
    end

    // Count the outcomes of the quadrant plan
    quadrant_counts   = '{default: 0};
    quadrant_expected = '{default: 0};
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (QUADRANT_FIRST[c] > (1 << QUADRANT_BLOCKS_LOG2[c]))
        quadrant_expected[QUADRANT_DEFERRED]++;
      for (int block = QUADRANT_FIRST[c]; block <= QUADRANT_BLOCKS; block++) begin
        quadrant_plan(c, block, quadrant_angle, quadrant_zero, quadrant_outcome);
        quadrant_expected[quadrant_outcome]++;
      end
    end

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      configs[c] = CONFIG_RESET;
      last_issue[c] = -100;
      last_union[c] = '0;
      pause[c] = 0;
      clear_due[c] = 1'b0;
      trial[c] = 0;
      phase_lock_first_payload[c] = 1'b0;
      settled_first_payload[c] = 1'b0;
      start_trial(c);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("holding passes and clears for %0d cycles while the banks sweep", SWEEP_HOLD_CYCLES);

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;
      if (freq_derotator_handoff_s26.valid) check_handoff();
      for (int c = 0; c < NUM_CARRIERS; c++)
      if (expected[c].cycle >= 0 && cycle > expected[c].cycle) begin
        fail($sformatf(
             "channel %0d: no handoff at cycle %0d, the rule expects %s %0d of block %0d",
             c,
             expected[c].cycle,
             expected[c].handoff.decision.name(),
             expected[c].handoff.value,
             expected[c].block
             ));
        expected[c].cycle = -1;
      end
      if (rst_n) begin
        check_union();
        check_apply();
      end
      summed_before = summed_s10;
      reference_pass();

      // Reset the unit in mid-traffic, and expect no lock right after it. The reset comes one
      // cycle after a summed pilot, so that the pilot is still inside the estimator.
      if (reset_cycle < 0 && cycle >= RESET_CYCLE && summed_before) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        reset_cycle   = cycle;
        traffic_start = reset_cycle + RESET_LENGTH + SWEEP_HOLD_CYCLES;
        rst_n <= 1'b0;
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          if (expected[c].cycle >= 0) handoffs_decided[c]--;
          expected[c].cycle = -1;
          last_union[c] = '0;
        end
        for (int k = 0; k < RING; k++) begin
          union_ring[k].check = UNION_FREE;
          union_ring[k].frame = 1'b0;
          apply_ring[k].valid = 1'b0;
        end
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

      // Clear a paused channel once its passes have left, then start its next trial. Clears
      // come at most once per CLEAR_SPAN cycles, and the cleared channel waits RESTART_GAP
      // cycles for its next pass, as the ingress spaces them for the banks' wipes.
      clear = '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (pause[c] > 0) begin
          pause[c]--;
          if (pause[c] == 0 && clear_due[c] && clear.valid == 1'b0 && cycle >= traffic_start
              && cycle - last_clear > CLEAR_SPAN) begin
            clear = '{valid: 1'b1, channel: channel_t'(c)};
            clear_due[c] = 1'b0;
            pause[c] = RESTART_GAP;
            last_clear = cycle;
            last_union[c] = '0;
            trial[c]++;
            if (trial[c] < TRIALS) start_trial(c);
          end else if (pause[c] == 0 && clear_due[c]) begin
            pause[c] = 1;
          end
        end
      end
      ingress_ctx_clear <= clear;

      // Issue no pass during a sweep or in a clear's cycle, so that every wipe finds a cycle
      // without an owner write
      if (cycle < traffic_start || clear.valid) begin
        pass = '0;
        built_valid = 1'b0;
      end else begin
        pass = issue();
      end
      timing_frame_pass_s0 <= pass;
      derotator_frame_pass_s10 <= rotated_delay[DEROTATOR_LATENCY-1];
      for (int k = DEROTATOR_LATENCY - 1; k > 0; k--) rotated_delay[k] = rotated_delay[k-1];
      rotated_delay[0] = pass_through(pass);
      if (built_valid) rotated_delay[0].symbol = built_symbol;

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
    $display("%0d handoffs after restarts and %0d held re-estimates, expected %0d each",
             restart_handoffs, held_reestimates, NUM_CARRIERS);
    if (restart_handoffs != NUM_CARRIERS || held_reestimates != NUM_CARRIERS)
      fail("handoffs or re-estimates of the restart trial missing");
    $display("%0d re-estimates with L clear and %0d with L set, expected %0d and %0d",
             unlocked_reestimates, locked_reestimates, NUM_CARRIERS * (UNLOCKED_BLOCKS - 1),
             NUM_CARRIERS * (REESTIMATE_BLOCKS - UNLOCKED_BLOCKS));
    if (unlocked_reestimates != NUM_CARRIERS * (UNLOCKED_BLOCKS - 1)
        || locked_reestimates != NUM_CARRIERS * (REESTIMATE_BLOCKS - UNLOCKED_BLOCKS))
      fail("re-estimates of the re-estimate trial missing");
    $display("%0d level blocks judged, expected %0d", level_checks, NUM_CARRIERS * LEVEL_BLOCKS);
    if (level_checks != NUM_CARRIERS * LEVEL_BLOCKS) fail("level blocks missing");
    $display(
        "settled trial: %0d and %0d settled first handoffs and re-estimates of zero, %0d and %0d with a value, %0d blind first handoffs with a value, %0d zeros under L",
        settled_zeros[0], settled_zeros[1], clear_values[0], clear_values[1], blind_values,
        settled_locked_zeros);
    if (settled_zeros[0] != NUM_CARRIERS / 4 || settled_zeros[1] != NUM_CARRIERS / 2
        || clear_values[0] != NUM_CARRIERS / 4 || clear_values[1] != NUM_CARRIERS / 2
        || blind_values != NUM_CARRIERS / 4 || settled_locked_zeros != 3 * NUM_CARRIERS / 4)
      fail($sformatf(
           "handoffs of the settled trial missing, expected %0d, %0d, %0d, %0d, %0d and %0d",
           NUM_CARRIERS / 4,
           NUM_CARRIERS / 2,
           NUM_CARRIERS / 4,
           NUM_CARRIERS / 2,
           NUM_CARRIERS / 4,
           3 * NUM_CARRIERS / 4
           ));
    for (int k = 0; k < PILOT_OUTCOMES; k++) begin
      outcome = pilot_outcome_e'(k);
      $display("pilot trial %s: %0d first handoffs and %0d re-estimates, expected %0d and %0d",
               outcome.name(), pilot_counts[k][0], pilot_counts[k][1], pilot_expected[k][0],
               pilot_expected[k][1]);
      if (pilot_counts[k] != pilot_expected[k])
        fail($sformatf("pilot trial handoffs of outcome %s missing", outcome.name()));
      if (outcome != PILOT_BLIND_ZERO && (pilot_expected[k][0] == 0 || pilot_expected[k][1] == 0))
        fail($sformatf(
             "the pilot plan has no first handoff or no re-estimate of outcome %s", outcome.name()
             ));
    end
    for (int k = 0; k < QUADRANT_OUTCOMES; k++) begin
      quadrant_outcome = quadrant_outcome_e'(k);
      $display("quadrant trial %s: %0d, expected %0d", quadrant_outcome.name(), quadrant_counts[k],
               quadrant_expected[k]);
      if (quadrant_counts[k] != quadrant_expected[k] || quadrant_expected[k] == 0)
        fail($sformatf("quadrant trial outcome %s missing", quadrant_outcome.name()));
    end
    $display("%0d union writes and %0d handoff applies checked, %0d of them from position %0d",
             union_checks, apply_checks, reestimate_applies, REESTIMATE_APPLY_WRITER);
    if (reestimate_applies == 0) fail("no re-estimate apply checked");

    // Judge the image bias of the one-block estimates at zero offset. The image leaves no bias
    // over products 1 to 34, so the mean may differ from zero by the mean rounding error of each
    // product's imaginary term (1/128 LSB of 34 terms against the real sum, because ties round
    // up), by the floor of the gain shift, and by four standard errors of the noise.
    if (image_estimates != NUM_CARRIERS / 2 * UNLOCKED_BLOCKS)
      fail($sformatf(
           "%0d image estimates, expected %0d", image_estimates, NUM_CARRIERS / 2 * UNLOCKED_BLOCKS
           ));
    if (image_estimates > 1) begin
      mean = image_sum / real'(image_estimates);
      deviation = $sqrt((image_square_sum / real'(image_estimates) - mean * mean)
                        * real'(image_estimates) / real'(image_estimates - 1));
      quantization_bias = TERM_ROUNDING_BIAS * real'(LAST_SUMMED)
          / (image_read_sum / real'(image_estimates)) / (2.0 * PI);
      bias_bound = quantization_bias + real'(1 << MAX_SHIFT) / 1048576.0
          + BIAS_SIGMAS * deviation / $sqrt(real'(image_estimates));
      $display("image: %0d one-block estimates, mean %0.7f, deviation %0.7f, bound %0.7f",
               image_estimates, mean, deviation, bias_bound);
      if (mean > bias_bound || mean < -bias_bound)
        fail($sformatf("image bias %0.7f cycle per symbol beyond %0.7f", mean, bias_bound));
    end
    if (reset_cycle < 0) fail("no reset in mid-traffic");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Hand over a sign pair with every frame pass. The first payload symbol reads the lock state
  // of its trial and block, and every other pass takes it from its symbol count. Pilot 35 reads
  // the opposite state, so that a handoff that took L from it would be wrong, except in the
  // re-estimate trial, where it reads the same and a handoff at pilot 35 shows its image bias.
  logic sign_frame_s10;
  logic first_payload_s10;
  logic pilot_end_s10;
  logic trial_lock_s10;
  logic locked_s10;
  logic settled_s10;
  logic idle_settled;
  logic [13:11] settled_delay;
  iq_signs_t signs_s11;

  assign sign_frame_s10 = derotator_frame_pass_s10.valid && derotator_frame_pass_s10.strobe
      && !derotator_frame_pass_s10.drain;
  assign first_payload_s10 = frame_symbol_flags_s10.frame_lock
      && frame_symbol_flags_s10.frame_position == FRAME_COUNT_WIDTH'(HANDOFF_POSITION);
  assign pilot_end_s10 = frame_symbol_flags_s10.frame_lock
      && frame_symbol_flags_s10.frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1);
  assign trial_lock_s10 = phase_lock_first_payload[int'(derotator_frame_pass_s10.channel)];
  assign locked_s10 = first_payload_s10 ? trial_lock_s10
      : pilot_end_s10 ? (trial[int'(derotator_frame_pass_s10.channel)] == REESTIMATE_TRIAL)
      == trial_lock_s10 : derotator_frame_pass_s10.symbol_count[0];

  // Give the first payload symbol the settled judgement of its trial and block, and pilot 35 and
  // every other frame pass the opposite, so that a handoff gated by another pass's judgement is
  // wrong. Cycles without a frame pass alternate.
  assign settled_s10 = !sign_frame_s10 ? idle_settled
      : first_payload_s10 ? settled_first_payload[int'(derotator_frame_pass_s10.channel)]
      : !settled_first_payload[int'(derotator_frame_pass_s10.channel)];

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

  // Delay the judgement to Y14
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_settled <= 1'b0;
      settled_delay <= '0;
      detector_frame_settled_s14 <= 1'b0;
    end else begin
      idle_settled <= !idle_settled;
      settled_delay <= {settled_delay[12:11], settled_s10};
      detector_frame_settled_s14 <= settled_delay[13];
    end
  end

endmodule
