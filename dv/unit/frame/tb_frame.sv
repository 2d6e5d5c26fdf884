// Frame sync testbench
module tb_frame;
  import jd_pkg::*;
  import tb_frame_pkg::*;

  localparam int NUM_CARRIERS = 44;
  localparam int RUN_FRAMES = 9;
  localparam int SLIP_FRAME = 6;
  localparam int SLIP_POSITION = 700;
  localparam int RECORD_DEPTH = 32;
  localparam int WATCHDOG_CYCLES = 1000000;
  // Idle cycles after reset, while the banks sweep their clear words into every row
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS + 2;
  localparam int CLASS_DELAY = 15;
  localparam int HANDOFF_DELAY = 27;
  localparam int SETTLED_DELAY = DEROTATOR_LATENCY + 4;
  // Blind carriers with a QPSK payload and no residual rotation once the pilots are resolved
  localparam int CLASS_QPSK_CARRIERS[3] = '{5, 12, 13};
  // Blind carriers turned by 90 degrees, one with a silent payload that never wins a verdict
  localparam int SILENT_CARRIER = 28;
  localparam int WINNER_CARRIER = 29;
  // The winner carrier runs at 40 dB so that its pilot sums resolve 11.25 degrees without doubt.
  // Its payload is silent in two frames, which are held. It drifts by 8 degrees
  // in the first, which the next block steps out at 11.25 degrees. The frame after the second is
  // committed to QPSK and drifts by 11.25 degrees besides its slip, and the next one back to
  // blind, whose block must resolve at 22.5 degrees because the QPSK frame cleared the held word.
  localparam int HELD_CARRIER = WINNER_CARRIER;
  localparam int HELD_FRAME = 4;
  localparam real HELD_DRIFT = 8.0;
  localparam real ANNOUNCED_DRIFT = 11.25;
  // Noise-free carriers that send one directed block before their first frame, whose
  // differential labels match the pilot in exactly 24 and 23 of 35 labels
  localparam int DIRECTED_CARRIERS[2] = '{30, 31};
  localparam int DIRECTED_MATCHES[2] = '{24, 23};
  // Detection threshold of the acquisition rule in the frame chapter
  localparam int DETECT_THRESHOLD = 24;
  // The directed carriers turn pilot symbols by 180 degrees in the block of one frame, so that it
  // has exactly 18 and 17 matches, at the confirmation threshold and one below. Both drop lock on
  // a single missed block.
  localparam int DAMAGED_FRAME = 5;
  localparam int DAMAGED_MATCHES[2] = '{18, 17};
  localparam int CONFIRM_THRESHOLD = 18;
  // The directed carrier whose damaged block is confirmed turns by 90 degrees in the frame before
  // it. That block has only 16 matches through pilot 32, so it resolves nothing, and the next
  // block reports the slip.
  localparam int UNTRUSTED_CARRIER = DIRECTED_CARRIERS[0];
  localparam real UNTRUSTED_TURN = 90.0;
  // The same carrier turns again before frame 7, whose block has 17 matches through pilot 31, a
  // match at pilot 32 and 18 in all. It reaches the threshold through pilot 32, so that block
  // resolves the turn itself.
  localparam int BOUNDARY_FRAME = 7;

  // Carriers 32 to 40 sit at the middle of the sectors r32 of 6, 7, 8, 9, 15, 16, 23, 24 and 25
  // at 40 dB, so their first resolved block is judged a quadrant step away or just beside one
  localparam int QUADRANT_RESIDUALS[9] = '{6, 7, 8, 9, 15, 16, 23, 24, 25};
  localparam int RESIDUAL_SECTORS = 32;

  // Carriers 41 to 43 turn by 90 degrees after block B+1 of their lock. On the hierarchical
  // 16-QAM carrier (B = 1) and the nested 64-QAM carrier (B = 2) block B+2 is still acquisition,
  // so they turn again after it and block B+3 reports the slip. The 16-QAM carrier without the
  // bit reports its first turn.
  localparam int LATE_CARRIERS[3] = '{41, 42, 43};
  localparam bit LATE_HIERARCHICAL[3] = '{1'b1, 1'b1, 1'b0};
  localparam int LATE_TURNS[3] = '{2, 2, 1};

  // Outcomes of the pilots' alignment at position 32, by trust and residual r32
  typedef enum int {
    ALIGNED_R0,
    ALIGNED_R31,
    TURNED_R1,
    TURNED_R30,
    TURNED_FURTHER,
    UNTRUSTED_NEAR,
    UNTRUSTED_FURTHER,
    ALIGNMENT_CASES
  } alignment_case_e;

  // Expected outcome of one issued pass
  typedef struct {
    bit frame;
    rotated_pass_t rotated;
    bit locked;
    int position;
    bit lock_acquired;
    bit lock_lost;
    bit check_step;
    int step;
    int written;
    bit slip_event;
    bit correction_event;
    int slip;
    bit check_slip;
    int rotation;
    bit class_verdict;
    bit class_window;
    bit held_span;
    bit hold_window;
    bit hold_span;
    bit handoff_apply;
    bit handoff_due;
    bit settled;
    bit check_aligned;
    bit aligned;
    bit quadrant;
    bit trusted;
    int residual;
    timing_hold_write_t hold_seen;
  } record_t;

  // Expected frame sync state per carrier
  typedef struct {
    bit locked;
    int position;
    int search_count;
    int misses;
    int blocks;
    int run;
    bit block_ok;
    int label_matches;
    int rotation;
    int slip;
    bit octant_symmetry;
    bit octant_unit;
    int coherent_i;
    int coherent_q;
    bit aligned;
    bit quadrant;
  } expect_t;

  logic clk;
  logic rst_n;
  symbol_pass_t timing_frame_pass_s0;
  rotated_pass_t derotator_frame_pass_s10;
  iq_signs_t detector_frame_iq_s12;
  logic detector_frame_settled_s14;
  channel_clear_t ingress_ctx_clear;
  frame_flags_t frame_symbol_flags_s10;
  timing_hold_write_t frame_timing_hold_s10;
  commit_request_t frame_ingress_commit_s10;
  update_write_t frame_derotator_update_s13;
  freq_handoff_write_t freq_derotator_handoff_s26;
  frame_status_t frame_regs_status_s14;

  class_event_t class_event;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (timing_frame_pass_s0),
      .derotator_frame_pass_s10  (derotator_frame_pass_s10),
      .detector_frame_iq_s12     (detector_frame_iq_s12),
      .detector_frame_settled_s14(detector_frame_settled_s14),
      .ingress_ctx_clear         (ingress_ctx_clear),
      .frame_symbol_flags_s10    (frame_symbol_flags_s10),
      .frame_timing_hold_s10     (frame_timing_hold_s10),
      .frame_ingress_commit_s10  (frame_ingress_commit_s10),
      .frame_derotator_update_s13(frame_derotator_update_s13),
      .freq_derotator_handoff_s26(freq_derotator_handoff_s26),
      .frame_regs_status_s14     (frame_regs_status_s14),
      .frame_regs_class_event_s14(class_event)
  );

  carrier carriers[NUM_CARRIERS];
  chan_config_t configs[NUM_CARRIERS];
  expect_t expects[NUM_CARRIERS];
  bit check_rotation[NUM_CARRIERS];
  real slip_degrees[NUM_CARRIERS];
  bit slip_done[NUM_CARRIERS];
  int slip_kind[NUM_CARRIERS];
  constellation_mode_e commit_mode[NUM_CARRIERS];
  bit commit_done[NUM_CARRIERS];
  bit early_done;
  int late_turns[NUM_CARRIERS];
  int late_steps[NUM_CARRIERS][$];
  int late_reports[NUM_CARRIERS][$];
  bit untrusted_done;
  bit boundary_done;
  int frames_sent[NUM_CARRIERS];
  real derotation[NUM_CARRIERS];
  int symbol_counts[NUM_CARRIERS];
  int sample_counts[NUM_CARRIERS];
  int last_issue[NUM_CARRIERS];
  bit step_pending[NUM_CARRIERS];
  int step_count[NUM_CARRIERS];
  int step_value[NUM_CARRIERS];

  record_t records[RECORD_DEPTH];
  int cycle;
  int errors;
  int acquired[NUM_CARRIERS];
  int lost[NUM_CARRIERS];
  int slips[NUM_CARRIERS];
  int corrections[NUM_CARRIERS];
  int steps_seen[NUM_CARRIERS];
  int steps_expected[NUM_CARRIERS];
  int commits_seen;
  int commits_expected;
  int handoffs_seen;
  int reestimates_seen;
  int blind_reestimates;
  int handoff_applies;
  int reestimate_applies;
  int flag_checks;
  int alignment_checks[ALIGNMENT_CASES];
  int kept_alignment_checks;
  int trusted_residuals[RESIDUAL_SECTORS];
  int untrusted_quadrant_checks;

  // Classifier state expected per carrier
  bit handed_off[NUM_CARRIERS];
  bit class_pending[NUM_CARRIERS];
  bit class_winner[NUM_CARRIERS];
  int class_verdict[NUM_CARRIERS];
  int class_constellation[NUM_CARRIERS];
  bit class_known[NUM_CARRIERS];
  bit armed[NUM_CARRIERS];
  bit held[NUM_CARRIERS];
  int level_square[NUM_CARRIERS];
  int held_frames[NUM_CARRIERS];
  int timing_holds[NUM_CARRIERS];
  int loss_holds[NUM_CARRIERS];
  int fine_steps[NUM_CARRIERS];
  int class_events;
  int class_qpsk_events;
  int class_qpsk_correct;

  // Search window by the acquisition rule, for the directed carriers
  bit window_model[NUM_CARRIERS];
  int pilot_diff[PILOT_DIFF_LENGTH];
  int model_window[NUM_CARRIERS][PILOT_DIFF_LENGTH];
  int previous_quadrant[NUM_CARRIERS];
  int directed_expected[NUM_CARRIERS];
  int damaged_blocks[NUM_CARRIERS];
  bit directed_done[NUM_CARRIERS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Round a step to the nearest report unit as a signed angle, a tie away from zero
  function automatic int report_units(int step, bit octant_unit);
    int signed_step;
    int per_unit;
    int rounded;
    signed_step = (step >= 9) ? step - 16 : step;
    per_unit = octant_unit ? 2 : 4;
    rounded = (2 * signed_step + ((signed_step < 0) ? -per_unit : per_unit)) / (2 * per_unit);
    return (rounded + 8) % (16 / per_unit);
  endfunction

  // Constellation of a pass's class flag, which gives the symmetry of its frame
  function automatic int pass_constellation(int c, constellation_mode_e mode);
    case (mode)
      MODE_8PSK: return 1;
      MODE_16QAM: return 2;
      MODE_64QAM: return 3;
      MODE_BLIND: return class_constellation[c];
      default: return 0;
    endcase
  endfunction

  // Differential pilot labels D(k) = (m(k+1) - m(k)) mod 4 of the frame chapter
  function automatic void build_pilot_diff();
    for (int k = 0; k < PILOT_DIFF_LENGTH; k++) begin
      pilot_diff[k] = (label_quadrant(PILOT_LABELS[k+1]) - label_quadrant(PILOT_LABELS[k]) + 4) % 4;
    end
  endfunction

  // Lead-in and one block whose differential labels match D except at the given positions.
  // Matches include every seventh label from the oldest and both ends of the window.
  function automatic void build_directed(int c, int target);
    int misses[$] = '{1, 3, 5, 9, 11, 16, 18, 24, 26, 31, 33};
    int labels[PILOT_DIFF_LENGTH];
    int m;
    if (target == 23) misses.push_back(PILOT_DIFF_LENGTH - 1);
    if (PILOT_DIFF_LENGTH - misses.size() != target)
      fail($sformatf("carrier %0d: no directed block for %0d matches", c, target));
    foreach (pilot_diff[k]) labels[k] = pilot_diff[k];
    foreach (misses[n]) labels[misses[n]] = (pilot_diff[misses[n]] + 2) % 4;
    // Three symbols in one quadrant, then the block
    repeat (3) carriers[c].lead.push_back(0);
    m = label_quadrant(PILOT_LABELS[0]);
    carriers[c].lead.push_back(m);
    foreach (labels[k]) begin
      m = (m + labels[k]) % 4;
      carriers[c].lead.push_back(m);
    end
    carriers[c].noise_sigma = 0.0;
    carriers[c].position = PILOT_LENGTH;
    window_model[c] = 1'b1;
    directed_expected[c] = target;
    damaged_blocks[c] = -1;
    $display("carrier %0d: directed block with %0d of %0d matches, then frames", c, target,
             PILOT_DIFF_LENGTH);
  endfunction

  // Turn isolated pilot symbols, each of which spoils the labels on both sides of it
  function automatic void build_damage(int c, int target);
    int turned[$] = '{2, 6, 10, 14, 18, 22, 26, 30};
    turned.push_back((target == 17) ? PILOT_LENGTH - 2 : PILOT_LENGTH - 1);
    foreach (turned[n]) carriers[c].turned[turned[n]] = 1'b1;
    $display("carrier %0d: frame %0d has a pilot block with %0d of %0d matches", c, DAMAGED_FRAME,
             target, PILOT_DIFF_LENGTH);
  endfunction

  function automatic void build_boundary(int c);
    int turned[$] = '{2, 6, 10, 14, 18, 22, 26, 33, 35};
    carriers[c].turned = '{default: 1'b0};
    foreach (turned[n]) carriers[c].turned[turned[n]] = 1'b1;
    $display(
        "carrier %0d: frame %0d has a pilot block with 17 matches through pilot 31 and 18 in all",
        c, BOUNDARY_FRAME);
  endfunction

  // Shift one frame pass into the model window and judge detection. An ideal QPSK symbol of
  // quadrant m lies at 32 + 64*m in units of 1/256 cycle.
  function automatic bit window_detect(int c, int search_count);
    int quadrant;
    int delta;
    int label;
    int match_count;
    quadrant = carriers[c].quadrant;
    if (quadrant < 0 || previous_quadrant[c] < 0) begin
      label = -1;
    end else begin
      delta = ((32 + 64 * quadrant) - (32 + 64 * previous_quadrant[c]) + 256) % 256;
      label = ((delta + 32) % 256) >> 6;
    end
    for (int k = 0; k < PILOT_DIFF_LENGTH - 1; k++) model_window[c][k] = model_window[c][k+1];
    model_window[c][PILOT_DIFF_LENGTH-1] = label;
    match_count = 0;
    for (int k = 0; k < PILOT_DIFF_LENGTH; k++) begin
      if (model_window[c][k] == pilot_diff[k]) match_count++;
    end
    // Report the count at the end of the directed block
    if (!directed_done[c] && carriers[c].lead.size() == 0) begin
      directed_done[c] = 1'b1;
      $display("carrier %0d: directed block ends with %0d matches, fill %0d, detect %0d", c,
               match_count, search_count,
               search_count >= PILOT_DIFF_LENGTH && match_count >= DETECT_THRESHOLD);
      if (match_count != directed_expected[c] || search_count < PILOT_DIFF_LENGTH)
        fail($sformatf(
             "carrier %0d: directed block has %0d matches at fill %0d", c, match_count, search_count
             ));
    end
    return search_count >= PILOT_DIFF_LENGTH && match_count >= DETECT_THRESHOLD;
  endfunction

  // Set up the carriers of the test
  function automatic void build_carriers();
    constellation_mode_e modes[NUM_CARRIERS] = '{
        MODE_QPSK,
        MODE_QPSK,
        MODE_QPSK,
        MODE_BLIND,
        MODE_8PSK,
        MODE_BLIND,
        MODE_16QAM,
        MODE_QPSK,
        MODE_QPSK,
        MODE_QPSK,
        MODE_8PSK,
        MODE_8PSK,
        MODE_BLIND,
        MODE_BLIND,
        MODE_64QAM,
        MODE_QPSK,
        MODE_QPSK,
        MODE_8PSK,
        MODE_BLIND,
        MODE_QPSK,
        MODE_8PSK,
        MODE_16QAM,
        MODE_64QAM,
        MODE_16QAM,
        MODE_16QAM,
        MODE_64QAM,
        MODE_BLIND,
        MODE_BLIND,
        MODE_BLIND,
        MODE_BLIND,
        MODE_QPSK,
        MODE_QPSK,
        MODE_16QAM,
        MODE_64QAM,
        MODE_QPSK,
        MODE_16QAM,
        MODE_64QAM,
        MODE_QPSK,
        MODE_16QAM,
        MODE_64QAM,
        MODE_QPSK,
        MODE_16QAM,
        MODE_64QAM,
        MODE_16QAM
    };
    real phases[NUM_CARRIERS] = '{
        100.0,
        0.0,
        0.0,
        0.0,
        45.0,
        -45.0,
        157.0,
        0.0,
        -170.0,
        -80.0,
        -135.0,
        100.0,
        67.5,
        -112.5,
        -22.0,
        0.0,
        50.0,
        25.0,
        14.0,
        -50.0,
        -24.0,
        0.5,
        22.0,
        0.0,
        14.0,
        -8.5,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        73.125,
        84.375,
        95.625,
        106.875,
        174.375,
        185.625,
        264.375,
        275.625,
        286.875,
        0.0,
        0.0,
        0.0
    };
    real offsets[NUM_CARRIERS] = '{
        0.0,
        0.05,
        -0.05,
        0.02,
        0.0,
        0.0,
        0.0,
        0.035,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        -0.03,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0
    };
    real slip_sizes[NUM_CARRIERS] = '{
        90.0,
        0.0,
        0.0,
        0.0,
        45.0,
        22.5,
        -90.0,
        0.0,
        0.0,
        0.0,
        45.0,
        0.0,
        0.0,
        -22.5,
        45.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        22.5,
        -22.5,
        45.0,
        0.0,
        0.0,
        45.0,
        22.5,
        -90.0,
        90.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0,
        0.0
    };
    // Outcome of each turn by the symmetry rules: 0 none, 1 slip, 2 correction. A blind carrier
    // without a winner has no symmetry, so its turn is a correction.
    int kinds[NUM_CARRIERS] = '{
        1,
        0,
        0,
        0,
        1,
        2,
        1,
        0,
        0,
        0,
        1,
        0,
        0,
        2,
        2,
        0,
        0,
        0,
        0,
        0,
        0,
        2,
        2,
        2,
        0,
        0,
        1,
        2,
        2,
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
        1,
        1,
        1
    };
    real es_n0_db[NUM_CARRIERS] = '{
        10.0,
        10.0,
        10.0,
        10.0,
        10.0,
        10.0,
        17.0,
        10.0,
        10.0,
        10.0,
        10.0,
        10.0,
        10.0,
        10.0,
        23.0,
        10.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        17.0,
        23.0,
        17.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0,
        40.0
    };
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      // Offset carriers start at a random phase
      if (offsets[c] != 0.0) phases[c] = 360.0 * uniform() - 180.0;
      // Carriers a few degrees inside a rounding boundary run at 40 dB, and 16-QAM and 64-QAM
      // carriers at their operating points within a degree of the 22.5-degree grid
      carriers[c] =
          new(c, modes[c], phases[c], offsets[c], es_n0_db[c], $urandom_range(FRAME_LENGTH - 1));

      // Send 8PSK payloads on the last two blind carriers, so they are classified 8PSK
      if (c == 26 || c == 27) carriers[c].payload_8psk = 1'b1;
      if (c == SILENT_CARRIER) carriers[c].payload_silent = 1'b1;
      previous_quadrant[c] = -1;
      configs[c] = CONFIG_RESET;
      configs[c].constellation_mode = modes[c];
      configs[c].frame_miss_limit = (c == 3) ? 3'd2 : 3'd3;
      foreach (DIRECTED_CARRIERS[k]) begin
        if (c == DIRECTED_CARRIERS[k]) begin
          build_directed(c, DIRECTED_MATCHES[k]);
          build_damage(c, DAMAGED_MATCHES[k]);

          // Give the carrier whose damaged block misses the limit 0, which acts as 1
          configs[c].frame_miss_limit = (DAMAGED_MATCHES[k] < FRAME_CONFIRM_THRESHOLD) ? 3'd0 : 3'd1;
        end
      end
      configs[c].freq_blocks_log2 = (c == 6 || c == LATE_CARRIERS[1]) ? 2'd1 : 2'd0;
      foreach (LATE_CARRIERS[k]) begin
        if (c == LATE_CARRIERS[k]) configs[c].hierarchical = LATE_HIERARCHICAL[k];
      end
      check_rotation[c] = (offsets[c] == 0.0);
      slip_degrees[c] = slip_sizes[c];
      slip_kind[c] = (c == UNTRUSTED_CARRIER) ? 1 : kinds[c];
      commit_mode[c] = modes[c];
      expects[c] = '{default: 0};
      $display("carrier %0d: mode %s phase %0.1f offset %0.3f start position %0d", c,
               modes[c].name(), phases[c], offsets[c], carriers[c].position);
    end

    // Commit a new mode at pilot 16 of the block that resolves the turn
    commit_mode[4]  = MODE_16QAM;
    commit_mode[23] = MODE_8PSK;
  endfunction

  // Advance the expected frame sync state by one frame pass
  function automatic void expect_pass(int c, int tp, bit pilot, inout record_t record);
    expect_t e;
    int block_length;
    constellation_mode_e mode;
    int acquisition_blocks;
    bit detect;
    int matches_resolved;
    symbol_count_t first_count;
    e = expects[c];
    block_length = 1 << configs[c].freq_blocks_log2;
    mode = record.rotated.configuration.constellation_mode;

    // Count blocks 1 to B+1 as acquisition, and B+2 too on an announced hierarchical 16-QAM or
    // nested 64-QAM channel, which can defer its first handoff by a block
    acquisition_blocks = block_length + 1
        + int'(record.rotated.configuration.hierarchical && mode inside {MODE_16QAM, MODE_64QAM});

    if (pilot && tp == 0) e.run = 1;
    else if (pilot && tp == e.run) e.run++;
    else e.run = 0;

    // Give the first payload symbol the settled judgement of bit 2 of its count, which turns with
    // every frame, and every other pass the opposite of its frame's first payload symbol
    record.settled = record.rotated.symbol_count[1];
    if (e.locked) begin
      first_count = symbol_count_t'(int'(record.rotated.symbol_count) + PILOT_LENGTH - e.position);
      record.settled = (e.position == PILOT_LENGTH) ? first_count[2] : !first_count[2];
    end

    // Every pass but a locked one at positions 0 to 31 writes the alignment flag it expects
    record.check_aligned = !e.locked || e.position >= PILOT_RESOLVE_LENGTH;

    if (!e.locked) begin
      record.locked = 1'b0;
      if (window_model[c]) detect = window_detect(c, e.search_count);
      else
        detect = e.search_count >= PILOT_DIFF_LENGTH && tp == PILOT_LENGTH - 1
            && e.run == PILOT_LENGTH;
      if (detect) begin
        record.lock_acquired = 1'b1;
        e.locked = 1'b1;
        e.position = PILOT_LENGTH;
        e.misses = 0;
        e.blocks = 0;
      end else if (e.search_count < PILOT_DIFF_LENGTH) begin
        e.search_count++;
      end
    end else begin
      record.locked   = 1'b1;
      record.position = e.position;
      if (e.position == 0) begin
        e.blocks = (e.blocks < 15) ? e.blocks + 1 : 15;
        e.block_ok = 1'b1;
        e.label_matches = 0;
        armed[c] = handed_off[c];
        e.octant_symmetry = (pass_constellation(c, mode) == 1);
        e.octant_unit = (mode == MODE_8PSK) || (mode == MODE_BLIND);
      end
      if (e.position < PILOT_LENGTH) e.block_ok &= pilot && (tp == e.position);
      // Count the differential labels that match the pilot, for the noise-free directed carriers
      if (window_model[c] && e.position >= 1 && e.position < PILOT_LENGTH
          && carriers[c].quadrant >= 0 && previous_quadrant[c] >= 0
          && (carriers[c].quadrant - previous_quadrant[c] + 4) % 4 == pilot_diff[e.position-1])
        e.label_matches++;
      matches_resolved = e.label_matches;

      // Sum pilots 0 to 31 coherently and judge their alignment at position 32. Only the directed
      // carriers' labels are counted, and any other block is trusted when its pilots came.
      if (e.position < PILOT_RESOLVE_LENGTH)
        coherent_pilot(e.coherent_i, e.coherent_q, int'(record.rotated.symbol.i),
                       int'(record.rotated.symbol.q), e.position);
      if (e.position == PILOT_RESOLVE_LENGTH) begin
        record.trusted = window_model[c] ? (matches_resolved >= CONFIRM_THRESHOLD) : e.block_ok;
        record.residual = pilot_residual(e.coherent_i, e.coherent_q);
        e.aligned = pilots_aligned(record.trusted, record.residual);
        e.quadrant = pilots_quadrant(record.trusted, record.residual);
      end
      // An armed frame that is not blind clears the union at the verdict position
      if (mode != MODE_BLIND && armed[c] && e.position == CLASS_VERDICT_POSITION) held[c] = 1'b0;
      record.class_window = (mode == MODE_BLIND) && armed[c]
          && e.position >= CLASS_WINDOW_FIRST && e.position < CLASS_APPLY_POSITION;
      record.held_span = (mode == MODE_BLIND) && armed[c] && e.position >= CLASS_APPLY_POSITION;
      // Hold of the symbol two ahead, at frame position x = p + 2
      record.hold_window = (mode == MODE_BLIND) && armed[c] && e.position + 2 >= CLASS_WINDOW_FIRST
          && e.position + 2 <= CLASS_APPLY_POSITION;
      record.hold_span = (mode == MODE_BLIND) && armed[c] && e.position + 2 > CLASS_APPLY_POSITION
          && e.position + 2 < FRAME_LENGTH;
      // Sum the 8PSK square of the window for the level ceiling
      if (mode == MODE_BLIND && armed[c] && e.position >= CLASS_WINDOW_FIRST
          && e.position < CLASS_VERDICT_POSITION) begin
        if (e.position == CLASS_WINDOW_FIRST) level_square[c] = 0;
        level_square[c] += psk_level_word(
            int'(record.rotated.symbol.i), int'(record.rotated.symbol.q)
        ) ** 2;
      end
      // Resolve only a block whose matches through pilot 32 reach the confirm threshold, and
      // any other as a zero step. Only the directed carriers are counted, and the pilots of
      // every other carrier match far above the threshold.
      if (e.position == PILOT_RESOLVE_LENGTH && check_rotation[c] && e.block_ok && window_model[c]
          && matches_resolved < CONFIRM_THRESHOLD) begin
        record.check_step = 1'b1;
        record.step = 0;
        record.written = 0;
        record.rotation = 0;
        e.rotation = 0;
        e.slip = 0;
        $display("carrier %0d: block with %0d matches through pilot 32 resolves nothing", c,
                 matches_resolved);
      end else if (e.position == PILOT_RESOLVE_LENGTH && check_rotation[c] && e.block_ok) begin
        record.check_step = 1'b1;
        record.step = expected_step(carriers[c].phase_degrees - derotation[c], mode);
        record.rotation = report_units(record.step, e.octant_unit);
        if (carriers[c].damage)
          $display(
              "carrier %0d: block with %0d matches through pilot 32 resolves step %0d",
              c,
              matches_resolved,
              record.step
          );
        // Write the whole residual at 11.25 degrees after a held payload, and judge it
        if (mode == MODE_BLIND && held[c]) begin
          record.written = fine_step(carriers[c].phase_degrees - derotation[c]);
          record.step = held_judged_step(record.written, e.octant_symmetry);
          record.rotation = report_units(record.step, e.octant_unit);
          fine_steps[c]++;
        end else begin
          record.written = 2 * record.step;
        end
        // Classify against the stored symmetry, or as a correction on a blind carrier that
        // has had no winner
        if (e.blocks > acquisition_blocks && record.step != 0) begin
          if (mode == MODE_BLIND && !class_known[c]) record.correction_event = 1'b1;
          else if (record.step % (e.octant_symmetry ? 2 : 4) == 0) record.slip_event = 1'b1;
          else record.correction_event = 1'b1;
        end
        foreach (LATE_CARRIERS[k]) begin
          if (c == LATE_CARRIERS[k] && record.step != 0) begin
            late_steps[c].push_back(e.blocks - block_length);
            late_reports[c].push_back(record.slip_event);
          end
        end
        e.rotation = record.rotation;
        e.slip = record.slip_event ? record.rotation : 0;
      end
      // Every frame from the handoff on writes the store at its first payload symbol. The
      // first handoff is applied at position 47, written by position 43, and a re-estimate of an
      // armed frame at position 166, written by position 162.
      if (e.position == PILOT_LENGTH && handed_off[c]) record.handoff_due = 1'b1;
      if ((e.position == HANDOFF_APPLY_WRITER && handed_off[c] && !armed[c])
          || (e.position == REESTIMATE_APPLY_WRITER && armed[c]))
        record.handoff_apply = 1'b1;
      if (e.position == PILOT_LENGTH && check_rotation[c]) begin
        record.check_slip = 1'b1;
        record.slip = (e.blocks >= 1) ? e.slip : 0;
      end
      if (e.position == PILOT_LENGTH - 1 && window_model[c]) begin
        e.block_ok = (e.label_matches >= CONFIRM_THRESHOLD);
        if (carriers[c].damage) begin
          damaged_blocks[c] = e.label_matches;
          $display("carrier %0d: damaged block with %0d matches, confirmed %0d", c,
                   e.label_matches, e.block_ok);
        end
      end
      if (e.position == PILOT_LENGTH - 1) begin
        if (e.block_ok) begin
          e.misses = 0;
        end else begin
          e.misses++;
          if (e.misses >= configs[c].frame_miss_limit) begin
            record.lock_lost = 1'b1;
            handed_off[c] = 1'b0;
            armed[c] = 1'b0;
            held[c] = 1'b0;
            e.locked = 1'b0;
            e.search_count = 0;
          end
        end
      end
      record.class_verdict = (mode == MODE_BLIND) && armed[c]
          && (e.position == CLASS_VERDICT_POSITION);
      if (e.locked) e.position = (e.position + 1) % FRAME_LENGTH;
    end
    record.aligned = e.aligned;
    record.quadrant = e.quadrant;
    previous_quadrant[c] = carriers[c].quadrant;
    expects[c] = e;
  endfunction

  // Transmitter controls: pilot outage, realignment and slips
  function automatic void control_carrier(int c);
    if (carriers[c].position == 0) frames_sent[c]++;
    if (window_model[c] && carriers[c].position == 0)
      carriers[c].damage = (frames_sent[c] == DAMAGED_FRAME);
    if (c == UNTRUSTED_CARRIER && carriers[c].position == 0 && frames_sent[c] == BOUNDARY_FRAME)
    begin
      build_boundary(c);
      carriers[c].damage = 1'b1;
    end
    if (c == 3 && carriers[c].position == 0) begin
      if (frames_sent[c] == 3) begin
        carriers[c].pilots_on = 1'b0;
        $display("carrier 3: pilots off at frame %0d", frames_sent[c]);
      end
      if (frames_sent[c] == 5) begin
        carriers[c].pilots_on = 1'b1;
        carriers[c].position  = 300;
        $display("carrier 3: pilots on, frame moved by 300 symbols");
      end
    end
    // Turn the untrusted carrier before its damaged block
    if (c == UNTRUSTED_CARRIER && !untrusted_done && frames_sent[c] == DAMAGED_FRAME - 1
        && carriers[c].position == SLIP_POSITION) begin
      carriers[c].phase_degrees += UNTRUSTED_TURN;
      untrusted_done = 1'b1;
      $display("carrier %0d: carrier turns by %0.1f degrees before its damaged block", c,
               UNTRUSTED_TURN);
    end
    if (c == UNTRUSTED_CARRIER && !boundary_done && frames_sent[c] == BOUNDARY_FRAME - 1
        && carriers[c].position == SLIP_POSITION) begin
      carriers[c].phase_degrees += UNTRUSTED_TURN;
      boundary_done = 1'b1;
      $display("carrier %0d: carrier turns by %0.1f degrees before its boundary block", c,
               UNTRUSTED_TURN);
    end
    // Turn the late carriers after blocks B+1 and B+2
    foreach (LATE_CARRIERS[k]) begin
      if (c == LATE_CARRIERS[k] && late_turns[c] < LATE_TURNS[k] && expects[c].locked
          && expects[c].blocks == (1 << configs[c].freq_blocks_log2) + 1 + late_turns[c]
          && carriers[c].position == SLIP_POSITION) begin
        carriers[c].phase_degrees += 90.0;
        late_turns[c]++;
        $display("carrier %0d: carrier turns by 90 degrees after block %0d", c, expects[c].blocks);
      end
    end
    // Turn carrier 8 after the first resolved block, which is still acquisition
    if (c == 8 && !early_done && expects[c].locked && expects[c].blocks == 1
        && carriers[c].position == SLIP_POSITION) begin
      carriers[c].phase_degrees += 90.0;
      early_done = 1'b1;
      $display("carrier 8: carrier turns by 90 degrees during acquisition");
    end
    if (c == HELD_CARRIER && carriers[c].position == 0) begin
      carriers[c].payload_silent = frames_sent[c] inside {HELD_FRAME, HELD_FRAME + 1};
      if (carriers[c].payload_silent)
        $display("carrier %0d: silent payload in frame %0d", c, frames_sent[c]);
    end
    if (c == HELD_CARRIER && carriers[c].position == SLIP_POSITION) begin
      if (frames_sent[c] == HELD_FRAME) begin
        carriers[c].phase_degrees += HELD_DRIFT;
        $display("carrier %0d: carrier drifts by %0.2f degrees in a held frame", c, HELD_DRIFT);
      end
      if (frames_sent[c] == SLIP_FRAME) begin
        carriers[c].phase_degrees += ANNOUNCED_DRIFT;
        $display("carrier %0d: carrier drifts by %0.2f degrees in the QPSK frame", c,
                 ANNOUNCED_DRIFT);
      end
    end
    if (c == HELD_CARRIER && carriers[c].position == 16
        && frames_sent[c] inside {SLIP_FRAME, SLIP_FRAME + 1}) begin
      configs[c].constellation_mode = (frames_sent[c] == SLIP_FRAME) ? MODE_QPSK : MODE_BLIND;
      $display("carrier %0d: commit to %s at pilot 16", c, configs[c].constellation_mode.name());
    end
    if (slip_degrees[c] != 0.0 && !slip_done[c] && frames_sent[c] == SLIP_FRAME
        && carriers[c].position == SLIP_POSITION) begin
      carriers[c].phase_degrees += slip_degrees[c];
      slip_done[c] = 1'b1;
      $display("carrier %0d: carrier slips by %0.1f degrees", c, slip_degrees[c]);
    end
    if (commit_mode[c] != configs[c].constellation_mode && !commit_done[c]
        && frames_sent[c] == SLIP_FRAME + 1 && carriers[c].position == 16) begin
      configs[c].constellation_mode = commit_mode[c];
      commit_done[c] = 1'b1;
      $display("carrier %0d: commit to %s at pilot 16", c, commit_mode[c].name());
    end
  endfunction

  // Build the next pass, which may be idle
  function automatic void issue(output symbol_pass_t pass, output record_t record);
    int  eligible  [$];
    int  c;
    real i_value;
    real q_value;
    real angle;
    real i_rotated;
    real q_rotated;
    int  tp;
    bit  pilot;

    pass   = '0;
    record = '{default: 0};
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      if (cycle - last_issue[k] >= MIN_SPACING && frames_sent[k] < RUN_FRAMES)
        eligible.push_back(k);
    end
    if (eligible.size() == 0 || $urandom_range(9) == 0) return;

    c = eligible[$urandom_range(eligible.size()-1)];
    last_issue[c] = cycle;
    pass.valid = 1'b1;
    pass.channel = channel_t'(c);
    pass.sample_count = sample_count_t'(sample_counts[c]);
    pass.configuration = symbol_config(gained_config(configs[c]));
    sample_counts[c]++;
    record.rotated = '0;
    record.rotated.valid = 1'b1;
    record.rotated.channel = channel_t'(c);

    // A third of the passes carry no symbol
    if ($urandom_range(2) == 0) begin
      pass.drain = ($urandom_range(7) == 0);
      record.rotated.drain = pass.drain;
      return;
    end

    // Apply a due phase step as the derotator does
    if (step_pending[c] && sample_count_t'(step_count[c]) == symbol_count_t'(symbol_counts[c])) begin
      derotation[c] += 11.25 * real'(step_value[c]);
      step_pending[c] = 1'b0;
    end

    control_carrier(c);
    carriers[c].next(i_value, q_value, tp, pilot);
    angle = -derotation[c] * PI / 180.0;
    i_rotated = i_value * $cos(angle) - q_value * $sin(angle);
    q_rotated = i_value * $sin(angle) + q_value * $cos(angle);

    pass.strobe = 1'b1;
    pass.symbol_count = symbol_count_t'(symbol_counts[c]);
    pass.commit_pending = ($urandom_range(3) == 0);
    pass.symbol.i = quantize(i_value);
    pass.symbol.q = quantize(q_value);
    symbol_counts[c]++;

    record.frame = 1'b1;
    record.rotated = '{
        valid: 1'b1,
        drain: 1'b0,
        strobe: 1'b1,
        channel: pass.channel,
        sample_count: pass.sample_count,
        symbol_count: pass.symbol_count,
        loop_hold: 1'b0,
        commit_pending: pass.commit_pending,
        configuration: rotated_config(pass.configuration),
        symbol: '{i: quantize(i_rotated), q: quantize(q_rotated)}
    };
    expect_pass(c, tp, pilot, record);
  endfunction

  // Compare the flags and the commit request at stage 10
  function automatic void check_flags(record_t record);
    frame_flags_t flags;
    flags = frame_symbol_flags_s10;
    if (!record.frame || !record.locked) begin
      if (flags != '0)
        fail($sformatf("channel %0d: flags %p on an unlocked pass", record.rotated.channel, flags));
    end else begin
      flag_checks++;
      if (!flags.frame_lock || int'(flags.frame_position) != record.position)
        fail($sformatf(
             "channel %0d: position %0d lock %0d, expected %0d",
             record.rotated.channel,
             flags.frame_position,
             flags.frame_lock,
             record.position
             ));
      if (flags.frame_start != (record.position == 0) || flags.pilot != (record.position < PILOT_LENGTH)
          || flags.first_payload != (record.position == PILOT_LENGTH))
        fail($sformatf(
             "channel %0d: flags %p at position %0d", record.rotated.channel, flags, record.position
             ));
      if (record.position < PILOT_LENGTH && flags.pilot_label != PILOT_LABELS[record.position])
        fail($sformatf(
             "channel %0d: pilot label %0d at %0d",
             record.rotated.channel,
             flags.pilot_label,
             record.position
             ));
      if (record.check_slip && int'(flags.slip) != record.slip)
        fail($sformatf(
             "channel %0d: slip flag %0d, expected %0d",
             record.rotated.channel,
             flags.slip,
             record.slip
             ));
      check_class_flags(record, flags);
    end
    if (record.frame && record.rotated.commit_pending && (!record.locked || record.position == 0)) begin
      commits_expected++;
      if (!frame_ingress_commit_s10.valid || frame_ingress_commit_s10.channel != record.rotated.channel
          || frame_ingress_commit_s10.apply_count != record.rotated.sample_count + sample_count_t'(COMMIT_LEAD_SAMPLES))
        fail($sformatf(
             "channel %0d: commit request %p missing or wrong",
             record.rotated.channel,
             frame_ingress_commit_s10
             ));
    end else if (frame_ingress_commit_s10.valid) begin
      fail($sformatf("unexpected commit request %p", frame_ingress_commit_s10));
    end
    if (frame_ingress_commit_s10.valid) commits_seen++;
  endfunction

  // Compare the class fields with the verdicts reported so far
  function automatic void check_class_flags(record_t record, frame_flags_t flags);
    int c;
    bit applied;
    bit window;
    bit coast;
    int constellation;
    c = int'(record.rotated.channel);
    window = record.class_window;
    coast = 1'b0;
    unique case (constellation_mode_e'(record.rotated.configuration.constellation_mode))
      MODE_QPSK: begin
        applied = 1'b1;
        constellation = 0;
      end
      MODE_8PSK: begin
        applied = 1'b1;
        constellation = 1;
      end
      MODE_16QAM: begin
        applied = 1'b1;
        constellation = 2;
      end
      MODE_64QAM: begin
        applied = 1'b1;
        constellation = 3;
      end
      default: begin
        if (record.position >= CLASS_APPLY_POSITION && class_pending[c]) begin
          if (class_winner[c]) begin
            class_constellation[c] = class_verdict[c];
            class_known[c] = 1'b1;
          end
          class_pending[c] = 1'b0;
        end
        applied = class_known[c] && !record.class_window;
        constellation = class_constellation[c];
        coast = record.held_span && held[c];
      end
    endcase
    if (flags.class_window != window || flags.coast != coast || flags.class_applied != applied
        || int'(flags.class_constellation) != constellation)
      fail($sformatf(
           "channel %0d: class flags %0d %0d %0d %0d at position %0d, expected %0d %0d %0d %0d",
           c,
           flags.class_window,
           flags.coast,
           flags.class_applied,
           flags.class_constellation,
           record.position,
           window,
           coast,
           applied,
           constellation
           ));
  endfunction

  // Compare the class event at stage 14
  function automatic void check_class_event(record_t record);
    int c;
    c = int'(record.rotated.channel);
    if (class_event.valid != (record.frame && record.class_verdict)) begin
      fail($sformatf("class event %p on a pass with verdict %0d", class_event, record.class_verdict
           ));
      return;
    end
    if (!class_event.valid) return;
    class_events++;
    if (class_event.channel != record.rotated.channel)
      fail("class event channel differs from its pass");
    if (class_event.change != (!class_event.ambiguous && class_known[c]
                               && int'(class_event.constellation) != class_constellation[c]))
      fail($sformatf("channel %0d: class event %p, change not as expected", c, class_event));
    if (class_event.ambiguous && int'(class_event.constellation) != class_constellation[c])
      fail($sformatf(
           "channel %0d: ambiguous event %p does not keep the constellation", c, class_event));
    held[c] = class_event.ambiguous && class_known[c] && level_square[c] >= LEVEL_SQUARE_LIMIT;
    if (held[c]) held_frames[c]++;
    class_pending[c] = 1'b1;
    class_winner[c]  = !class_event.ambiguous;
    class_verdict[c] = int'(class_event.constellation);
    foreach (CLASS_QPSK_CARRIERS[k]) begin
      if (c == CLASS_QPSK_CARRIERS[k]) begin
        class_qpsk_events++;
        if (!class_event.ambiguous && class_event.constellation == CONST_QPSK) class_qpsk_correct++;
      end
    end
    $display("channel %0d: class verdict %0d ambiguous %0d change %0d", c,
             class_event.constellation, class_event.ambiguous, class_event.change);
  endfunction

  // Compare the timing hold written at stage 10, once the frame's own verdict is known
  function automatic void check_timing_hold(record_t record);
    timing_hold_write_t want;
    int c;
    c = int'(record.rotated.channel);
    want = '0;
    if (record.frame) begin
      want.valid = 1'b1;
      want.channel = record.rotated.channel;
      want.parity = record.rotated.symbol_count[0];
      want.hold = record.locked && (record.hold_window || (record.hold_span && held[c]));
      if (want.hold) timing_holds[c]++;
      if (want.hold && record.lock_lost) loss_holds[c]++;
    end
    if (want.valid ? (record.hold_seen != want) : record.hold_seen.valid)
      fail($sformatf(
           "channel %0d: timing hold %p at position %0d, expected %p",
           c,
           record.hold_seen,
           record.position,
           want
           ));
  endfunction

  // Take the handoff at stage 26, which only the first payload symbol of a locked frame makes,
  // and expect one in every frame after the first, zero on a blind channel
  function automatic void check_handoff(record_t record);
    int c;
    c = int'(freq_derotator_handoff_s26.channel);
    if (record.frame && record.handoff_due) begin
      reestimates_seen++;
      if (!freq_derotator_handoff_s26.valid || c != int'(record.rotated.channel))
        fail(
            $sformatf(
            "channel %0d: no re-estimate from position %0d", record.rotated.channel, record.position
            ));
      else if (record.rotated.configuration.constellation_mode == MODE_BLIND) begin
        blind_reestimates++;
        if (freq_derotator_handoff_s26.freq != '0)
          fail($sformatf(
               "channel %0d: blind re-estimate %0d, expected 0", c, freq_derotator_handoff_s26.freq
               ));
      end
    end
    if (!freq_derotator_handoff_s26.valid) return;
    handoffs_seen++;
    if (!record.frame || !record.locked || record.position != PILOT_LENGTH
        || int'(record.rotated.channel) != c)
      fail($sformatf(
           "channel %0d: handoff %0d not from the first payload symbol",
           c,
           freq_derotator_handoff_s26.freq
           ));
    handed_off[c] = 1'b1;
    $display("channel %0d: frequency handoff %0d", c, freq_derotator_handoff_s26.freq);
  endfunction

  // Compare the update write at stage 13
  function automatic void check_update(record_t record);
    update_write_t write;
    int c;
    int step;
    c = int'(record.rotated.channel);
    write = frame_derotator_update_s13;
    step = int'(write.value.payload[PHASE_STEP_WIDTH-1:0]);
    if (write.valid) begin
      if (write.channel != record.rotated.channel || !record.frame)
        fail($sformatf("update %p does not match its pass", write));
      else if (write.apply_count != record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS))
        fail($sformatf("channel %0d: update apply count %0d", c, write.apply_count));
    end
    if (write.valid && write.value.kind == UPDATE_HANDOFF) begin
      handoff_applies++;
      if (record.position == REESTIMATE_APPLY_WRITER) reestimate_applies++;
      if (!record.handoff_apply || write.value.payload != '0 || write.increment_q != '0)
        fail($sformatf("channel %0d: handoff apply %p at position %0d", c, write, record.position));
    end else if (record.handoff_apply) begin
      fail($sformatf("channel %0d: handoff apply missing, update %p", c, write));
    end
    if (write.valid && write.value.kind == UPDATE_INCREMENT)
      fail($sformatf("channel %0d: increment %p with the corrector disabled", c, write));
    if (write.valid && write.value.kind == UPDATE_PHASE_STEP) begin
      steps_seen[c]++;
      step_pending[c] = 1'b1;
      step_count[c]   = int'(write.apply_count);
      step_value[c]   = step;
      if (int'(symbol_count_t'(symbol_counts[c] - int'(write.apply_count))) < (1 << (SYMBOL_COUNT_WIDTH - 1))
          && symbol_count_t'(symbol_counts[c]) != write.apply_count)
        fail($sformatf("channel %0d: step written after its due pass", c));
      if (write.value.payload[UPDATE_PAYLOAD_WIDTH-1:PHASE_STEP_WIDTH] != '0
          || write.increment_q != '0)
        fail($sformatf("channel %0d: step write %p has stray bits", c, write));
      $display("channel %0d: step %0d at symbol count %0d", c, step, write.apply_count);
    end
    if (record.check_step) begin
      if (record.written != 0) steps_expected[c]++;
      if (record.written == 0 && write.valid)
        fail($sformatf("channel %0d: update %p written, none expected", c, write));
      if (record.written != 0 && (!write.valid || write.value.kind != UPDATE_PHASE_STEP
                                  || step != record.written))
        fail($sformatf("channel %0d: update %p, expected step %0d", c, write, record.written));
    end
  endfunction

  // Compare the alignment and quadrant flags of the frame bank write at stage 13, and count the
  // judgements of position 32 by their case and residual
  function automatic void check_alignment(record_t record);
    bit written;
    bit quadrant;
    alignment_case_e kind;
    if (!record.frame || !record.check_aligned) return;
    written  = u_dut.frame_write_data_s13.pilot.coherent.spoil.pilots_aligned;
    quadrant = u_dut.frame_write_data_s13.pilot.coherent.spoil.pilots_quadrant;
    if (written != record.aligned || quadrant != record.quadrant)
      fail($sformatf(
           "channel %0d: alignment %0d and quadrant %0d written at position %0d lock %0d, expected %0d and %0d (trusted %0d, r32 %0d)",
           record.rotated.channel,
           written,
           quadrant,
           record.position,
           record.locked,
           record.aligned,
           record.quadrant,
           record.trusted,
           record.residual
           ));
    if (!record.locked || record.position != PILOT_RESOLVE_LENGTH) begin
      kept_alignment_checks++;
      return;
    end
    if (record.trusted) trusted_residuals[record.residual]++;
    foreach (QUADRANT_RESIDUALS[k]) begin
      if (record.trusted && record.residual == QUADRANT_RESIDUALS[k])
        $display(
            "channel %0d: trusted block with r32 %0d writes quadrant %0d",
            record.rotated.channel,
            record.residual,
            quadrant
        );
    end
    if (!record.trusted) begin
      kind = (record.residual == 0 || record.residual == 31) ? UNTRUSTED_NEAR : UNTRUSTED_FURTHER;
      if (pilots_quadrant(1'b1, record.residual)) untrusted_quadrant_checks++;
      $display("channel %0d: untrusted block with r32 %0d writes alignment %0d and quadrant %0d",
               record.rotated.channel, record.residual, written, quadrant);
    end else begin
      unique case (record.residual)
        0: kind = ALIGNED_R0;
        31: kind = ALIGNED_R31;
        1: kind = TURNED_R1;
        30: kind = TURNED_R30;
        default: kind = TURNED_FURTHER;
      endcase
    end
    alignment_checks[kind]++;
  endfunction

  // Compare the status at stage 14
  function automatic void check_status(record_t record);
    frame_status_t status;
    int c;
    status = frame_regs_status_s14;
    c = int'(record.rotated.channel);
    if (status.valid != record.frame) begin
      fail($sformatf("status valid %0d on a pass with frame %0d", status.valid, record.frame));
      return;
    end
    if (!status.valid) return;
    if (status.channel != record.rotated.channel) fail("status channel differs from its pass");
    if (status.lock_acquired) begin
      acquired[c]++;
      $display("channel %0d: frame lock acquired at cycle %0d", c, cycle);
    end
    if (status.lock_lost) begin
      lost[c]++;
      $display("channel %0d: frame lock lost at cycle %0d", c, cycle);
    end
    if (status.slip) begin
      slips[c]++;
      $display("channel %0d: slip of %0d reported", c, status.rotation);
    end
    if (status.correction) begin
      corrections[c]++;
      $display("channel %0d: false-lock correction reported, rotation %0d", c, status.rotation);
    end
    if (status.lock_acquired != record.lock_acquired)
      fail($sformatf(
           "channel %0d: lock_acquired %0d, expected %0d",
           c,
           status.lock_acquired,
           record.lock_acquired
           ));
    if (status.lock_lost != record.lock_lost)
      fail($sformatf(
           "channel %0d: lock_lost %0d, expected %0d", c, status.lock_lost, record.lock_lost));
    if (record.check_step) begin
      if (status.slip != record.slip_event)
        fail($sformatf(
             "channel %0d: slip event %0d, expected %0d", c, status.slip, record.slip_event));
      if (status.correction != record.correction_event)
        fail($sformatf(
             "channel %0d: correction event %0d, expected %0d",
             c,
             status.correction,
             record.correction_event
             ));
      if (int'(status.rotation) != record.rotation)
        fail($sformatf(
             "channel %0d: rotation %0d, expected %0d", c, status.rotation, record.rotation));
    end
  endfunction

  // Drive passes and check every output
  initial begin
    symbol_pass_t pass;
    record_t record;
    bit done;
    alignment_case_e alignment;

    errors = 0;
    alignment_checks = '{default: 0};
    kept_alignment_checks = 0;
    trusted_residuals = '{default: 0};
    untrusted_quadrant_checks = 0;
    reestimate_applies = 0;
    blind_reestimates = 0;
    cycle = RECORD_DEPTH;
    rst_n = 1'b0;
    timing_frame_pass_s0 = '0;
    derotator_frame_pass_s10 = '0;
    detector_frame_settled_s14 = 1'b0;
    ingress_ctx_clear = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) last_issue[c] = -100;
    for (int k = 0; k < RECORD_DEPTH; k++) records[k] = '{default: 0};
    build_pilot_diff();
    build_carriers();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Wait out the sweep
    $display("waiting %0d cycles for the bank sweep", SWEEP_HOLD_CYCLES);
    repeat (SWEEP_HOLD_CYCLES) @(posedge clk);

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;

      // Outputs seen now belong to the cycle before
      records[(cycle-11)%RECORD_DEPTH].hold_seen = frame_timing_hold_s10;
      check_flags(records[(cycle-11)%RECORD_DEPTH]);
      check_update(records[(cycle-14)%RECORD_DEPTH]);
      check_alignment(records[(cycle-14)%RECORD_DEPTH]);
      check_status(records[(cycle-15)%RECORD_DEPTH]);
      check_class_event(records[(cycle-CLASS_DELAY)%RECORD_DEPTH]);
      check_timing_hold(records[(cycle-CLASS_DELAY-1)%RECORD_DEPTH]);
      check_handoff(records[(cycle-HANDOFF_DELAY)%RECORD_DEPTH]);

      issue(pass, record);
      records[cycle%RECORD_DEPTH] = record;
      timing_frame_pass_s0 <= pass;
      derotator_frame_pass_s10 <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;
      detector_frame_settled_s14 <= records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].frame
          ? records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].settled : cycle[0];

      if (cycle % 20000 == 0)
        $display("cycle %0d: %0d flag checks, %0d errors", cycle, flag_checks, errors);
      done = 1'b1;
      for (int c = 0; c < NUM_CARRIERS; c++) if (frames_sent[c] < RUN_FRAMES) done = 1'b0;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
        done = 1'b1;
      end
    end

    // Let the pipeline empty
    repeat (40) begin
      @(posedge clk);
      cycle++;
      timing_frame_pass_s0 <= '0;
      records[cycle%RECORD_DEPTH] = '{default: 0};
      records[(cycle-11)%RECORD_DEPTH].hold_seen = frame_timing_hold_s10;
      check_flags(records[(cycle-11)%RECORD_DEPTH]);
      check_update(records[(cycle-14)%RECORD_DEPTH]);
      check_alignment(records[(cycle-14)%RECORD_DEPTH]);
      check_status(records[(cycle-15)%RECORD_DEPTH]);
      check_class_event(records[(cycle-CLASS_DELAY)%RECORD_DEPTH]);
      check_timing_hold(records[(cycle-CLASS_DELAY-1)%RECORD_DEPTH]);
      check_handoff(records[(cycle-HANDOFF_DELAY)%RECORD_DEPTH]);
      derotator_frame_pass_s10 <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;
      detector_frame_settled_s14 <= records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].frame
          ? records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].settled : cycle[0];
    end

    // Judge the scenario totals
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      $display(
          "channel %0d: acquired %0d lost %0d slips %0d corrections %0d steps %0d of %0d expected",
          c, acquired[c], lost[c], slips[c], corrections[c], steps_seen[c], steps_expected[c]);
      begin
        bit relocks;
        relocks = (c == 3) || (window_model[c] && damaged_blocks[c] < CONFIRM_THRESHOLD);
        if (acquired[c] != (relocks ? 2 : 1))
          fail($sformatf("channel %0d: acquired %0d times", c, acquired[c]));
        if (lost[c] != (relocks ? 1 : 0))
          fail($sformatf("channel %0d: lost %0d times", c, lost[c]));
      end
      foreach (DIRECTED_CARRIERS[k]) begin
        if (c == DIRECTED_CARRIERS[k] && damaged_blocks[c] != DAMAGED_MATCHES[k])
          fail($sformatf(
               "channel %0d: damaged block has %0d matches, %0d planned",
               c,
               damaged_blocks[c],
               DAMAGED_MATCHES[k]
               ));
      end
      // The untrusted carrier slips twice, once after its untrusted block and once in its
      // boundary block
      if (check_rotation[c]
          && slips[c] != ((slip_kind[c] == 1) ? 1 : 0) + ((c == UNTRUSTED_CARRIER) ? 1 : 0))
        fail($sformatf("channel %0d: %0d slips reported", c, slips[c]));
      if (check_rotation[c] && corrections[c] != ((slip_kind[c] == 2) ? 1 : 0))
        fail($sformatf("channel %0d: %0d corrections reported", c, corrections[c]));
      if ((c == SILENT_CARRIER && class_known[c]) || (c == WINNER_CARRIER && !class_known[c]))
        fail($sformatf("channel %0d: winner %0d, the turn does not test its case", c, class_known[c]
             ));
      if (c == HELD_CARRIER)
        $display("channel %0d: %0d symbols with a timing hold", c, timing_holds[c]);
      // The blind carrier 3 loses lock at pilot 35 while armed, so that pass still holds 37
      if (c == 3 && loss_holds[c] != 1)
        fail($sformatf(
             "channel 3: %0d holds written by the pass that lost lock, 1 expected", loss_holds[c]));
      if (c == HELD_CARRIER && (held_frames[c] != 2 || fine_steps[c] != 1))
        fail($sformatf(
             "channel %0d: %0d held frames and %0d fine steps, 2 and 1 expected",
             c,
             held_frames[c],
             fine_steps[c]
             ));
      if (c != HELD_CARRIER && c != SILENT_CARRIER && held_frames[c] != 0)
        $display("channel %0d: %0d held frames", c, held_frames[c]);
      // Expect each late turn resolved in its block, unreported in block B+2 of a hierarchical or
      // nested carrier and reported as a slip otherwise
      foreach (LATE_CARRIERS[k]) begin
        if (c != LATE_CARRIERS[k]) continue;
        foreach (late_steps[c][n]) begin
          $display("channel %0d: late step in block B+%0d, reported %0d", c, late_steps[c][n],
                   late_reports[c][n]);
        end
        if (late_turns[c] != LATE_TURNS[k] || late_steps[c].size() != LATE_TURNS[k])
          fail($sformatf(
               "channel %0d: %0d late turns made and %0d steps resolved, %0d planned",
               c,
               late_turns[c],
               late_steps[c].size(),
               LATE_TURNS[k]
               ));
        else begin
          foreach (late_steps[c][n]) begin
            if (late_steps[c][n] != 2 + n || late_reports[c][n] != (!LATE_HIERARCHICAL[k] || n > 0))
              fail($sformatf(
                   "channel %0d: late step %0d in block B+%0d, reported %0d",
                   c,
                   n,
                   late_steps[c][n],
                   late_reports[c][n]
                   ));
          end
        end
      end
      if ((c == 4 || c == 23) && !commit_done[c])
        fail($sformatf("channel %0d: commit within the pilot block never made", c));
      if (check_rotation[c] && steps_seen[c] != steps_expected[c])
        fail($sformatf(
             "channel %0d: %0d steps written, %0d expected", c, steps_seen[c], steps_expected[c]));
    end
    $display(
        "%0d flag checks, %0d commits of %0d expected, %0d handoffs, %0d re-estimates, %0d applied",
        flag_checks, commits_seen, commits_expected, handoffs_seen, reestimates_seen,
        handoff_applies);
    if (handoffs_seen < NUM_CARRIERS) fail("fewer handoffs than carriers");
    if (reestimates_seen < 2 * NUM_CARRIERS) fail("fewer re-estimates than two per carrier");
    $display("%0d blind re-estimates, each expected zero", blind_reestimates);
    if (blind_reestimates == 0) fail("no blind re-estimate");
    $display("%0d handoff applies from position %0d", reestimate_applies, REESTIMATE_APPLY_WRITER);
    if (reestimate_applies < 2 * NUM_CARRIERS)
      fail("fewer re-estimate applies than two per carrier");
    // Expect every case of the alignment among the judgements of position 32
    for (int k = 0; k < ALIGNMENT_CASES; k++) begin
      alignment = alignment_case_e'(k);
      $display("alignment %s: %0d judgements at position %0d", alignment.name(),
               alignment_checks[k], PILOT_RESOLVE_LENGTH);
      if (alignment_checks[k] == 0)
        fail($sformatf("no judgement of alignment case %s", alignment.name()));
    end
    $display("%0d alignment flags kept by later passes checked", kept_alignment_checks);

    // Expect trusted blocks a quadrant step away and beside one, and an untrusted block at such
    // a step, whose quadrant flag is clear
    foreach (QUADRANT_RESIDUALS[k]) begin
      $display("quadrant flag: %0d trusted judgements at r32 %0d",
               trusted_residuals[QUADRANT_RESIDUALS[k]], QUADRANT_RESIDUALS[k]);
      if (trusted_residuals[QUADRANT_RESIDUALS[k]] == 0)
        fail($sformatf("no trusted block judged at r32 %0d", QUADRANT_RESIDUALS[k]));
    end
    $display("quadrant flag: %0d untrusted judgements a quadrant step away",
             untrusted_quadrant_checks);
    if (untrusted_quadrant_checks == 0) fail("no untrusted block judged a quadrant step away");
    if (!untrusted_done) fail("the turn before the untrusted block was never made");
    if (!boundary_done) fail("the turn before the boundary block was never made");
    $display("%0d class events, %0d of %0d on QPSK blind carriers called QPSK", class_events,
             class_qpsk_correct, class_qpsk_events);
    if (class_qpsk_events < 3 * (RUN_FRAMES - 4) || 10 * class_qpsk_correct < 9 * class_qpsk_events)
      fail("too few classified frames or QPSK verdicts on the blind QPSK carriers");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  `include "tb_frame_signs.svh"

endmodule
