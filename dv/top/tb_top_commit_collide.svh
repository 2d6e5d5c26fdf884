// Commits of many unlocked channels

localparam int COMMIT_COLLIDE_CHANNELS = 16;

// Spread the committing channels over the channel numbers
function automatic int commit_collide_channel(input int index);
  return 4 * index + index % 4;
endfunction

// Commit every channel again and again, alternating its phase loop gains. Noise alone keeps every
// channel unlocked, so each symbol sends a request while COMMIT is set.
task automatic scenario_commit_collide();
  tb_carrier carrier;
  logic [31:0] control;
  int channel;
  int commits_wanted;
  int total_wanted;
  int total_done;
  int done[COMMIT_COLLIDE_CHANNELS];
  bit pending[COMMIT_COLLIDE_CHANNELS];
  longint deadline;
  longint next_report;

  commits_wanted = plusarg_int("commits", 100);
  total_wanted = commits_wanted * COMMIT_COLLIDE_CHANNELS;
  u_channelizer.gap_rng = new(seed * 13 + 1);
  u_channelizer.valid_per_mille = plusarg_int("valid", 850);

  // Start noise carriers with the first gains active
  for (int k = 0; k < COMMIT_COLLIDE_CHANNELS; k++) begin
    channel = commit_collide_channel(k);
    carrier = make_carrier(channel, plusarg_real("rate", 20.0), CONST_QPSK);
    carrier.mute_sample = 0;
    carrier.mute_keeps_noise = 1;
    start_channel(channel, CONST_QPSK + 1, 0);
    done[k] = 0;
    pending[k] = 0;
  end
  $display("commit collide: %0d unlocked channels, %0d commits each, %0d per mille valid",
           COMMIT_COLLIDE_CHANNELS, commits_wanted, u_channelizer.valid_per_mille);
  run_source(0);

  // Poll the channels in turn and start a new commit on each one whose COMMIT reads 0. The shadow
  // is written only then, so that no write lands between a request and its copy.
  deadline = cycle + run_cycles;
  next_report = cycle + PROGRESS_CYCLES;
  total_done = 0;
  while (total_done < total_wanted && cycle < deadline) begin
    for (int k = 0; k < COMMIT_COLLIDE_CHANNELS; k++) begin
      channel = commit_collide_channel(k);
      read_register(channel_address(channel, CTRL_OFFSET), control);
      if ((control & CTRL_COMMIT) != 0) continue;
      if (pending[k]) begin
        pending[k] = 0;
        done[k]++;
        total_done++;
      end
      if (done[k] >= commits_wanted) continue;
      write_register(channel_address(channel, CFG_PHASE_LOOP_OFFSET),
                     done[k] % 2 == 0 ? COMMIT_LOOP_AFTER : COMMIT_LOOP_BEFORE);
      write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
      pending[k] = 1;
    end
    if (cycle >= next_report) begin
      $display("commit collide: cycle %0d, %0d of %0d commits copied", cycle, total_done,
               total_wanted);
      next_report += PROGRESS_CYCLES;
    end
  end

  // Require every commit to have been copied
  $display("commit collide: %0d of %0d commits copied by cycle %0d", total_done, total_wanted,
           cycle);
  for (int k = 0; k < COMMIT_COLLIDE_CHANNELS; k++) begin
    channel = commit_collide_channel(k);
    if (done[k] != commits_wanted)
      fail($sformatf(
           "channel %0d: %0d of %0d commits copied within %0d cycles",
           channel,
           done[k],
           commits_wanted,
           run_cycles
           ));
  end
  check_counts();
endtask
