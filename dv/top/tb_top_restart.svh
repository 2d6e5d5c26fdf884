// Restart scenarios

localparam logic [31:0] PHASE_LOOP_RESET = 32'h0000_2E26;
localparam logic [31:0] TIMING_LOOP_RESET = 32'h0000_3027;
localparam logic [31:0] GAIN_BLOCK_64 = 32'h0200_0000;

// Cycles from the first restart write until CTRL reads RESTART and DRAIN as 0 on every channel
// of the burst, so that a hang fails long before the watchdog
localparam longint RESTART_BOUND_BURST = 20000;
localparam longint RESTART_BOUND_ALONE = 5000;

// Samples of a restarted channel before its GAIN is read. No gain step can land this early,
// because the first power block is 64 symbols long.
localparam int FIRST_GAIN_SAMPLES = 8;
localparam int FIRST_GAIN_WAIT = 400;

int fresh_file = 0;

// Windows that dv/top/check_fresh.py runs through a new channel model
function automatic void note_fresh(input int channel, input longint hold, input longint resume,
                                   input logic [31:0] mode, input logic [31:0] gain,
                                   input string others = "-");
  if (fresh_file == 0) fresh_file = $fopen({run_dir, "/fresh.txt"}, "w");
  if (fresh_file == 0) $fatal(1, "cannot write fresh.txt into %s", run_dir);
  $fdisplay(fresh_file, "%0d %0d %0d %08x %08x %08x %08x %s", channel, hold, resume, mode,
            PHASE_LOOP_RESET, TIMING_LOOP_RESET, gain, others);
  $fflush(fresh_file);
endfunction

// Gain A of the first pass from a 16-bit initial gain, as the gain control chapter defines it
function automatic int first_pass_gain(input int gain_initial);
  int top;
  int mantissa;
  int level;
  int fraction;
  int octave;
  int linear;
  if (gain_initial == 0) begin
    level = -512;
  end else begin
    top = 15;
    while (((gain_initial >> top) & 1) == 0) top--;
    mantissa = ((gain_initial << (15 - top)) >> 8) % 128;
    level = 128 * (top - 12) + int'($floor(128.0 * $ln(1.0 + mantissa / 128.0) / $ln(2.0) + 0.5));
    if (level > 511) level = 511;
    if (level < -512) level = -512;
  end
  fraction = level & 127;
  octave   = level >>> 7;
  linear   = int'($floor(32768.0 * $pow(2.0, fraction / 128.0) + 0.5));
  return linear >> (3 - octave);
endfunction

