// Frame sync classification testbench
module tb_frame_class;
  import jd_pkg::*;
  import tb_frame_pkg::constellation_point;
  import tb_frame_pkg::label_quadrant;
  import tb_frame_pkg::psk_level_word;
  import tb_frame_pkg::LEVEL_SQUARE_LIMIT;

  localparam int CHANNELS = 11;
  localparam int RECORD_DEPTH = 32;
  localparam int FLAG_DELAY = 11;
  localparam int UPDATE_DELAY = 14;
  localparam int EVENT_DELAY = 15;
  localparam int HANDOFF_DELAY = 27;
  localparam int NOISE = 100;
  localparam int RUN_FRAMES = 12;
  localparam int CLEAR_QUIET = 48;
  localparam int WATCHDOG_CYCLES = 600000;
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
  localparam int CHANGE_BLOCK = 3;
  localparam int OUTAGE_FRAME = 5;
  localparam int TURNED_FRAME = 6;
  localparam int CLEAR_FRAME = 5;
  localparam int RESET_FRAME = 10;
  localparam int RESET_LENGTH = 4;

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
    bit verdict;
    bit winner;
    int constellation;
    bit change;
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
  } state_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_s0;
  rotated_pass_t derotator_frame_pass_s10;
  iq_signs_t detector_frame_iq_s12;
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
      LOWERED: return 2;
      FADED: return 2;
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
      if (position == CLASS_WINDOW_FIRST) begin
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

  // Advance the expected state by one frame pass and fill in its record
  function automatic void expect_pass(int c, int tp, bit pilot, inout record_t record);
    state_t s;
    int blocks_needed;
    s = states[c];
    blocks_needed = 1 << configs[c].freq_blocks_log2;

    if (pilot && tp == 0) s.run = 1;
    else if (pilot && tp == s.run) s.run++;
    else s.run = 0;

    record.locked   = s.locked;
    record.position = s.position;
    if (!s.locked) begin
      if (s.search_count >= PILOT_DIFF_LENGTH && tp == PILOT_LENGTH - 1 && s.run == PILOT_LENGTH)
      begin
        s.locked = 1'b1;
        s.position = PILOT_LENGTH;
        s.misses = 0;
        s.blocks = 0;
        s.handed_off = 1'b0;
        s.armed = 1'b0;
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
      end
      if (s.position < PILOT_LENGTH) s.block_ok &= pilot && (tp == s.position);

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
        if (s.position == CLASS_STORE_POSITION && s.pending) begin
          if (s.pending_winner) begin
            s.kept  = s.pending_constellation;
            s.known = 1'b1;
          end
          s.pending = 1'b0;
        end
        if (s.armed && s.position == CLASS_VERDICT_POSITION) begin
          record.verdict = 1'b1;
          record.winner = (window_turn[c] == 0.0);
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
        end
      end else begin
        record.class_applied = 1'b1;
        record.class_constellation = int'(configs[c].constellation_mode) - 1;
        s.kept = record.class_constellation;
        s.known = 1'b1;
        // An armed frame that is not blind clears the union at the verdict position
        if (s.armed && s.position == CLASS_VERDICT_POSITION) s.held = 1'b0;
      end

      // Apply the handoff at position 47 of its own frame, with the write of position 43
      if (s.position == HANDOFF_APPLY_WRITER && s.apply_due) begin
        record.handoff_apply = 1'b1;
        s.apply_due = 1'b0;
      end

      // Hand off at the first found pilot 35 at or past block B with the loop hold clear. A
      // missed block before the handoff restarts the sum and leaves the block count running.
      // Every found block here carries its pilots at full level, so its sum is strong.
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
        if (s.locked && !s.handed_off && s.block_ok && s.blocks >= blocks_needed
            && !record.rotated.loop_hold)
        begin
          s.handed_off   = 1'b1;
          s.apply_due    = 1'b1;
          record.handoff = 1'b1;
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
    record.verdict = 1'b0;
    record.winner = 1'b0;
    record.constellation = 0;
    record.change = 1'b0;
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

  // Compare the update write at stage 13: the handoff applies, and no step, because a block
  // without pilots never reaches the match count that a resolution needs
  function automatic void check_update(record_t record);
    if (update_write.valid && update_write.value.kind == UPDATE_INCREMENT)
      fail($sformatf("increment %p with the corrector disabled", update_write));
    if (update_write.valid && update_write.value.kind == UPDATE_PHASE_STEP) steps_seen++;
    if (record.frame && record.handoff_apply) begin
      if (!update_write.valid || update_write.value.kind != UPDATE_HANDOFF
          || update_write.channel != record.rotated.channel
          || update_write.apply_count != record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS))
        fail($sformatf(
             "channel %0d: handoff apply %p, expected at symbol count %0d",
             record.rotated.channel,
             update_write,
             record.rotated.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS)
             ));
      handoff_applies++;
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
    if (handoff.channel != record.rotated.channel)
      fail($sformatf(
           "handoff for channel %0d, expected %0d", handoff.channel, record.rotated.channel));
  endfunction

  initial begin
    symbol_pass_t pass;
    record_t record;
    bit done;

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
    handoffs_expected = 0;
    handoff_applies = 0;
    clear_done = 1'b0;
    fade_done = 1'b0;
    fade_judged = 1'b0;
    reset_done = 1'b0;
    reset_end = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      configs[c] = CONFIG_RESET;
      configs[c].constellation_mode = (c == ANNOUNCED) ? MODE_16QAM : MODE_BLIND;
      configs[c].freq_blocks_log2 = (c == LONG_SUM) ? 2'd2 : (c == LOWERED) ? 2'd3
          : (c == FADED) ? 2'd1 : 2'd0;
      configs[c].frame_miss_limit = 3'd2;
      states[c] = '{default: 0};
      tx_position[c] = $urandom_range(FRAME_LENGTH - 1);
      tx_frames[c] = 0;
      pilots_on[c] = 1'b1;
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
    clear = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;

      check_flags(records[(cycle-FLAG_DELAY)%RECORD_DEPTH]);
      check_event(records[(cycle-EVENT_DELAY)%RECORD_DEPTH]);
      check_handoff(records[(cycle-HANDOFF_DELAY)%RECORD_DEPTH]);
      check_update(records[(cycle-UPDATE_DELAY)%RECORD_DEPTH]);
      if (status.valid && (status.slip || status.correction)) step_reports_seen++;

      // Clear the stopped channel once its passes have left
      clear <= '0;
      if (clear_done && cycle == quiet_until[CLEARED] - 8) begin
        clear <= '{valid: 1'b1, channel: channel_t'(CLEARED)};
        states[CLEARED] = '{default: 0};
        $display("channel %0d: cleared, restarting at position %0d", CLEARED, tx_position[CLEARED]);
      end

      // Reset the unit in mid-window, which forgets every channel's state and passes in flight
      if (!reset_done && tx_frames[STEADY] == RESET_FRAME && tx_position[STEADY] == 100) begin
        reset_done = 1'b1;
        reset_end  = cycle + RESET_LENGTH;
        rst_n <= 1'b0;
        for (int k = 0; k < RECORD_DEPTH; k++) records[k] = empty_record();
        for (int c = 0; c < CHANNELS; c++) states[c] = '{default: 0};
        $display("cycle %0d: reset in mid-window", cycle);
      end
      if (reset_done && cycle == reset_end) rst_n <= 1'b1;

      if (reset_done && cycle < reset_end) begin
        pass   = '0;
        record = empty_record();
      end else begin
        issue(pass, record);
      end
      records[cycle%RECORD_DEPTH] = record;
      pass_s0 <= pass;
      derotator_frame_pass_s10 <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;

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
      derotator_frame_pass_s10 <= records[(cycle-DEROTATOR_LATENCY)%RECORD_DEPTH].rotated;
    end

    $display("%0d flag checks, %0d class events of %0d expected, %0d ambiguous, %0d changes",
             flag_checks, events_seen, events_expected, ambiguous_seen, changes_seen);
    $display("%0d held payload passes", held_passes);
    if (steps_seen != 0)
      fail($sformatf("%0d phase steps on carriers without rotation", steps_seen));
    if (step_reports_seen != 0)
      fail($sformatf("%0d slips or corrections on carriers without rotation", step_reports_seen));
    $display(
        "%0d handoffs of %0d expected, verdicts of the lowered, raised and held carriers %0d %0d %0d",
        handoffs_seen, handoffs_expected, verdicts[LOWERED], verdicts[RAISED], verdicts[HELD]);
    $display("%0d handoff applies", handoff_applies);
    if (handoff_applies < CHANNELS)
      fail($sformatf("%0d handoff applies for %0d handoffs", handoff_applies, handoffs_expected));
    if (events_expected < 3 * CHANNELS || ambiguous_seen != 1 || changes_seen < RUN_FRAMES - 7)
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
