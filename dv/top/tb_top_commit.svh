// Commits around a change of frame lock

localparam int COMMIT_CHANNELS = 4;
localparam longint COMMIT_FIRST_FRAME_SYMBOL = 60;
localparam int COMMIT_POLL_LIMIT = 4000;
localparam longint COMMIT_MUTE_LENGTH = 96;

// Phase loop gains before and after the commit. The committed alpha of 7/8 turns the
// derotator by tens of degrees within a few symbols, so the apply shows in the hard labels.
localparam logic [31:0] COMMIT_LOOP_BEFORE = 32'h0000_2E26;
localparam logic [31:0] COMMIT_LOOP_AFTER = 32'h0000_2EE3;

// Mode word with a frame miss limit of one, so a silent pilot block drops the lock
function automatic logic [31:0] commit_mode_word(input int mode);
  return 32'(mode) | (32'(DETECTOR_E3) << 4) | (32'd1 << 9);
endfunction

// Give a channel the same samples as in every other trial
function automatic void replay_carrier(input int channel, input longint mute);
  tb_carrier carrier;
  carrier = new(0, seed);
  carrier.channel = channel;
  carrier.esn0_db = esn0_db;
  carrier.amplitude = amplitude;
  carrier.initial_phase = 0.3;
  carrier.timing_offset = 0.3;
  carrier.frame_offset = FRAME_LENGTH - int'(COMMIT_FIRST_FRAME_SYMBOL);
  carrier.mute_sample = mute;
  carrier.mute_length = COMMIT_MUTE_LENGTH;
  u_channelizer.carriers[channel] = carrier;
endfunction

// Configure and enable every channel with the commit target left in the shadow
task automatic commit_trial_start(input longint mute, output longint first_cycle,
                                  output longint base);
  for (int c = 0; c < COMMIT_CHANNELS; c++) begin
    write_register(channel_address(c, CFG_MODE_OFFSET), commit_mode_word(CONST_QPSK + 1));
    write_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), COMMIT_LOOP_BEFORE);
    write_register(channel_address(c, CFG_GAIN_OFFSET), 32'h0200_0000 | 32'(initial_gain));
    write_register(channel_address(c, CTRL_OFFSET), CTRL_COMMIT);
    write_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), COMMIT_LOOP_AFTER);
    replay_carrier(c, mute);
    write_register(channel_address(c, CTRL_OFFSET), CTRL_ENABLE);
    enabled[c] = 1;
    ever_enabled[c] = 1;
    count_checked[c] = 0;
    collecting[c] = 0;
    since_frame_start[c] = -1;
    previous_start_locked[c] = 0;
    phase_lock_seen[c] = 0;
    frame_lock_seen[c] = 0;
  end

  // Release the channels together and note the first sample of channel 0
  base = u_channelizer.accepted[0];
  for (int c = 0; c < COMMIT_CHANNELS; c++) u_channelizer.schedule.paused[c] = 0;
  while (u_channelizer.accepted[0] == base) @(posedge clk);
  first_cycle = cycle;
endtask

// Drain and disable every channel, with the shadow back at the gains it started with
task automatic commit_trial_stop();
  for (int c = 0; c < COMMIT_CHANNELS; c++)
    write_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), COMMIT_LOOP_BEFORE);
  for (int c = 0; c < COMMIT_CHANNELS; c++) stop_channel(c);
endtask

// Check COMMIT where the rule decides it without the model. After a loss every request meets an
// unlocked symbol in the trial, and after the probe saw the acquisition none meets a frame start.
task automatic commit_check_pending(input bit losing, input int trial, input int first_offset,
                                    input int span, input int last_offset);
  logic [31:0] control;
  int offset;
  for (int c = 0; c < COMMIT_CHANNELS; c++) begin
    offset = first_offset + c * span + trial;
    if (offset > last_offset || (!losing && offset < 0)) continue;
    read_register(channel_address(c, CTRL_OFFSET), control);
    if (((control & CTRL_COMMIT) != 0) != !losing)
      fail($sformatf(
           "trial %0d channel %0d: COMMIT reads %0d at the end of the trial, written %0d cycles from the change",
           trial,
           c,
           (control & CTRL_COMMIT) != 0,
           offset
           ));
  end
