// Frame sync classification testbench
module tb_frame_class;
  import jd_pkg::*;
  import tb_frame_pkg::constellation_point;
  import tb_frame_pkg::label_quadrant;
  import tb_frame_pkg::psk_level_word;
  import tb_frame_pkg::LEVEL_SQUARE_LIMIT;
  import tb_freq_model_pkg::*;

  localparam int CHANNELS = 14;
  localparam int RECORD_DEPTH = 32;
  localparam int FLAG_DELAY = 11;
  localparam int UPDATE_DELAY = 14;
  localparam int EVENT_DELAY = 15;
  localparam int HANDOFF_DELAY = 27;
  localparam int SETTLED_DELAY = DEROTATOR_LATENCY + 4;
  localparam int NOISE = 100;
  localparam int RUN_FRAMES = 12;
  localparam int CLEAR_QUIET = 48;
  localparam int WATCHDOG_CYCLES = 600000;
  // Idle cycles after each reset, while the banks sweep their clear words into every row
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS;
  localparam real PI = 3.14159265358979;

  // Channel roles
  localparam int STEADY = 0;  // blind 16-QAM
  localparam int CHANGING = 1;  // blind, a new constellation every frame
  localparam int LONG_SUM = 2;  // blind 8PSK, frequency sum over four blocks
  localparam int OUTAGE = 3;  // blind, 64-QAM before two blocks without pilots and 16-QAM after
  localparam int TURNED = 4;  // blind 16-QAM, then one QPSK frame turned 9 degrees
  localparam int ANNOUNCED = 5;  // forced 16-QAM
  localparam int CLEARED = 6;  // blind QPSK, cleared and restarted
  localparam int LOWERED = 7;  // blind 16-QAM, B lowered from 8 to 1 in block 3
  localparam int RAISED = 8;  // blind 8PSK, B raised from 1 to 8 in block 3
  localparam int HELD = 9;  // blind 64-QAM, loop hold through block 1
  localparam int FADED = 10;  // blind 16-QAM, B = 2, block 2 without pilots before the handoff
  localparam int CORRECTED = 11;  // blind 16-QAM with the corrector, one loud frame that is held
  localparam int ANNOUNCED_8PSK = 12;  // forced 8PSK
  localparam int ANNOUNCED_QPSK = 13;  // forced QPSK, B = 2
  localparam int CHANGE_BLOCK = 3;
  localparam int OUTAGE_FRAME = 5;
  localparam int TURNED_FRAME = 6;
  localparam int CLEAR_FRAME = 5;
  localparam int RESET_FRAME = 10;
  localparam int RESET_LENGTH = 4;
  // The corrector's field is live from position 164 of the second armed frame, so the pilots of
  // the third carry write-backs, and the third's payload is four times too loud
  localparam int LOUD_ARMED_FRAME = 3;
  localparam real LOUD_LEVEL = 4.0;
  localparam int PAIR_FIRST = CLASS_APPLY_POSITION;

  typedef enum int {
    UNION_FREE,
    UNION_NONE,
    UNION_SUM,
    UNION_RESTART
  } union_check_e;

  typedef struct {
    bit frame;
    rotated_pass_t rotated;
    bit locked;
    int position;
    bit class_window;
    bit coast;
    bit class_applied;
    int class_constellation;
    bit handoff;
    bit handoff_apply;
    bit settled;
    bit verdict;
    bit winner;
    int constellation;
    bit change;
    freq_t handoff_value;
    string handoff_kind;
    bit increment;
    int increment_i;
    int increment_q;
    union_check_e union_check;
    longint sum_i;
    longint sum_q;
    longint previous_i;
    longint previous_q;
    bit field_modeled;
    iq_field_t read_field;
    iq_field_t field;
    bit read_check;
    bit read_held;
    bit read_winner;
    int read_constellation;
  } record_t;

  // Expected frame sync and classifier state of a channel
  typedef struct {
    bit locked;
    int position;
    int search_count;
    int run;
    int misses;
    int blocks;
    bit block_ok;
    bit handed_off;
    bit apply_due;
    bit armed;
    int kept;
    bit known;
    bit held;
    int level_square;
    bit pending;
    bit pending_winner;
    int pending_constellation;
    freq_model_t freq;
    int armed_frames;
    bit verdict_written;
    bit verdict_held;
    bit verdict_winner;
    int verdict_constellation;
    bit field_modeled;
    bit field_live;
    int field_re;
    int field_im;
    bit spoiled;
  } state_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_s0;
  rotated_pass_t derotator_frame_pass_s10;
  iq_signs_t detector_frame_iq_s12;
  logic detector_frame_settled_s14;
  channel_clear_t clear;
  frame_flags_t flags;
  commit_request_t commit;
  update_write_t update_write;
  freq_handoff_write_t handoff;
  frame_status_t status;
  class_event_t class_event;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (pass_s0),
      .derotator_frame_pass_s10  (derotator_frame_pass_s10),
      .detector_frame_iq_s12     (detector_frame_iq_s12),
      .detector_frame_settled_s14(detector_frame_settled_s14),
      .ingress_ctx_clear         (clear),
      .frame_symbol_flags_s10    (flags),
      .frame_timing_hold_s10     (),
      .frame_ingress_commit_s10  (commit),
      .frame_derotator_update_s13(update_write),
      .freq_derotator_handoff_s26(handoff),
      .frame_regs_status_s14     (status),
      .frame_regs_class_event_s14(class_event)
  );

  chan_config_t configs[CHANNELS];
  state_t states[CHANNELS];
  int tx_position[CHANNELS];
  int tx_frames[CHANNELS];
  bit pilots_on[CHANNELS];
  bit loud[CHANNELS];
  bit window_loud[CHANNELS];
  union_ctx_t last_union[CHANNELS];
  int window_constellation[CHANNELS];
  real window_turn[CHANNELS];
  int last_issue[CHANNELS];
  int symbol_counts[CHANNELS];
  int quiet_until[CHANNELS];
  bit clear_done;
  bit fade_done;
  bit fade_judged;
  bit reset_done;
  int reset_end;
  int traffic_start;
  record_t records[RECORD_DEPTH];
  int cycle;
  int errors;
  int flag_checks;
  int events_seen;
  int events_expected;
  int ambiguous_seen;
  int held_passes;
  int changes_seen;
  int steps_seen;
  int step_reports_seen;
  int handoffs_seen;
  int handoffs_expected;
  int handoff_applies;
  int reestimates_seen;
  int reestimate_applies;
  int settled_cases[2][2][2];
  int blind_settled_values;
  int announced_settled_zeros;
  int blind_reestimates[2][2];
  int blind_nonzero;
  int union_checks;
  int merged_writes;
  int held_reads;
  int increments_seen;
  int verdicts[CHANNELS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("error: cycle %0d: %s", cycle, message);
  endfunction

  // Payload constellation of a frame
  function automatic int payload_of(int c, int frame);
    unique case (c)
      STEADY: return 2;
      CHANGING: return (frame * 3) % 4;
      LONG_SUM: return 1;
      OUTAGE: return (frame < OUTAGE_FRAME + 2) ? 3 : 2;
      TURNED: return (frame == TURNED_FRAME) ? 0 : 2;
      ANNOUNCED: return 2;
      ANNOUNCED_8PSK: return 1;
      LOWERED: return 2;
      FADED: return 2;
      CORRECTED: return 2;
      RAISED: return 1;
      HELD: return 3;
      default: return 0;
    endcase
  endfunction

  // Transmit one symbol of the channel and advance its frame
  function automatic complex_t transmit(int c, output int position, output bit pilot);
    real i;
    real q;
    real level;
    real turn;
    real angle;
    int label;
    int constellation;
    complex_t symbol;
    position = tx_position[c];
    pilot = pilots_on[c] && (position < PILOT_LENGTH);
    label = int'($urandom % 64);
    turn = 0.0;
    if (position < PILOT_LENGTH) begin
      angle = (45.0 + 90.0 * label_quadrant(PILOT_LABELS[position])) * PI / 180.0;
      if (!pilots_on[c]) angle = (45.0 + 90.0 * (label % 4)) * PI / 180.0;
      i = $cos(angle);
      q = $sin(angle);
      level = 1.0;
    end else begin
      constellation = payload_of(c, tx_frames[c]);
      if (c == TURNED && tx_frames[c] == TURNED_FRAME) turn = -9.0;
      constellation_point(constellation, label, i, q, level);
      if (loud[c]) level *= LOUD_LEVEL;
      if (position == CLASS_WINDOW_FIRST) begin
        window_loud[c] = loud[c];
        window_constellation[c] = constellation;
        window_turn[c] = turn;
      end
    end
    angle = turn * PI / 180.0;
    symbol.i = signal_t'($rtoi(4096.0 * level * (i * $cos(angle) - q * $sin(angle))) +
                         int'($urandom % (2 * NOISE + 1)) - NOISE);
    symbol.q = signal_t'($rtoi(4096.0 * level * (i * $sin(angle) + q * $cos(angle))) +
                         int'($urandom % (2 * NOISE + 1)) - NOISE);
    tx_position[c] = (position + 1) % FRAME_LENGTH;
    if (tx_position[c] == 0) tx_frames[c]++;
    return symbol;
  endfunction

  // Fail of the corrector's adaptation on a pass of the corrected carrier, which is blind,
  // enabled and never held by the loop
  function automatic bit field_fail(state_t s, int position);
    return !s.known || (position >= CLASS_STORE_POSITION && s.held);
  endfunction

  // Advance the corrector's field of the corrected carrier by one locked pass
  function automatic void expect_field(int c, inout state_t s, inout record_t record);
    bit fail;
    int pair_re;
    int pair_im;
    if (c != CORRECTED) return;
    fail = field_fail(s, s.position);
    pair_re = int'(record.rotated.symbol_count) % 5 - 2;
    pair_im = int'(record.rotated.sample_count) % 5 - 2;
    if (s.position > PILOT_LENGTH - 4 && s.position < CLASS_VERDICT_POSITION) begin
      s.spoiled = (s.position == PILOT_RESOLVE_LENGTH + 1) ? fail : (s.spoiled || fail);
    end
    if (s.armed && s.position == CLASS_VERDICT_POSITION) begin
      s.field_modeled = 1'b1;
      s.field_live = !s.spoiled && !fail;
      s.field_re = 0;
      s.field_im = 0;
    end else if (s.field_live && (s.position >= CLASS_STORE_POSITION
                                  || s.position < PILOT_RESOLVE_LENGTH)) begin
      s.field_live = !fail;
      if (s.position >= PAIR_FIRST) begin
        s.field_re =
            tb_frame_pkg::clip_int(s.field_re + pair_re, -int'(IQ_SUM_LIMIT), int'(IQ_SUM_LIMIT));
        s.field_im =
            tb_frame_pkg::clip_int(s.field_im + pair_im, -int'(IQ_SUM_LIMIT), int'(IQ_SUM_LIMIT));
      end
    end else if (s.field_live && s.position == PILOT_RESOLVE_LENGTH) begin
      // The decision of a found block with no step applies the sums
      if (!fail && s.block_ok) begin
        record.increment = 1'b1;
        record.increment_i =
            tb_frame_pkg::clip_int(s.field_re >>> (2 + int'(configs[c].iq_rate)), -127, 127);
        record.increment_q =
            tb_frame_pkg::clip_int(s.field_im >>> (2 + int'(configs[c].iq_rate)), -127, 127);
        $display("channel %0d: increment %0d %0d from sums %0d %0d expected", c,
                 record.increment_i, record.increment_q, s.field_re, s.field_im);
      end
      s.field_live = 1'b0;
    end
  endfunction

  // Settled judgement of the first payload symbol at a symbol count. Bit 2 of the count at
  // position 36 turns with every frame (a frame is 4 modulo 64 symbols), so re-estimates
  // alternate. Before the first handoff even blind carriers and every announced carrier read
  // settled and odd blind carriers clear, so that first handoffs with L clear meet both, on blind
  // and on announced carriers.
  function automatic bit first_payload_settled(int c, int count, bit handed_off);
    if (!handed_off) return (c % 2 == 0) || configs[c].constellation_mode != MODE_BLIND;
    return count[2];
  endfunction

  // Judgement of any pass: the first payload symbol's, and the opposite for every other locked
  // pass, taken for the first payload symbol of the same frame, so that a handoff gated by
  // another pass's judgement is wrong
  function automatic bit pass_settled(int c, state_t s, int count);
    int first_count;
    if (!s.locked) return count[1];
    first_count = (count + int'(HANDOFF_POSITION) - s.position) & ((1 << SYMBOL_COUNT_WIDTH) - 1);
    if (s.position == HANDOFF_POSITION) return first_payload_settled(c, count, s.handed_off);
    return !first_payload_settled(c, first_count, s.handed_off);
  endfunction

  // Advance the expected state by one frame pass and fill in its record
  function automatic void expect_pass(int c, int tp, bit pilot, inout record_t record);
    state_t s;
    int blocks_needed;
    freq_outcome_t outcome;
    s = states[c];
    blocks_needed = 1 << configs[c].freq_blocks_log2;

    if (pilot && tp == 0) s.run = 1;
    else if (pilot && tp == s.run) s.run++;
    else s.run = 0;

    record.locked   = s.locked;
    record.position = s.position;
    record.settled  = pass_settled(c, s, int'(record.rotated.symbol_count));
    if (!s.locked) begin
      if (s.search_count >= PILOT_DIFF_LENGTH && tp == PILOT_LENGTH - 1 && s.run == PILOT_LENGTH)
      begin
        s.locked = 1'b1;
        s.position = PILOT_LENGTH;
        s.misses = 0;
        s.blocks = 0;
        s.handed_off = 1'b0;
        s.armed = 1'b0;
        s.armed_frames = 0;
        s.verdict_written = 1'b0;
        s.field_modeled = 1'b0;
        s.field_live = 1'b0;
        model_lock(s.freq);
      end else if (s.search_count < PILOT_DIFF_LENGTH) begin
        s.search_count++;
      end

      // The differential window owns the union while unlocked
      s.held = 1'b0;
    end else begin
      if (s.position == 0) begin
        s.blocks   = (s.blocks < 15) ? s.blocks + 1 : 15;
        s.block_ok = 1'b1;
        s.armed    = s.handed_off;
        if (s.armed) s.armed_frames++;
      end
      if (s.position < PILOT_LENGTH) s.block_ok &= pilot && (tp == s.position);

      // Expect the estimator's union write on pilots 0 to 34, and none on pilot 35
      if (s.position < PILOT_LENGTH) begin
        record.union_check = UNION_NONE;
        if (model_pilot(
                s.freq,
                s.position,
                longint'(record.rotated.symbol.i),
                longint'(record.rotated.symbol.q)
            )) begin
          record.union_check = UNION_SUM;
          record.sum_i = s.freq.sum_i;
          record.sum_q = s.freq.sum_q;
          record.previous_i = s.freq.previous_i;
          record.previous_q = s.freq.previous_q;
        end
      end

      // Judge the pilots' alignment at position 32, on a block whose pilots all came through it
      if (s.position == PILOT_RESOLVE_LENGTH) model_resolve(s.freq, s.block_ok);

      // Expect the word read at 32 and 36 to carry the last verdict of this lock
      if ((s.position == PILOT_RESOLVE_LENGTH || s.position == PILOT_LENGTH) && s.verdict_written)
      begin
        record.read_check = 1'b1;
        record.read_held = s.verdict_held;
        record.read_winner = s.verdict_winner;
        record.read_constellation = s.verdict_constellation;
      end
      record.field_modeled = s.field_modeled;
      record.read_field = '{
          live: s.field_live,
          sum_re: IQ_SUM_WIDTH'(s.field_re),
          sum_im: IQ_SUM_WIDTH'(s.field_im)
      };
      record.field = record.read_field;

      // Class fields carried by this pass, then the store of a pending verdict
      if (configs[c].constellation_mode == MODE_BLIND) begin
        record.class_window = s.armed && s.position >= CLASS_WINDOW_FIRST
            && s.position < CLASS_APPLY_POSITION;
        record.class_applied = s.known && !record.class_window;
        if (s.armed && s.position >= CLASS_APPLY_POSITION && s.held) begin
          record.coast = 1'b1;
          held_passes++;
        end
        // Sum the 8PSK square of the window for the level ceiling
        if (s.armed && s.position >= CLASS_WINDOW_FIRST && s.position < CLASS_VERDICT_POSITION)
        begin
          if (s.position == CLASS_WINDOW_FIRST) s.level_square = 0;
          s.level_square += psk_level_word(
              int'(record.rotated.symbol.i), int'(record.rotated.symbol.q)
          ) ** 2;
        end
        record.class_constellation = s.kept;
        expect_field(c, s, record);
        if (s.position == CLASS_STORE_POSITION && s.pending) begin
          if (s.pending_winner) begin
            s.kept  = s.pending_constellation;
            s.known = 1'b1;
          end
          s.pending = 1'b0;
        end
        if (s.armed && s.position == CLASS_VERDICT_POSITION) begin
          record.verdict = 1'b1;
          record.winner = (window_turn[c] == 0.0) && !window_loud[c];
          record.constellation = record.winner ? window_constellation[c] : s.kept;
          record.change = record.winner && s.known && (record.constellation != s.kept);
          s.held = !record.winner && s.known && s.level_square >= LEVEL_SQUARE_LIMIT;
          if (!record.winner)
            $display(
                "channel %0d: ambiguous window with 8PSK square sum %0d, held %0d",
                c,
                s.level_square,
                s.held
            );
          s.pending = 1'b1;
          s.pending_winner = record.winner;
          s.pending_constellation = record.constellation;
          s.verdict_written = 1'b1;
          s.verdict_held = s.held;
          s.verdict_winner = record.winner;
          s.verdict_constellation = record.constellation;
        end
      end else begin
        record.class_applied = 1'b1;
        record.class_constellation = int'(configs[c].constellation_mode) - 1;
        s.kept = record.class_constellation;
        s.known = 1'b1;
        // An armed frame that is not blind clears the union at the verdict position
        if (s.armed && s.position == CLASS_VERDICT_POSITION) begin
          s.held = 1'b0;
          s.verdict_written = 1'b1;
          s.verdict_held = 1'b0;
          s.verdict_winner = 1'b0;
          s.verdict_constellation = 0;
        end
      end
      if (c == CORRECTED) begin
        record.field = '{
            live: s.field_live,
            sum_re: IQ_SUM_WIDTH'(s.field_re),
            sum_im: IQ_SUM_WIDTH'(s.field_im)
        };
      end

      // Apply the first handoff at position 47 of its own frame, written by position 43, and
      // every re-estimate at position 166 of its armed frame, written by position 162
      if ((s.position == HANDOFF_APPLY_WRITER && s.handed_off && !s.armed)
          || (s.position == REESTIMATE_APPLY_WRITER && s.armed))
        record.handoff_apply = 1'b1;

      // Judge the block at pilot 35. A missed block leaves the block count running.
      if (s.position == PILOT_LENGTH - 1) begin
        if (s.block_ok) begin
          s.misses = 0;
        end else begin
          s.misses++;
          if (s.misses >= configs[c].frame_miss_limit) begin
            s.locked = 1'b0;
            s.search_count = 0;
            s.pending = 1'b0;
            $display("channel %0d: frame lock expected to drop", c);
          end else if (!s.handed_off) begin
            $display("channel %0d: missed block %0d before the handoff, sum expected to restart",
                     c, s.blocks);
          end
        end
      end

      // Hand off at the first found and strong first payload symbol at or past block B with
      // the loop hold clear, restart after a missed block, and re-estimate in every later frame
      if (s.position == HANDOFF_POSITION) begin
        outcome = model_first_payload(
            s.freq,
            s.misses == 0,
            record.rotated.symbol_count[0],
            record.settled,
            record.rotated.loop_hold,
            configs[c].constellation_mode,
            configs[c].hierarchical,
            blocks_needed,
            configs[c].gain_target
        );
        record.union_check = (outcome.decision == FREQ_RESTART) ? UNION_RESTART
            : s.armed ? UNION_FREE : UNION_NONE;
        if (outcome.decision == FREQ_RESTART) begin
          record.sum_i = 0;
          record.sum_q = 0;
        end
        // Count the eligible handoffs by kind, L and judgement, re-estimates of announced
        // carriers alone, since a blind carrier's re-estimate is zero whatever L and the
        // judgement are
        if (outcome.eligible && outcome.angle != 0) begin
          if (outcome.decision == FREQ_REESTIMATE && outcome.blind)
            blind_reestimates[record.rotated.symbol_count[0]][record.settled]++;
          else
            settled_cases[outcome.decision == FREQ_REESTIMATE][record.rotated.symbol_count[0]][record.settled]++;
        end
        if (outcome.decision inside {FREQ_HANDOFF, FREQ_REESTIMATE}) begin
          record.handoff = 1'b1;
          record.handoff_value = outcome.value;
          record.handoff_kind = outcome.decision.name();
        end
        if (outcome.decision == FREQ_HANDOFF) begin
          s.handed_off = 1'b1;
          $display("channel %0d: handoff expected in block %0d with B = %0d", c, s.blocks,
                   blocks_needed);
          // The faded carrier misses block 2 and hands off from block 3, the first found block
          // after it, because the block count does not restart
          if (c == FADED && fade_done && !fade_judged) begin
            fade_judged = 1'b1;
            if (s.blocks != 3)
              fail($sformatf(
                   "channel %0d: handoff expected in block %0d, the scenario wants 3", c, s.blocks
                   ));
          end
        end
      end
      if (s.locked) s.position = (s.position + 1) % FRAME_LENGTH;
    end
    states[c] = s;
  endfunction

  function automatic record_t empty_record();
    record_t record;
    record.frame = 1'b0;
    record.rotated = '0;
    record.locked = 1'b0;
    record.position = 0;
    record.class_window = 1'b0;
    record.coast = 1'b0;
    record.class_applied = 1'b0;
    record.class_constellation = 0;
    record.handoff = 1'b0;
    record.handoff_apply = 1'b0;
    record.settled = cycle[0];
    record.verdict = 1'b0;
    record.winner = 1'b0;
    record.constellation = 0;
    record.change = 1'b0;
    record.handoff_value = '0;
    record.handoff_kind = "";
    record.increment = 1'b0;
    record.increment_i = 0;
    record.increment_q = 0;
    record.union_check = UNION_FREE;
    record.sum_i = 0;
    record.sum_q = 0;
    record.previous_i = 0;
    record.previous_q = 0;
    record.field_modeled = 1'b0;
    record.read_field = '0;
    record.field = '0;
    record.read_check = 1'b0;
    record.read_held = 1'b0;
    record.read_winner = 1'b0;
    record.read_constellation = 0;
    return record;
  endfunction

  // Pick a channel and build its pass
  function automatic void issue(output symbol_pass_t pass, output record_t record);
    int c;
    int tp;
    bit pilot;
    complex_t symbol;
    int eligible[$];
    pass   = '0;
    record = empty_record();
    if ($urandom_range(7) == 0) return;
    for (int k = 0; k < CHANNELS; k++) begin
      if (cycle - last_issue[k] >= MIN_SPACING && cycle >= quiet_until[k] && tx_frames[k] < RUN_FRAMES)
        eligible.push_back(k);
    end
    if (eligible.size() == 0) return;
    c = eligible[$urandom_range(eligible.size()-1)];
    last_issue[c] = cycle;

    // Take the pilots away for two blocks, then put them back
    if (c == OUTAGE && tx_position[c] == 0)
      pilots_on[c] = !(tx_frames[c] inside {OUTAGE_FRAME, OUTAGE_FRAME + 1});

    // Take the pilots away for block 2, the block of the handoff, once
    if (c == FADED && tx_position[c] == 0) begin
      pilots_on[c] = !(states[c].locked && states[c].blocks == 1 && !states[c].handed_off
                       && !fade_done);
      if (!pilots_on[c]) begin
        fade_done = 1'b1;
        $display("channel %0d: pilots off in block 2", c);
      end
    end

    // Send the payload of the corrected carrier's third armed frame four times too loud
    if (c == CORRECTED && tx_position[c] == 0) loud[c] = 1'b0;
    if (c == CORRECTED && tx_position[c] == CLASS_WINDOW_FIRST && states[c].locked
        && states[c].armed && states[c].armed_frames == LOUD_ARMED_FRAME && !loud[c]) begin
      loud[c] = 1'b1;
      $display("channel %0d: payload of armed frame %0d sent four times too loud", c,
               states[c].armed_frames);
    end

    // Change B in the pilot block of block 3, as a commit would
    if ((c == LOWERED || c == RAISED) && states[c].locked && states[c].blocks == CHANGE_BLOCK
        && states[c].position == 10 && configs[c].freq_blocks_log2 != ((c == LOWERED) ? 2'd0 : 2'd3))
    begin
      configs[c].freq_blocks_log2 = (c == LOWERED) ? 2'd0 : 2'd3;
      $display("channel %0d: B set to %0d in block %0d", c, 1 << configs[c].freq_blocks_log2,
               CHANGE_BLOCK);
    end

    symbol = transmit(c, tp, pilot);
    pass.valid = 1'b1;
    pass.loop_hold = (c == HELD) && states[c].locked && (states[c].blocks <= 1);
    pass.strobe = 1'b1;
    pass.channel = channel_t'(c);
    pass.symbol_count = symbol_count_t'(symbol_counts[c]);
    pass.sample_count = sample_count_t'(2 * symbol_counts[c]);
    pass.configuration = symbol_config(gained_config(configs[c]));
    pass.symbol = symbol;
    symbol_counts[c]++;

    record.frame = 1'b1;
    record.rotated = '{
        valid: 1'b1,
        drain: 1'b0,
        strobe: 1'b1,
        channel: pass.channel,
        sample_count: pass.sample_count,
        symbol_count: pass.symbol_count,
        loop_hold: pass.loop_hold,
        commit_pending: 1'b0,
        configuration: rotated_config(pass.configuration),
        symbol: symbol
    };
    expect_pass(c, tp, pilot, record);

    // Stop the cleared channel in mid-frame and restart it after a quiet time
    if (c == CLEARED && !clear_done && tx_frames[c] == CLEAR_FRAME && tx_position[c] == 600) begin
      quiet_until[c] = cycle + CLEAR_QUIET;
      clear_done = 1'b1;
    end
  endfunction

  // Compare the flags at stage 10
  function automatic void check_flags(record_t record);
    if (!record.frame || !record.locked) begin
      if (flags != '0) fail($sformatf("flags %p on an unlocked or idle pass", flags));
      return;
    end
    flag_checks++;
    if (!flags.frame_lock || int'(flags.frame_position) != record.position)
      fail($sformatf(
           "channel %0d: position %0d lock %0d, expected %0d",
           record.rotated.channel,
           flags.frame_position,
           flags.frame_lock,
           record.position
           ));
    if (flags.class_window != record.class_window || flags.coast != record.coast
        || flags.class_applied != record.class_applied
        || int'(flags.class_constellation) != record.class_constellation)
      fail($sformatf(
           "channel %0d: class flags %0d %0d %0d %0d at position %0d, expected %0d %0d %0d %0d",
           record.rotated.channel,
           flags.class_window,
           flags.coast,
           flags.class_applied,
           flags.class_constellation,
           record.position,
           record.class_window,
           record.coast,
           record.class_applied,
           record.class_constellation
           ));
  endfunction

  // Compare the class event at stage 14
  function automatic void check_event(record_t record);
    if (record.frame && record.verdict) events_expected++;
    if (class_event.valid != (record.frame && record.verdict)) begin
      fail($sformatf(
           "class event valid %0d, expected %0d for channel %0d",
           class_event.valid,
           record.verdict,
           record.rotated.channel
           ));
      return;
    end
    if (!class_event.valid) return;
    events_seen++;
    verdicts[record.rotated.channel]++;
    if (class_event.ambiguous) ambiguous_seen++;
    if (class_event.change) changes_seen++;
    $display("channel %0d: verdict %0d ambiguous %0d change %0d", class_event.channel,
             class_event.constellation, class_event.ambiguous, class_event.change);
    if (class_event.channel != record.rotated.channel || class_event.ambiguous != !record.winner
        || int'(class_event.constellation) != record.constellation
        || class_event.change != record.change)
      fail($sformatf(
           "channel %0d: event %p, expected winner %0d constellation %0d change %0d",
           record.rotated.channel,
           class_event,
           record.winner,
           record.constellation,
           record.change
           ));
  endfunction

  // Compare the update write at stage 13: the handoff applies, the corrected carrier's
  // increments, and no step, because a block without pilots never reaches the match count
  // that a resolution needs
  function automatic void check_update(record_t record);
    if (record.frame && record.increment) begin
      increments_seen++;
      if (!update_write.valid || update_write.value.kind != UPDATE_INCREMENT
          || update_write.channel != record.rotated.channel
          || int'($signed(
              update_write.value.payload
          )) != record.increment_i || int'(update_write.increment_q) != record.increment_q ||
              update_write.apply_count !=
              record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS))
        fail($sformatf(
             "channel %0d: increment %p, expected %0d %0d",
             record.rotated.channel,
             update_write,
             record.increment_i,
             record.increment_q
             ));
    end else if (update_write.valid && update_write.value.kind == UPDATE_INCREMENT) begin
      fail($sformatf("increment %p not expected", update_write));
    end
    if (update_write.valid && update_write.value.kind == UPDATE_PHASE_STEP) steps_seen++;
    if (record.frame && record.handoff_apply) begin
      if (!update_write.valid || update_write.value.kind != UPDATE_HANDOFF
          || update_write.channel != record.rotated.channel
          || update_write.apply_count != record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS))
        fail($sformatf(
             "channel %0d: handoff apply %p, expected from position %0d at symbol count %0d",
             record.rotated.channel,
             update_write,
             record.position,
             record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS)
             ));
      handoff_applies++;
      if (record.position == REESTIMATE_APPLY_WRITER) reestimate_applies++;
    end else if (update_write.valid && update_write.value.kind == UPDATE_HANDOFF) begin
      fail($sformatf("handoff apply %p not expected", update_write));
    end
  endfunction

  // Compare the frequency handoff at stage 26
  function automatic void check_handoff(record_t record);
    if (record.frame && record.handoff) handoffs_expected++;
    if (handoff.valid != (record.frame && record.handoff)) begin
      fail($sformatf(
           "handoff valid %0d, expected %0d for channel %0d",
           handoff.valid,
           record.handoff,
           record.rotated.channel
           ));
      return;
    end
    if (!handoff.valid) return;
    handoffs_seen++;
    if (record.handoff_kind != "" && handoff.channel == record.rotated.channel)
      $display(
          "channel %0d: %s %0d with L %0d settled %0d, reference %0d",
          handoff.channel,
          record.handoff_kind,
          handoff.freq,
          record.rotated.symbol_count[0],
          record.settled,
          record.handoff_value
      );
    if (record.handoff_kind == "FREQ_REESTIMATE") reestimates_seen++;

    // Count the first handoffs with L clear under the settled judgement: a blind carrier's
    // carries the reference's value and an announced carrier's is zero
    if (record.handoff_kind == "FREQ_HANDOFF" && !record.rotated.symbol_count[0] && record.settled
        && handoff.channel == record.rotated.channel && handoff.freq == record.handoff_value) begin
      if (record.rotated.configuration.constellation_mode != MODE_BLIND) begin
        if (handoff.freq == '0) announced_settled_zeros++;
      end else if (handoff.freq != '0) begin
        blind_settled_values++;
      end
    end
    if (record.handoff_kind == "FREQ_REESTIMATE"
        && record.rotated.configuration.constellation_mode == MODE_BLIND && handoff.freq != '0) begin
      blind_nonzero++;
      fail($sformatf(
           "channel %0d: blind re-estimate %0d, expected 0", record.rotated.channel, handoff.freq));
    end
    if (handoff.channel != record.rotated.channel || handoff.freq != record.handoff_value)
      fail($sformatf(
           "channel %0d: %s %0d for channel %0d, the reference gives %0d",
           record.rotated.channel,
           record.handoff_kind,
           handoff.freq,
           handoff.channel,
           record.handoff_value
           ));
  endfunction

  // Compare the union write at stage 14. The estimator's write of a pilot puts back every bit
  // outside its fields as the pass read it, with the corrector's field as its write-back leaves
  // it, and the word read at 32 and 36 still carries the last verdict.
  function automatic void check_union(record_t record);
    int c;
    union_ctx_t seen;
    union_ctx_t kept;
    union_ctx_t want;
    bit write;
    write = u_dut.union_write_s14;
    seen  = u_dut.union_write_data_s14;
    if (write && !record.frame) begin
      fail("union write without a frame pass");
      return;
    end
    if (!record.frame) return;
    c = int'(record.rotated.channel);
    kept = last_union[c];

    if (record.read_check) begin
      union_checks++;
      if (record.read_held) held_reads++;
      if (kept.classifier.verdict.held != record.read_held
          || kept.classifier.verdict.winner != record.read_winner
          || int'(kept.classifier.verdict.constellation) != record.read_constellation
          || (record.field_modeled && kept.iq.field != record.read_field))
        fail($sformatf(
             "channel %0d: position %0d read held %0d winner %0d constellation %0d field %p, expected %0d %0d %0d %p",
             c,
             record.position,
             kept.classifier.verdict.held,
             kept.classifier.verdict.winner,
             kept.classifier.verdict.constellation,
             kept.iq.field,
             record.read_held,
             record.read_winner,
             record.read_constellation,
             record.read_field
             ));
    end

    unique case (record.union_check)
      UNION_NONE: begin
        union_checks++;
        if (write) fail($sformatf("channel %0d: union write at position %0d", c, record.position));
      end
      UNION_SUM, UNION_RESTART: begin
        union_checks++;
        want = kept;
        want.freq.sum_i = record.sum_i;
        want.freq.sum_q = record.sum_q;
        if (record.union_check == UNION_SUM) begin
          want.freq.previous_i = record.previous_i;
          want.freq.previous_q = record.previous_q;
        end else begin
          want.freq.previous_i = seen.freq.previous_i;
          want.freq.previous_q = seen.freq.previous_q;
        end
        if (record.field_modeled) want.iq.field = record.field;
        if (record.field_modeled && record.read_field.live) merged_writes++;
        if (!write || seen != want)
          fail($sformatf(
               "channel %0d: union write %0d at position %0d of %h, expected %h",
               c,
               write,
               record.position,
               seen,
               want
               ));
      end
      default: ;
    endcase
    if (write) last_union[c] = seen;
  endfunction

  initial begin
    symbol_pass_t pass;
    record_t record;
    bit done;
    bit clearing;

    errors = 0;
    flag_checks = 0;
    events_seen = 0;
    events_expected = 0;
    ambiguous_seen = 0;
    held_passes = 0;
    changes_seen = 0;
    steps_seen = 0;
    step_reports_seen = 0;
    handoffs_seen = 0;
    blind_settled_values = 0;
    announced_settled_zeros = 0;
    handoffs_expected = 0;
    handoff_applies = 0;
    reestimates_seen = 0;
    reestimate_applies = 0;
    settled_cases = '{default: 0};
    blind_reestimates = '{default: 0};
    blind_nonzero = 0;
    union_checks = 0;
    merged_writes = 0;
    held_reads = 0;
    increments_seen = 0;
    clear_done = 1'b0;
    fade_done = 1'b0;
    fade_judged = 1'b0;
    reset_done = 1'b0;
    reset_end = 0;
    traffic_start = RECORD_DEPTH + SWEEP_HOLD_CYCLES;
    for (int c = 0; c < CHANNELS; c++) begin
      configs[c] = CONFIG_RESET;
      configs[c].constellation_mode = (c == ANNOUNCED) ? MODE_16QAM
          : (c == ANNOUNCED_8PSK) ? MODE_8PSK : (c == ANNOUNCED_QPSK) ? MODE_QPSK : MODE_BLIND;
      configs[c].freq_blocks_log2 = (c == LONG_SUM) ? 2'd2 : (c == LOWERED) ? 2'd3
          : (c == FADED || c == ANNOUNCED_QPSK) ? 2'd1 : 2'd0;
      configs[c].frame_miss_limit = 3'd2;
      states[c] = '{default: 0};
      tx_position[c] = $urandom_range(FRAME_LENGTH - 1);

      // Start the forced 16-QAM and 8PSK carriers on an even position and the forced QPSK one
      // on an odd position, so that their first payload symbols read L clear and L set
      if (c == ANNOUNCED || c == ANNOUNCED_8PSK) tx_position[c] = tx_position[c] & ~1;
      if (c == ANNOUNCED_QPSK) tx_position[c] = tx_position[c] | 1;
      tx_frames[c] = 0;
      pilots_on[c] = 1'b1;
      loud[c] = 1'b0;
      window_loud[c] = 1'b0;
      last_union[c] = '0;
      configs[c].iq_enable = (c == CORRECTED);
      window_turn[c] = 0.0;
      window_constellation[c] = 0;
      last_issue[c] = -100;
      verdicts[c] = 0;
      symbol_counts[c] = 0;
      quiet_until[c] = 0;
      $display("channel %0d: mode %s, B %0d, start position %0d", c,
               configs[c].constellation_mode.name(), 1 << configs[c].freq_blocks_log2,
               tx_position[c]);
    end
    for (int k = 0; k < RECORD_DEPTH; k++) records[k] = empty_record();

    cycle = RECORD_DEPTH;
    rst_n = 1'b0;
    pass_s0 = '0;
    derotator_frame_pass_s10 = '0;
    detector_frame_settled_s14 = 1'b0;
    clear = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("holding passes for %0d cycles while the banks sweep", SWEEP_HOLD_CYCLES);

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;

      check_flags(records[(cycle-FLAG_DELAY)%RECORD_DEPTH]);
      check_event(records[(cycle-EVENT_DELAY)%RECORD_DEPTH]);
      check_handoff(records[(cycle-HANDOFF_DELAY)%RECORD_DEPTH]);
      check_update(records[(cycle-UPDATE_DELAY)%RECORD_DEPTH]);
      if (rst_n) check_union(records[(cycle-EVENT_DELAY)%RECORD_DEPTH]);
      if (status.valid && (status.slip || status.correction)) step_reports_seen++;

      // Clear the stopped channel once its passes have left, in a cycle without a pass so that
      // the banks' wipes find a free write cycle
      clear <= '0;
      clearing = 1'b0;
      if (clear_done && cycle == quiet_until[CLEARED] - 8) begin
        clearing = 1'b1;
        clear <= '{valid: 1'b1, channel: channel_t'(CLEARED)};
        states[CLEARED] = '{default: 0};
        last_union[CLEARED] = '0;
        $display("channel %0d: cleared, restarting at position %0d", CLEARED, tx_position[CLEARED]);
      end

      // Reset the unit in mid-window, which forgets every channel's state and passes in flight
      if (!reset_done && tx_frames[STEADY] == RESET_FRAME && tx_position[STEADY] == 100) begin
        reset_done = 1'b1;
        reset_end = cycle + RESET_LENGTH;
        traffic_start = reset_end + SWEEP_HOLD_CYCLES;
        rst_n <= 1'b0;
        for (int k = 0; k < RECORD_DEPTH; k++) records[k] = empty_record();
        for (int c = 0; c < CHANNELS; c++) begin
          states[c] = '{default: 0};
          last_union[c] = '0;
        end
        $display("cycle %0d: reset in mid-window", cycle);
      end
      if (reset_done && cycle == reset_end) rst_n <= 1'b1;

      if (cycle < traffic_start || clearing) begin
        pass   = '0;
        record = empty_record();
      end else begin
        issue(pass, record);
      end
      records[cycle%RECORD_DEPTH] = record;
      pass_s0 <= pass;
      derotator_frame_pass_s10 <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;
      detector_frame_settled_s14 <= records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].settled;

      done = 1'b1;
      for (int c = 0; c < CHANNELS; c++) if (tx_frames[c] < RUN_FRAMES) done = 1'b0;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
        done = 1'b1;
      end
    end

    // Let the pipeline empty
    repeat (40) begin
      @(posedge clk);
      cycle++;
      pass_s0 <= '0;
      records[cycle%RECORD_DEPTH] = empty_record();
      check_flags(records[(cycle-FLAG_DELAY)%RECORD_DEPTH]);
      check_event(records[(cycle-EVENT_DELAY)%RECORD_DEPTH]);
      check_handoff(records[(cycle-HANDOFF_DELAY)%RECORD_DEPTH]);
      check_update(records[(cycle-UPDATE_DELAY)%RECORD_DEPTH]);
      check_union(records[(cycle-EVENT_DELAY)%RECORD_DEPTH]);
      derotator_frame_pass_s10   <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;
      detector_frame_settled_s14 <= records[(cycle-SETTLED_DELAY)%RECORD_DEPTH].settled;
    end

    $display("%0d flag checks, %0d class events of %0d expected, %0d ambiguous, %0d changes",
             flag_checks, events_seen, events_expected, ambiguous_seen, changes_seen);
    $display("%0d held payload passes", held_passes);
    $display(
        "%0d re-estimates, %0d union checks, %0d merged writes, %0d held words read, %0d increments",
        reestimates_seen, union_checks, merged_writes, held_reads, increments_seen);
    if (reestimates_seen < 4 * CHANNELS || merged_writes < PILOT_RESOLVE_LENGTH + 1
        || held_reads < 2 || increments_seen < 2 || held_passes == 0)
      fail("the scenario produced too few re-estimates, merged writes, held words or increments");
    if (steps_seen != 0)
      fail($sformatf("%0d phase steps on carriers without rotation", steps_seen));
    if (step_reports_seen != 0)
      fail($sformatf("%0d slips or corrections on carriers without rotation", step_reports_seen));
    $display(
        "%0d handoffs of %0d expected, verdicts of the lowered, raised and held carriers %0d %0d %0d",
        handoffs_seen, handoffs_expected, verdicts[LOWERED], verdicts[RAISED], verdicts[HELD]);
    $display("%0d handoff applies, %0d of them from position %0d", handoff_applies,
             reestimate_applies, REESTIMATE_APPLY_WRITER);
    if (handoff_applies < CHANNELS || reestimate_applies < 2 * CHANNELS)
      fail($sformatf("%0d handoff applies for %0d handoffs", handoff_applies, handoffs_expected));

    // Expect each settled case among the handoffs whose sum would hand off, and blind
    // re-estimates that are zero for being blind alone
    $display("blind re-estimates with a sum to hand off: L clear %0d and %0d, L set %0d and %0d",
             blind_reestimates[0][0], blind_reestimates[0][1], blind_reestimates[1][0],
             blind_reestimates[1][1]);
    if (blind_reestimates[0][0] == 0)
      fail("no blind re-estimate with L clear and the judgement clear whose sum would hand off");
    $display("%0d blind re-estimates were not zero", blind_nonzero);
    for (int kind = 0; kind < 2; kind++) begin
      $display(
          "%s with a sum to hand off: L clear %0d and %0d, L set %0d and %0d (settled clear and set)",
          kind ? "announced re-estimates" : "first handoffs", settled_cases[kind][0][0],
          settled_cases[kind][0][1], settled_cases[kind][1][0], settled_cases[kind][1][1]);
      if (settled_cases[kind][0][0] == 0 || settled_cases[kind][0][1] == 0)
        fail($sformatf(
             "no %s with L clear and settled %s",
             kind ? "re-estimate" : "first handoff",
             (settled_cases[kind][0][0] == 0) ? "clear" : "set"
             ));
    end
    $display(
        "first handoffs with L clear and settled set: %0d blind with the reference's value, %0d announced of zero",
        blind_settled_values, announced_settled_zeros);
    if (blind_settled_values == 0)
      fail("no blind first handoff with L clear and settled set carried the reference's value");
    if (announced_settled_zeros == 0)
      fail("no announced first handoff with L clear and settled set was zero");
    if (events_expected < 3 * CHANNELS || ambiguous_seen != 2 || changes_seen < RUN_FRAMES - 7)
      fail("the scenario produced too few verdicts, ambiguities or changes");
    if (handoffs_expected < CHANNELS || verdicts[LOWERED] < 2 || verdicts[RAISED] < 6
        || verdicts[HELD] < 2 || !fade_judged)
      fail(
          "the scenario produced too few handoffs, or too few verdicts after a change of B or a held handoff");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  `include "tb_frame_signs.svh"

endmodule