// Read GAIN and compare it with the gain of an initial gain
task automatic expect_gain(input int channel, input int gain_initial, input string when);
  logic [31:0] value;
  int expected;
  read_register(channel_address(channel, GAIN_OFFSET), value);
  expected = gain_initial < 0 ? 0 : first_pass_gain(gain_initial);
  $display("restart: channel %0d GAIN %0d %s, expected %0d", channel, value, when, expected);
  if (value !== 32'(expected))
    fail($sformatf("channel %0d: GAIN reads %0d %s, expected %0d", channel, value, when, expected));
endtask

// Hold back several carriers until none of their samples is on the way
task automatic pause_channels(input int channels[$]);
  bit on_the_way;
  foreach (channels[i]) u_channelizer.schedule.paused[channels[i]] = 1;
  do begin
    on_the_way = 0;
    foreach (channels[i]) on_the_way |= chz_dmd_tvalid && chz_dmd_tdest == 6'(channels[i]);
    if (on_the_way) @(posedge clk);
  end while (on_the_way);
  wait_cycles(16);
endtask

// Forget the frame state of a channel whose restart was written
function automatic void forget_frames(input int channel);
  collecting[channel] = 0;
  since_frame_start[channel] = -1;
  previous_start_locked[channel] = 0;
  phase_lock_seen[channel] = 0;
  frame_lock_seen[channel] = 0;
endfunction

// Let a cleared channel's samples in again and count afresh from here
task automatic resume_channel(input int channel, output longint resume);
  logic [31:0] value;
  read_register(channel_address(channel, SYMBOL_COUNT_OFFSET), value);
  symbol_base[channel] = longint'(value);
  input_base[channel] = u_channelizer.accepted[channel];
  beats_base[channel] = beats[channel];
  resume = cycle;
  u_channelizer.schedule.paused[channel] = 0;
endtask

// Poll CTRL of every channel until RESTART and DRAIN read 0, within a bound from the start cycle,
// and expect GAIN cleared. With resume_each set, each channel's samples resume once it reads clear.
task automatic wait_restarts(input int channels[$], input longint start, input longint bound,
                             input bit resume_each, output longint resumes[$]);
  logic [31:0] value;
  longint cleared[$];
  int left;
  longint longest;
  cleared = {};
  resumes = {};
  foreach (channels[i]) begin
    cleared.push_back(-1);
    resumes.push_back(-1);
  end
  left = channels.size();
  longest = 0;
  while (left > 0 && cycle - start <= bound) begin
    foreach (channels[i]) begin
      if (cleared[i] >= 0) continue;
      read_register(channel_address(channels[i], CTRL_OFFSET), value);
      if ((value & (CTRL_RESTART | CTRL_DRAIN)) == 0) begin
        cleared[i] = cycle;
        left--;
        if (cycle - start > longest) longest = cycle - start;
        expect_gain(channels[i], -1, "after the clear");
        if (resume_each) resume_channel(channels[i], resumes[i]);
      end
    end
  end
  foreach (channels[i]) begin
    if (cleared[i] < 0)
      fail($sformatf(
           "channel %0d: RESTART or DRAIN still reads 1 %0d cycles after the write",
           channels[i],
           cycle - start
           ));
    else
      $display(
          "restart: channel %0d reads clear %0d cycles after the first write",
          channels[i],
          cleared[i] - start
      );
  end
  $display("restart: %0d of %0d channels clear, the last after %0d cycles (bound %0d)",
           channels.size() - left, channels.size(), longest, bound);
endtask

// Restart a set of channels by one burst of CTRL writes
task automatic restart_burst(input int channels[$], input longint bound, input bit resume_each,
                             output longint hold, output longint resumes[$]);
  longint start;
  pause_channels(channels);
  hold  = cycle;
  start = cycle;
  foreach (channels[i]) begin
    write_register(channel_address(channels[i], CTRL_OFFSET), CTRL_ENABLE | CTRL_RESTART);
    forget_frames(channels[i]);
  end
  $display("restart: %0d restart writes from cycle %0d to %0d", channels.size(), start, cycle);
  wait_restarts(channels, start, bound, resume_each, resumes);
endtask

// Several channels restarted in one burst while the source keeps the input saturated
task automatic scenario_restart_load();
  tb_carrier carrier;
  int restarted[$];
  bit is_restarted[NUM_CHANNELS];
  int count;
  real restart_rate;
  real rate;
  longint hold;
  longint resumes[$];
  logic [31:0] gain;
  real measured;

  // The other channels alone ask for 400 Msample/s, so the input stays full while the
  // restarted channels are held back
  count = plusarg_int("restarts", 16);
  if (count < 1 || count > 16) $fatal(1, "restarts=%0d, 1 to 16 allowed", count);
  restart_rate = plusarg_real("restart_rate", 10.0);
  gain = GAIN_BLOCK_64 | 32'(initial_gain);
  foreach (is_restarted[c]) is_restarted[c] = 0;
  for (int k = 0; k < count; k++) begin
    restarted.push_back(4 * k + (k + 1) % 4);
    is_restarted[4*k+(k+1)%4] = 1;
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (is_restarted[c]) rate = restart_rate;
    else if (c == 0) rate = 100.0;
    else rate = fill_rate(100.0, NUM_CHANNELS - 1 - count);
    carrier = make_carrier(c, rate, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
    if (!is_restarted[c])
      note_fresh(c, cycle, cycle, mode_word(c % 4 + 1, (c % 4) >= 2 ? 1 : 0), gain);
  end
  $display("restart load: %0d channels at %0.1f Msample/s restarted among %0d asking for 400",
           count, restart_rate, NUM_CHANNELS - count);
  run_source(plusarg_int("before", 60000));

  // Restart in one burst and measure the input rate meanwhile
  u_channelizer.window_open = 1;
  restart_burst(restarted, RESTART_BOUND_BURST, 1, hold, resumes);
  foreach (restarted[i]) begin
    note_fresh(restarted[i], hold, resumes[i], mode_word(
               restarted[i] % 4 + 1, (restarted[i] % 4) >= 2 ? 1 : 0), gain, "1000");
  end
  wait_cycles(2000);
  u_channelizer.window_open = 0;
  measured = u_channelizer.accepted_rate();
  $display(
      "restart load: %0.4f samples a cycle over %0d cycles of the restarts, %0d input stall cycles",
      measured, u_channelizer.window_cycles, u_channelizer.window_stalls);
  // Allow for one lost issue slot per restart beside the full input rate
  if (measured < 0.97)
    fail($sformatf("input took %0.4f samples a cycle during the restarts, 0.97 needed", measured));

  wait_cycles(run_cycles);
  check_counts();
  $fclose(fresh_file);
endtask

// Disable two channels while the others run, then enable one as it was and one reconfigured
task automatic scenario_restart_drain();
  tb_carrier carrier;
  int drained[$];
  longint start;
  longint resumes[$];
  longint holds[2];
  longint resume;
  logic [31:0] value;
  logic [31:0] gain;
  logic [31:0] new_mode;
  logic [31:0] new_gain;
  int channel;

  // Eight channels fill the input
  gain = GAIN_BLOCK_64 | 32'(initial_gain);
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(c, 50.0, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
    if (c != 3 && c != 6)
      note_fresh(c, cycle, cycle, mode_word(c % 4 + 1, (c % 4) >= 2 ? 1 : 0), gain);
  end
  run_source(plusarg_int("before", 40000));

  // Disable both, the second while the first drains
  drained = '{3, 6};
  start   = cycle;
  foreach (drained[i]) begin
    pause_channel(drained[i]);
    holds[i] = cycle;
    write_register(channel_address(drained[i], CTRL_OFFSET), 32'h0);
    enabled[drained[i]] = 0;
    drain_left[drained[i]] = DRAIN_ALLOWANCE;
    count_checked[drained[i]] = 0;
    forget_frames(drained[i]);
  end
  wait_restarts(drained, start, RESTART_BOUND_BURST, 0, resumes);

  // Expect the cleared status mirror before any new sample
  foreach (drained[i]) begin
    read_register(channel_address(drained[i], STATUS_OFFSET), value);
    if ((value & 32'h7FFF) != 0)
      fail($sformatf("channel %0d: STATUS reads %08x after the clear", drained[i], value));
  end
  wait_cycles(plusarg_int("gap", 3000));

  // Enable channel 3 as it was, and drain its empty hold buffer before any sample, so that drain
  // passes come first after the clear
  channel = 3;
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE);
  enabled[channel] = 1;
  count_checked[channel] = 1;
  start = cycle;
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_DRAIN);
  wait_restarts('{channel}, start, RESTART_BOUND_BURST, 0, resumes);
  resume_channel(channel, resume);
  note_fresh(channel, holds[0], resume, mode_word(channel % 4 + 1, 1), gain, "1000");

  // Commit channel 6 with a new constellation and initial gain while disabled, then enable it
  channel  = 6;
  new_mode = mode_word(CONST_QPSK + 1, 0);
  new_gain = GAIN_BLOCK_64 | 32'(initial_gain * 3 / 2);
  read_register(channel_address(channel, SYMBOL_COUNT_OFFSET), value);
  symbol_base[channel] = longint'(value);
  start_channel_gain(channel, new_mode, new_gain);
  note_fresh(channel, holds[1], cycle, new_mode, new_gain, $sformatf("%04x,1000", initial_gain));

  // Read the gain of the first passes of both
  foreach (drained[i]) wait_samples(drained[i], input_base[drained[i]] + FIRST_GAIN_SAMPLES);
  wait_cycles(FIRST_GAIN_WAIT);
  expect_gain(3, initial_gain, "after the first passes");
  expect_gain(6, initial_gain * 3 / 2, "after the first passes");

  wait_cycles(run_cycles);
  check_counts();
  $fclose(fresh_file);
endtask

// Restarts with nothing else running
task automatic scenario_restart_quiet();
  tb_carrier carrier;
  int alone[$];
  int burst[$];
  longint hold;
  longint resumes[$];
  logic [31:0] gain;
  int quiet;

  // Three carriers and one enabled channel without samples
  gain = GAIN_BLOCK_64 | 32'(initial_gain);
  carrier = make_carrier(12, 100.0, CONST_8PSK);
  start_channel(12, CONST_8PSK + 1, 0);
  carrier = make_carrier(13, 50.0, CONST_16QAM);
  start_channel(13, CONST_16QAM + 1, 1);
  carrier = make_carrier(14, 50.0, CONST_QPSK);
  start_channel(14, CONST_QPSK + 1, 0);
  start_channel(40, CONST_QPSK + 1, 0);
  run_source(plusarg_int("before", 30000));

  // Let the pipeline empty, then restart one channel alone
  quiet = plusarg_int("quiet", 2000);
  pause_channels('{12, 13, 14});
  wait_cycles(quiet);
  alone = '{12};
  restart_burst(alone, RESTART_BOUND_ALONE, 1, hold, resumes);
  note_fresh(12, hold, resumes[0], mode_word(CONST_8PSK + 1, 0), gain, "1000");

  // Restart the other three together once the pipeline is empty again
  pause_channels('{12});
  wait_cycles(quiet);
  burst = '{13, 14, 40};
  restart_burst(burst, RESTART_BOUND_ALONE, 1, hold, resumes);
  u_channelizer.schedule.paused[12] = 0;
  note_fresh(13, hold, resumes[0], mode_word(CONST_16QAM + 1, 1), gain, "1000");
  note_fresh(14, hold, resumes[1], mode_word(CONST_QPSK + 1, 0), gain, "1000");

  wait_cycles(run_cycles);
  check_counts();
  $fclose(fresh_file);
endtask

// First pass after a restart with the initial gain committed at the clear, committed before, only
// written to the shadow, or unchanged
task automatic scenario_restart_first_pass();
  tb_carrier carrier;
  int channels[$];
  int first_gain;
  int second_gain;
  int shadow_gain;
  int start_gain[4];
  int expected_gain[4];
  string others[4];
  logic [31:0] value;
  longint deadline;
  longint hold;
  longint resumes[$];

  // Four channels under test and eight more filling the input
  first_gain = initial_gain;
  second_gain = initial_gain * 2;
  shadow_gain = initial_gain / 2;
  channels = '{20, 21, 22, 23};
  start_gain = '{first_gain, first_gain, first_gain, initial_gain * 8 / 5};
  for (int i = 0; i < 4; i++) begin
    carrier = make_carrier(channels[i], 50.0, CONST_QPSK);
    start_channel_gain(channels[i], mode_word(CONST_QPSK + 1, 0),
                       GAIN_BLOCK_64 | 32'(start_gain[i]));
  end
  for (int c = 24; c < 32; c++) begin
    carrier = make_carrier(c, 25.0, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
    note_fresh(c, cycle, cycle, mode_word(c % 4 + 1, (c % 4) >= 2 ? 1 : 0),
               GAIN_BLOCK_64 | 32'(initial_gain));
  end
  run_source(plusarg_int("before", 40000));

  // Commit the new gain on channel 21 and wait for a sample to apply it
  write_register(channel_address(21, CFG_GAIN_OFFSET), GAIN_BLOCK_64 | 32'(second_gain));
  write_register(channel_address(21, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  deadline = cycle + 60000;
  do begin
    wait_cycles(256);
    read_register(channel_address(21, CTRL_OFFSET), value);
  end while ((value & CTRL_COMMIT) != 0 && cycle < deadline);
  if ((value & CTRL_COMMIT) != 0) fail("channel 21: COMMIT still reads 1 after 60000 cycles");
  $display("restart first pass: channel 21 applied its commit by cycle %0d", cycle);
  wait_cycles(4000);

  // Hold all four back, commit on 20 and write only the shadow of 22
  pause_channels(channels);
  write_register(channel_address(20, CFG_GAIN_OFFSET), GAIN_BLOCK_64 | 32'(second_gain));
  write_register(channel_address(20, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  write_register(channel_address(22, CFG_GAIN_OFFSET), GAIN_BLOCK_64 | 32'(shadow_gain));
  read_register(channel_address(20, CTRL_OFFSET), value);
  if ((value & CTRL_COMMIT) == 0)
    fail($sformatf("channel 20: CTRL reads %08x, the commit was taken without samples", value));

  // Restart the four in one burst and check the cleared mirror and the commit
  restart_burst(channels, RESTART_BOUND_BURST, 0, hold, resumes);
  read_register(channel_address(20, CTRL_OFFSET), value);
  if ((value & CTRL_COMMIT) != 0)
    fail($sformatf("channel 20: CTRL reads %08x after the restart, the commit is not copied", value
         ));

  // Resume each and read the gain of its first passes
  expected_gain = '{second_gain, second_gain, first_gain, start_gain[3]};
  others[0] = $sformatf("%04x,1000", first_gain);
  others[1] = $sformatf("%04x,1000", first_gain);
  others[2] = $sformatf("%04x,1000", shadow_gain);
  others[3] = $sformatf("%04x,1000", first_gain);
  foreach (channels[i]) begin
    resume_channel(channels[i], resumes[i]);
    note_fresh(channels[i], hold, resumes[i], mode_word(CONST_QPSK + 1, 0),
               GAIN_BLOCK_64 | 32'(expected_gain[i]), others[i]);
  end
  foreach (channels[i]) begin
    wait_samples(channels[i], input_base[channels[i]] + FIRST_GAIN_SAMPLES);
  end
  wait_cycles(FIRST_GAIN_WAIT);
  foreach (channels[i]) expect_gain(channels[i], expected_gain[i], "after the first passes");

  wait_cycles(run_cycles);
  check_counts();
  $fclose(fresh_file);
endtask

// First pass after a reset in mid-traffic, with a new initial gain per channel
task automatic scenario_reset_first_pass();
  tb_carrier carrier;
  int channels[$];
  int gains[4];
  longint hold;
  longint resume;
  string others;

  channels = '{0, 1, 2, 3};
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(c, 50.0, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  run_source(plusarg_int("before", 40000));

  // Reset with samples and beats moving, then hold the four channels back
  discards_expected = 1;
  apply_reset(plusarg_int("reset_length", 13));
  pause_channels(channels);
  hold = cycle;
  foreach (channels[i]) expect_gain(channels[i], -1, "after the reset");

  // Start each with its own initial gain, zero among them
  gains = '{0, initial_gain / 3, initial_gain * 8 / 5, initial_gain * 3};
  foreach (channels[i]) begin
    start_channel_gain(channels[i], mode_word(channels[i] % 4 + 1, (channels[i] % 4) >= 2 ? 1 : 0),
                       GAIN_BLOCK_64 | 32'(gains[i]));
    resume = cycle;
    others = gains[i] == initial_gain ? "1000" : $sformatf("%04x,1000", initial_gain);
    note_fresh(channels[i], hold, resume, mode_word(
               channels[i] % 4 + 1, (channels[i] % 4) >= 2 ? 1 : 0), GAIN_BLOCK_64 | 32'(gains[i]),
               others);
  end
  for (int c = 4; c < 8; c++) start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);

  // Read the gain of the first passes
  foreach (channels[i]) begin
    wait_samples(channels[i], input_base[channels[i]] + FIRST_GAIN_SAMPLES);
  end
  wait_cycles(FIRST_GAIN_WAIT);
  foreach (channels[i]) expect_gain(channels[i], gains[i], "after the first passes");

  wait_cycles(run_cycles);
  check_counts();
  $fclose(fresh_file);
endtask