endtask

// Poll channel 0 until its frame lock reads the wanted value
task automatic commit_poll_lock(input bit wanted, output longint seen_cycle);
  logic [31:0] status;
  for (int attempt = 0; attempt < COMMIT_POLL_LIMIT; attempt++) begin
    read_register(channel_address(0, STATUS_OFFSET), status);
    if (status[1] === wanted) begin
      seen_cycle = cycle;
      return;
    end
  end
  fail($sformatf("channel 0: frame lock never read %0d in %0d polls", wanted, COMMIT_POLL_LIMIT));
  seen_cycle = cycle;
endtask

// Write COMMIT on every channel at its own offset from the change of frame lock seen in the probe
task automatic scenario_commit();
  string edge_name;
  bit losing;
  int from_offset;
  int to_offset;
  int span;
  int trials;
  longint mute;
  longint trial_samples;
  longint first_cycle;
  longint base;
  longint seen_cycle;
  longint change;
  longint target;
  int offset;

  if (!$value$plusargs("edge=%s", edge_name)) edge_name = "acquire";
  losing = edge_name == "lose";
  from_offset = plusarg_int("from", -96);
  to_offset = plusarg_int("to", 31);
  span = (to_offset - from_offset + COMMIT_CHANNELS) / COMMIT_CHANNELS;
  trials = span;

  // Silence the second pilot block alone, so the payload after the loss shows the commit
  mute = losing ? 2 * (COMMIT_FIRST_FRAME_SYMBOL + longint'(FRAME_LENGTH) - 9) - 8 : -1;
  trial_samples = 2 * (COMMIT_FIRST_FRAME_SYMBOL + longint'(losing ? FRAME_LENGTH + 200 : 240));
  for (int c = 0; c < COMMIT_CHANNELS; c++) begin
    u_channelizer.schedule.add(c, 100.0, real'(c));
    u_channelizer.schedule.paused[c] = 1;
  end
  u_channelizer.running = 1;
  $display(
      "commit: %0d channels, frame lock %s, offsets %0d to %0d cycles from the probe, %0d trials",
      COMMIT_CHANNELS, losing ? "lost" : "acquired", from_offset, to_offset, trials);

  // Probe the cycle at which channel 0 shows the change, relative to its first sample
  commit_trial_start(mute, first_cycle, base);
  commit_poll_lock(1'b1, seen_cycle);
  if (losing) begin
    wait_samples(0, base + mute - 16);
    commit_poll_lock(1'b0, seen_cycle);
  end
  change = seen_cycle - first_cycle;
  $display("commit: probe sees the change %0d cycles after the first sample", change);
  wait_samples(0, base + trial_samples);
  commit_trial_stop();

  // Sweep the commit across the change, one offset per channel and trial
  for (int t = 0; t < trials; t++) begin
    commit_trial_start(mute, first_cycle, base);
    for (int c = 0; c < COMMIT_CHANNELS; c++) begin
      offset = from_offset + c * span + t;
      if (offset > to_offset) continue;
      target = first_cycle + change + longint'(offset) + longint'(c);
      if (cycle >= target) begin
        fail($sformatf(
             "trial %0d channel %0d: cycle %0d already past the commit target %0d",
             t,
             c,
             cycle,
             target
             ));
        continue;
      end
      while (cycle < target) @(posedge clk);
      write_register(channel_address(c, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
      $display("commit: trial %0d channel %0d written %0d cycles from the probe's change", t, c,
               offset);
    end
    wait_samples(0, base + trial_samples);
    commit_check_pending(losing, t, from_offset, span, to_offset);
    commit_trial_stop();
  end
  check_counts();
endtask
