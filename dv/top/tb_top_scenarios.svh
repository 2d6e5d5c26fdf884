// Top-level scenarios

bit background_stop = 0;
int background_actions = 0;

// Set to give the reconfigured channels random corrector fields, with the corrector on at a restart
bit background_iq = 0;

function automatic int plusarg_int(input string name, input int default_value);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

function automatic real plusarg_real(input string name, input real default_value);
  real value;
  if ($value$plusargs({name, "=%f"}, value)) return value;
  return default_value;
endfunction

// Start the source once the channels are set up
task automatic run_source(input longint cycles);
  u_channelizer.running = 1;
  wait_cycles(cycles);
endtask

// Symbol index of a frame position in a carrier's stream
function automatic longint symbol_at(input tb_carrier carrier, input int frame, input int position);
  return longint'(frame) * FRAME_LENGTH - longint'(carrier.frame_offset) + longint'(position);
endfunction

// Expect the frame-lock event to raise the interrupt, and its clear to drop it
task automatic check_interrupt(input int channel);
  logic [31:0] value;
  read_register(channel_address(channel, EVENT_OFFSET), value);
  if (value[0] !== 1'b1)
    fail($sformatf("channel %0d: EVENT %08x has no frame-lock event", channel, value));
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h1) fail($sformatf("IRQ_STATUS reads %08x with a masked-in event", value));
  read_register(channel < 32 ? IRQ_CHANNEL_LO_ADDRESS : IRQ_CHANNEL_HI_ADDRESS, value);
  if (value !== 32'h1 << (channel % 32))
    fail($sformatf("IRQ_CHANNEL reads %08x, only channel %0d has an event", value, channel));
  if (dmd_host_irq !== 1'b1) fail("interrupt is low with a masked-in event and IRQ_ENABLE set");
  write_register(channel_address(channel, EVENT_OFFSET), 32'h7F);
  wait_cycles(4);
  if (dmd_host_irq !== 1'b0) fail("interrupt is still high after every event was cleared");
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h0)
    fail($sformatf("IRQ_STATUS reads %08x after every event was cleared", value));
endtask

// One constellation alone with impairments
task automatic scenario_single();
  tb_carrier carrier;
  int channel;
  int mode;
  channel = plusarg_int("channel", 3);
  carrier = make_carrier(channel, 100.0, constellation);
  carrier.freq_offset = plusarg_real("freq", 0.01);
  carrier.phase_noise_variance = plusarg_real("phase_noise", 1.0e-6);
  carrier.clock_offset_ppm = plusarg_real("ppm", 100.0);
  carrier.initial_phase = plusarg_real("phase", carrier.initial_phase * 180.0 / PI) * PI / 180.0;
  mode = plusarg_int("mode", constellation + 1);
  write_register(channel_address(channel, EVENT_MASK_OFFSET), 32'h1);
  write_register(IRQ_ENABLE_ADDRESS, 32'h1);
  start_channel(channel, mode, hierarchical);
  skip_frames[channel] = ACQUISITION_FRAMES;
  run_source(run_cycles);
  check_counts();
  check_channel_status(channel, constellation);
  check_interrupt(channel);
  expect_decisions(channel, plusarg_int("frames", 2), ser_limit, 0, 0);
  if (phase_lock_drops[channel] > 0)
    fail($sformatf("channel %0d lost phase lock %0d times", channel, phase_lock_drops[channel]));
endtask

// Eight channels of every constellation, blind channels with changes
task automatic scenario_mix();
  tb_carrier carrier;
  real rates[8] = '{45.0, 45.0, 45.0, 45.0, 100.0, 40.0, 40.0, 40.0};
  carrier = make_carrier(0, rates[0], CONST_QPSK);
  start_channel(0, CONST_QPSK + 1, 0);
  carrier = make_carrier(1, rates[1], CONST_8PSK);
  start_channel(1, CONST_8PSK + 1, 0);
  carrier = make_carrier(2, rates[2], CONST_16QAM);
  start_channel(2, CONST_16QAM + 1, 1);
  carrier = make_carrier(3, rates[3], CONST_64QAM);
  carrier.esn0_db = esn0_db + 6.0;
  start_channel(3, CONST_64QAM + 1, 1);

  // Blind channels change constellation at frame boundaries, QPSK to 64-QAM first
  carrier = make_carrier(4, rates[4], CONST_QPSK);
  carrier.constellation_sequence.push_back(CONST_QPSK);
  carrier.constellation_sequence.push_back(CONST_64QAM);
  carrier.constellation_sequence.push_back(CONST_16QAM);
  carrier.constellation_sequence.push_back(CONST_8PSK);
  carrier.esn0_db = esn0_db + 6.0;
  start_channel(4, MODE_BLIND, 1);
  carrier = make_carrier(5, rates[5], CONST_QPSK);
  carrier.random_constellations = 4'b0111;
  start_channel(5, MODE_BLIND, 1);
  carrier = make_carrier(6, rates[6], CONST_QPSK);
  start_channel(6, CONST_QPSK + 1, 0);
  carrier = make_carrier(7, rates[7], CONST_8PSK);
  start_channel(7, CONST_8PSK + 1, 0);
  for (int c = 0; c < 8; c++) skip_frames[c] = ACQUISITION_FRAMES;

  run_source(run_cycles);
  check_counts();
  for (int c = 0; c < 8; c++) begin
    if (c != 4 && c != 5)
      check_channel_status(c, u_channelizer.carriers[c].constellation_sequence[0]);
    expect_decisions(c, 1, ser_limit, 0, c == 4 || c == 5 ? 1 : 0);
    if (slip_reports[c] != 0)
      fail($sformatf("channel %0d: %0d slips reported, none forced", c, slip_reports[c]));
  end
endtask

// A quarter-turn slip in mid payload between two pilot blocks
task automatic scenario_slip();
  tb_carrier carrier;
  int channel;
  int channels;
  int eighths;
  int expected;
  longint slip_symbol;
  logic [31:0] lock_count;

  // Channel k slips by k + 1 times the set step, in eighths of a turn
  channels = plusarg_int("slip_channels", 1);
  eighths  = plusarg_int("slip_eighths", 2);
  for (int k = 0; k < channels; k++) begin
    channel = 6 + k;
    carrier = make_carrier(channel, plusarg_real("rate", 100.0), constellation);
    carrier.slip_angle = real'(eighths * (k + 1) % 8) * PI / 4.0;
    slip_symbol = symbol_at(carrier, plusarg_int("slip_frame", 5), 700);
    carrier.slip_symbols.push_back(slip_symbol);
    start_channel(channel, constellation + 1, 0);
    skip_frames[channel] = ACQUISITION_FRAMES;
    $display("slip: %0d eighths of a turn forced on channel %0d at transmitted symbol %0d",
             eighths * (k + 1) % 8, channel, slip_symbol);
  end
  run_source(run_cycles);
  check_counts();

  // The slipped frame matches nothing, every other frame must be clean
  for (int k = 0; k < channels; k++) begin
    channel  = 6 + k;
    expected = (eighths * (k + 1) % 8) / (constellation == CONST_8PSK ? 1 : 2);
    expect_decisions(channel, 2, ser_limit, 1, 0);
    if (slip_reports[channel] != 1 || slip_steps[channel] != expected) begin
      fail($sformatf(
           "channel %0d: %0d slip reports of %0d report units for one forced slip of %0d",
           channel,
           slip_reports[channel],
           slip_steps[channel],
           expected
           ));
    end
    read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
    $display("slip: LOCK_COUNT of channel %0d reads %08x", channel, lock_count);
    if (lock_count[15:0] !== 16'd1)
      fail($sformatf(
           "channel %0d: LOCK_COUNT counts %0d slips for one forced", channel, lock_count[15:0]));
    check_no_correction(channel);
  end
endtask

// Fill rates of n slow carriers
function automatic real fill_rate(input real used, input int count);
  return (400.0 - used) / real'(count);
endfunction

// Every channel, a mix of rates summing to 400 Msample/s
task automatic scenario_throughput();
  tb_carrier carrier;
  real rates[16] = '{
      100.0,
      50.0,
      40.0,
      30.0,
      20.0,
      20.0,
      16.0,
      12.0,
      10.0,
      10.0,
      8.0,
      8.0,
      6.0,
      6.0,
      5.0,
      5.0
  };
  real used;
  real rate;
  real measured;
  used = 0.0;
  foreach (rates[i]) used += rates[i];
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    rate = c < 16 ? rates[c] : fill_rate(used, NUM_CHANNELS - 16);
    carrier = make_carrier(c, rate, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  u_channelizer.running = 1;
  wait_cycles(2000);
  u_channelizer.window_open = 1;
  wait_cycles(run_cycles);
  u_channelizer.window_open = 0;
  measured = u_channelizer.accepted_rate();
  $display(
      "throughput: %0.4f samples a cycle (%0.1f Msample/s) over %0d cycles, %0d input stall cycles, %0d idle source slots, largest source backlog %0d",
      measured, measured * 400.0, u_channelizer.window_cycles, u_channelizer.window_stalls,
      u_channelizer.schedule.idle_slots, u_channelizer.schedule.max_backlog);
  if (u_channelizer.window_stalls != 0)
    fail($sformatf("input stalled %0d cycles on a conforming schedule", u_channelizer.window_stalls
         ));
  if (measured < 0.999)
    fail($sformatf(
         "accepted rate %0.4f samples a cycle is under the 400 Msample/s of the schedule", measured
         ));
  check_counts();
endtask

// One carrier at 100 Msample/s beside 63 slow ones
task automatic scenario_fast();
  tb_carrier carrier;
  carrier = make_carrier(0, 100.0, CONST_16QAM);
  start_channel(0, CONST_16QAM + 1, 1);
  skip_frames[0] = ACQUISITION_FRAMES;
  for (int c = 1; c < NUM_CHANNELS; c++) begin
    carrier =
        make_carrier(c, fill_rate(100.0, NUM_CHANNELS - 1), c % 2 == 0 ? CONST_QPSK : CONST_8PSK);
    start_channel(c, c % 2 == 0 ? CONST_QPSK + 1 : CONST_8PSK + 1, 0);
  end
  run_source(run_cycles);
  if (u_channelizer.stall_cycles != 0)
    fail($sformatf("input stalled %0d cycles on a conforming schedule", u_channelizer.stall_cycles
         ));
  check_counts();
  check_channel_status(0, CONST_16QAM);
  expect_decisions(0, plusarg_int("frames", 2), ser_limit, 0, 0);
endtask

// Sink ready levels in per mille of a backpressure sweep
localparam int READY_STEPS[4] = '{900, 650, 400, 250};

// Random backpressure on both streams and random host delays
task automatic scenario_backpressure();
  tb_carrier carrier;
  u_decoder.configure(seed, plusarg_int("ready", 400));
  u_host.configure(seed, 4);
  u_channelizer.gap_rng = new(seed * 13 + 1);
  u_channelizer.valid_per_mille = plusarg_int("valid", 800);
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(8 * c + 1, 40.0, c % 4);
    start_channel(8 * c + 1, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end

  // Add a slow carrier on channel 2 when asked
  if (plusarg_real("extra_rate", 0.0) > 0.0) begin
    carrier = make_carrier(2, plusarg_real("extra_rate", 0.0), CONST_QPSK);
    start_channel(2, CONST_QPSK + 1, 0);
  end

  // Step the sink through lighter and heavier backpressure in equal parts of the run when asked
  if (plusarg_int("ready_sweep", 0) != 0) begin
    foreach (READY_STEPS[k]) begin
      u_decoder.ready_per_mille = READY_STEPS[k];
      run_source(run_cycles / $size(READY_STEPS));
    end
  end else begin
    run_source(run_cycles);
  end
  $display("backpressure: %0d input stall cycles, %0d output stall cycles",
           u_channelizer.stall_cycles, u_decoder.stall_cycles);
  if (u_decoder.stall_cycles == 0) fail("the sink never held the output back");
  if (plusarg_int("expect_input_stall", 1) != 0 && u_channelizer.stall_cycles == 0)
    fail("the output backpressure never reached the input");
  check_counts();
endtask

// Non-conforming bursts on one carrier
task automatic scenario_burst();
  tb_carrier carrier;
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(c, 40.0, c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  u_channelizer.schedule.set_burst(0, plusarg_int("burst", 16));
  run_source(run_cycles);
  $display("burst: %0d input stall cycles", u_channelizer.stall_cycles);

  // Bursts longer than the ingress queue must hold the input back, not lose samples
  if (plusarg_int("burst", 16) > 8 && u_channelizer.stall_cycles == 0)
    fail("bursts longer than the queue never dropped TREADY");
  check_counts();
endtask

// Channels of the idle scenario, one a constellation
localparam int IDLE_CHANNELS = 4;

// Read INPUT_COUNT and every channel's SYMBOL_COUNT while the source is held
task automatic read_idle_counts(output logic [31:0] input_count,
                                output logic [31:0] symbols[IDLE_CHANNELS]);
  read_register(INPUT_COUNT_ADDRESS, input_count);
  for (int c = 0; c < IDLE_CHANNELS; c++)
    read_register(channel_address(c, SYMBOL_COUNT_OFFSET), symbols[c]);
endtask

// The source holds every sample back for thousands of cycles in mid payload while it runs, and
// the channels must pick up where they stopped
task automatic scenario_idle();
  tb_carrier carrier;
  int constellations[IDLE_CHANNELS] = '{CONST_QPSK, CONST_8PSK, CONST_16QAM, CONST_64QAM};
  longint idle_cycles;
  longint taken;
  longint idle_start;
  longint idle_length;
  longint hold_frames[IDLE_CHANNELS];
  longint symbol;
  bit found;
  logic [31:0] input_first;
  logic [31:0] input_last;
  logic [31:0] symbols_first[IDLE_CHANNELS];
  logic [31:0] symbols_last[IDLE_CHANNELS];
  logic [31:0] lock_count;
  idle_cycles = longint'(plusarg_int("idle_cycles", 3 * COVER_WINDOW));
  for (int c = 0; c < IDLE_CHANNELS; c++) begin
    carrier = make_carrier(c, 100.0, constellations[c]);
    if (constellations[c] == CONST_64QAM) carrier.esn0_db = esn0_db + 6.0;
    start_channel(c, constellations[c] + 1, constellations[c] >= CONST_16QAM ? 1 : 0);
    skip_frames[c]  = ACQUISITION_FRAMES;
    frame_report[c] = 1;
  end
  run_source(0);

  // Hold the source in mid payload of channel 0 and wait for the offered sample to be taken
  wait_samples(0, sample_at(u_channelizer.carriers[0], plusarg_int("idle_frame", 4), 700));
  u_channelizer.held = 1;
  @(posedge clk);
  while (chz_dmd_tvalid) @(posedge clk);
  idle_start = cycle;
  taken = u_channelizer.accepted_total;
  for (int c = 0; c < IDLE_CHANNELS; c++) begin
    carrier = u_channelizer.carriers[c];
    symbol = u_channelizer.accepted[c] / 2;
    hold_frames[c] = carrier.frame_number(symbol);
    $display("idle: channel %0d held after %0d samples, near frame %0d position %0d", c,
             u_channelizer.accepted[c], hold_frames[c], carrier.frame_position(symbol));
  end

  // Read the counters once the pipeline and the egress are empty, and again before the release
  wait_cycles(4 * jd_pkg::PASS_LATENCY + 4 * jd_pkg::EGRESS_DEPTH);
  read_idle_counts(input_first, symbols_first);
  while (cycle < idle_start + idle_cycles) @(posedge clk);
  read_idle_counts(input_last, symbols_last);
  idle_length = cycle - idle_start;
  u_channelizer.held = 0;
  $display("idle: source held for %0d cycles, INPUT_COUNT %0d, %0d samples taken", idle_length,
           input_last, taken - total_at_reset());
  if (idle_length < 2 * COVER_WINDOW)
    fail($sformatf("source held for %0d cycles, under two windows of %0d", idle_length, COVER_WINDOW
         ));
  if (u_channelizer.accepted_total != taken)
    fail($sformatf(
         "%0d samples taken while the source held them back", u_channelizer.accepted_total - taken
         ));
  if (longint'(input_first) != taken - total_at_reset() || input_last !== input_first)
    fail($sformatf(
         "INPUT_COUNT reads %0d and %0d in the idle window, %0d samples were taken",
         input_first,
         input_last,
         taken - total_at_reset()
         ));
  for (int c = 0; c < IDLE_CHANNELS; c++) begin
    $display("idle: channel %0d SYMBOL_COUNT %0d and %0d in the idle window", c, symbols_first[c],
             symbols_last[c]);
    if (symbols_last[c] !== symbols_first[c])
      fail($sformatf(
           "channel %0d: SYMBOL_COUNT moves from %0d to %0d without a sample",
           c,
           symbols_first[c],
           symbols_last[c]
           ));
  end

  // Run on, then check that every channel kept its frames across the idle window
  while (cycle < run_cycles) @(posedge clk);
  check_counts();
  for (int c = 0; c < IDLE_CHANNELS; c++) begin
    check_channel_status(c, constellations[c]);
    expect_decisions(c, plusarg_int("frames", 4), ser_limit, 0, 0);
    found = 0;
    for (int i = 0; i < matched_frames[c].size(); i++) begin
      if (matched_frames[c][i] != hold_frames[c]) continue;
      found = 1;
      $display("idle: channel %0d transmitted frame %0d across the idle window, %0d label errors",
               c, hold_frames[c], matched_errors[c][i]);
      if (real'(matched_errors[c][i]) > ser_limit * real'(PAYLOAD_LENGTH))
        fail($sformatf(
             "channel %0d transmitted frame %0d: %0d payload label errors across the idle window",
             c,
             hold_frames[c],
             matched_errors[c][i]
             ));
    end
    if (!found)
      fail(
          $sformatf(
          "channel %0d: transmitted frame %0d, held in mid frame, is not checked", c, hold_frames[c]
          ));
    if (frame_lock_drops[c] != 0 || phase_lock_drops[c] != 0 || slip_reports[c] != 0)
      fail($sformatf(
           "channel %0d: %0d frame lock losses, %0d phase lock losses and %0d slips",
           c,
           frame_lock_drops[c],
           phase_lock_drops[c],
           slip_reports[c]
           ));
    read_register(channel_address(c, LOCK_COUNT_OFFSET), lock_count);
    if (lock_count !== 32'h0)
      fail($sformatf("channel %0d: LOCK_COUNT reads %08x, no slip or loss expected", c, lock_count
           ));
  end
endtask

// Reset in mid-traffic, then an access on every port in the first cycle after it
task automatic scenario_reset();
  tb_carrier carrier;
  logic [31:0] identity;
  logic [31:0] readback;
  logic [1:0] write_response;
  logic [1:0] read_response;
  logic [31:0] written;
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(4 * c, 40.0, c % 4);
    start_channel(4 * c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  run_source(run_cycles / 2);

  // Reset while samples and beats are moving
  discards_expected = 1;
  u_host.configure(seed, 0);
  apply_reset(plusarg_int("reset_length", 13));
  written = mode_word(CONST_16QAM + 1, 1);
  fork
    u_host.write(channel_address(0, CFG_MODE_OFFSET), written, write_response);
    u_host.read(ID_ADDRESS, identity, read_response);
  join
  $display("reset: first write answered %0d, first read gave %08x answered %0d", write_response,
           identity, read_response);
  if (write_response !== 2'b00)
    fail($sformatf("first write after reset answered %0d", write_response));
  if (read_response !== 2'b00 || identity !== ID_VALUE)
    fail($sformatf("first read after reset gave %08x answered %0d", identity, read_response));
  read_register(channel_address(0, CFG_MODE_OFFSET), readback);
  if (readback !== written)
    fail($sformatf("CFG_MODE of channel 0 reads %08x after writing %08x", readback, written));

  // Bring the channels back and run on
  for (int c = 0; c < 8; c++) begin
    start_channel(4 * c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  wait_cycles(run_cycles / 2);
  check_counts();
endtask

// Reconfigure other channels at random until told to stop
task automatic reconfigure_others(input int keep);
  tb_rng rng;
  int channel;
  int action;
  logic [31:0] mode;
  rng = new(seed + 777);
  while (!background_stop) begin
    channel = rng.below(NUM_CHANNELS);
    action  = rng.below(5);
    if (channel != keep) begin
      background_actions++;
      case (action)
        0: begin
          write_register(channel_address(channel, CFG_PHASE_LOOP_OFFSET), {
                         16'h0, 8'(32 + 12 + rng.below(4)), 8'(32 + 5 + rng.below(3))});
          write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
        end
        1: begin
          mode = mode_word(rng.below(5), rng.below(2));
          if (background_iq) mode |= iq_mode_bits(rng.below(2), rng.below(2), rng.below(4));
          write_register(channel_address(channel, CFG_MODE_OFFSET), mode);
          write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
        end
        2: restart_channel(channel);
        3: begin
          stop_channel(channel);
          wait_cycles(rng.below(300));
          start_channel_word(channel, mode_word(channel % 4 + 1, 0) | iq_mode_bits(
                             background_iq, 0, 0));
        end
        default: begin
          pause_channel(channel);
          write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_DRAIN);
          drain_left[channel] = DRAIN_ALLOWANCE;
          wait_clear(channel);
          u_channelizer.schedule.paused[channel] = 0;
          count_checked[channel] = 0;
        end
      endcase
    end
    wait_cycles(rng.below(400));
  end
endtask

// One channel alone or among 63 others that are reconfigured
task automatic scenario_isolation();
  tb_carrier carrier;
  int channel;
  int shared;
  longint samples;
  longint trigger;
  channel = 9;
  shared  = plusarg_int("shared", 0);
  samples = longint'(plusarg_int("samples", 5 * 2 * FRAME_LENGTH));
  carrier = make_carrier(channel, plusarg_real("rate", 100.0), CONST_16QAM);
  u_channelizer.schedule.limit(channel, samples);
  start_channel(channel, CONST_16QAM + 1, 1);
  if (shared != 0) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c == channel) continue;
      carrier = make_carrier(c, fill_rate(100.0, NUM_CHANNELS - 1), c % 4);
      start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
    end
  end
  u_channelizer.running = 1;
  if (shared != 0) begin
    fork
      reconfigure_others(channel);
    join_none
  end

  // Commit a new phase loop mid-frame, at the same sample in both runs
  trigger = 2 * symbol_at(carrier, 2, 700);
  wait_samples(channel, trigger);
  write_register(channel_address(channel, CFG_PHASE_LOOP_OFFSET), {16'h0, 8'h2D, 8'h27});
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  wait_samples(channel, samples);
  background_stop = 1;
  $display("isolation: channel %0d took %0d samples, %0d reconfigurations of other channels",
           channel, u_channelizer.accepted[channel], background_actions);
  wait_cycles(1000);
  check_counts();
endtask

// Long run with large frequency offsets
task automatic scenario_phase_wrap();
  tb_carrier carrier;
  carrier = make_carrier(0, 100.0, CONST_QPSK);
  carrier.freq_offset = plusarg_real("freq", 0.04);
  start_channel(0, CONST_QPSK + 1, 0);
  carrier = make_carrier(1, 100.0, CONST_16QAM);
  carrier.freq_offset = -plusarg_real("freq", 0.04) / 2.0;
  start_channel(1, CONST_16QAM + 1, 1);
  skip_frames[0] = ACQUISITION_FRAMES;
  skip_frames[1] = ACQUISITION_FRAMES;
  run_source(run_cycles);
  check_counts();
  for (int c = 0; c < 2; c++) begin
    check_channel_status(c, c == 0 ? CONST_QPSK : CONST_16QAM);
    expect_decisions(c, plusarg_int("frames", 4), ser_limit, 0, 0);
    if (phase_lock_drops[c] > 0)
      fail($sformatf("channel %0d lost phase lock %0d times", c, phase_lock_drops[c]));
  end
endtask

// A 100 Msample/s carrier at gaps of three and five, others filling the stream
task automatic scenario_jitter();
  tb_carrier carrier;
  real measured;
  carrier = make_carrier(0, 100.0, CONST_QPSK);
  u_channelizer.schedule.set_jitter(0);
  start_channel(0, CONST_QPSK + 1, 0);
  for (int c = 1; c < NUM_CHANNELS; c++) begin
    carrier = make_carrier(c, fill_rate(100.0, NUM_CHANNELS - 1), c % 4);
    start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  u_channelizer.running = 1;
  wait_cycles(2000);
  u_channelizer.window_open = 1;
  wait_cycles(run_cycles);
  u_channelizer.window_open = 0;
  measured = u_channelizer.accepted_rate();
  $display(
      "jitter: %0.4f samples a cycle over %0d cycles, %0d input stall cycles, longest stall %0d",
      measured, u_channelizer.window_cycles, u_channelizer.window_stalls,
      u_channelizer.longest_stall);
  if (u_channelizer.window_stalls > 16)
    fail($sformatf("input stalled %0d cycles, so the backlog grows", u_channelizer.window_stalls));
  if (measured < 0.995)
    fail($sformatf("accepted rate %0.4f samples a cycle, one a cycle expected", measured));
  check_counts();
endtask

// Commit a new constellation and restart the channel right after it
task automatic scenario_restart_commit();
  tb_carrier carrier;
  int channel;
  longint trigger;
  channel = 2;
  carrier = make_carrier(channel, 100.0, CONST_QPSK);
  for (int f = 0; f < 3; f++) carrier.constellation_sequence.push_back(CONST_QPSK);
  for (int f = 0; f < 12; f++) carrier.constellation_sequence.push_back(CONST_16QAM);
  start_channel(channel, CONST_QPSK + 1, 0);
  run_source(0);

  // Commit and restart in the payload of frame 3
  trigger = 2 * symbol_at(carrier, 3, 700);
  wait_samples(channel, trigger);
  write_register(channel_address(channel, CFG_MODE_OFFSET), mode_word(CONST_16QAM + 1, 1));
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  restart_channel(channel);
  $display("restart: commit and restart at channel %0d sample %0d", channel,
           u_channelizer.accepted[channel]);
  frames_checked[channel] = 0;
  frames_unmatched[channel] = 0;
  symbols_checked[channel] = 0;
  symbol_errors[channel] = 0;
  constellation_misses[channel] = 0;
  skip_frames[channel] = ACQUISITION_FRAMES;
  wait_cycles(run_cycles);
  check_counts();
  expect_decisions(channel, plusarg_int("frames", 2), ser_limit, 0, 0);
endtask

// Many 16-QAM lock trials from a uniformly random phase, one a channel
task automatic scenario_lock_trials();
  tb_carrier carrier;
  int channels;
  int phase_loop;
  channels = plusarg_int("channels", NUM_CHANNELS);
  if (!$value$plusargs("phase_loop=%h", phase_loop)) phase_loop = 32'h2E26;
  for (int c = 0; c < channels; c++) begin
    carrier = make_carrier(c, 400.0 / real'(channels), CONST_16QAM);
    carrier.freq_offset = 0.0;
    carrier.clock_offset_ppm = 0.0;
    carrier.phase_noise_variance = 0.0;
    write_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), 32'(phase_loop));
    start_channel(c, CONST_16QAM + 1, 1);
  end
  $display("lock trials: %0d channels of 16-QAM at %0.1f dB, CFG_PHASE_LOOP %04x", channels,
           esn0_db, phase_loop);
  run_source(run_cycles);
  check_counts();
endtask

// Long loop runs at the operating points of the variance target
task automatic scenario_variance();
  tb_carrier carrier;
  int phase_loop;
  if (!$value$plusargs("phase_loop=%h", phase_loop)) phase_loop = 32'h2E26;
  carrier = make_carrier(0, 100.0, CONST_QPSK);
  carrier.esn0_db = plusarg_real("esn0_qpsk", 10.0);
  carrier.phase_noise_variance = 0.0;
  carrier.freq_offset = 0.0;
  write_register(channel_address(0, CFG_PHASE_LOOP_OFFSET), 32'(phase_loop));
  start_channel(0, CONST_QPSK + 1, 0);
  carrier = make_carrier(1, 100.0, CONST_16QAM);
  carrier.esn0_db = plusarg_real("esn0_16qam", 17.0);
  carrier.phase_noise_variance = 0.0;
  carrier.freq_offset = 0.0;
  write_register(channel_address(1, CFG_PHASE_LOOP_OFFSET), 32'(phase_loop));
  start_channel(1, CONST_16QAM + 1, 0);
  run_source(run_cycles);
  check_counts();
endtask

// Frames of the new constellation queued after a switch, more than a run holds
localparam int SWITCH_FRAMES_AFTER = 40;

// Write a new mode and commit it in the frame before the switch
task automatic commit_switch(input int channel, input int from, input int target);
  tb_carrier carrier;
  logic [31:0] status;
  logic [31:0] control;
  longint symbol;
  real phase_degrees;
  carrier = u_channelizer.carriers[channel];
  read_register(channel_address(channel, STATUS_OFFSET), status);
  if (status[1] !== 1'b1 || int'(status[4:3]) != from)
    fail($sformatf(
         "channel %0d: STATUS %08x before the commit, frame lock and %s expected",
         channel,
         status,
         constellation_name(
             from
         )
         ));
  write_register(channel_address(channel, CFG_MODE_OFFSET), mode_word(target + 1, 1));
  write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  read_register(channel_address(channel, CTRL_OFFSET), control);
  if ((control & CTRL_COMMIT) == 0)
    fail($sformatf("channel %0d: COMMIT no longer pending right after its write", channel));
  symbol = carrier.symbols_sent();
  phase_degrees = carrier.last_phase * 180.0 / PI;
  phase_degrees -= 360.0 * $floor(phase_degrees / 360.0);
  $display(
      "switch: channel %0d commits %s near transmitted symbol %0d (frame %0d position %0d), carrier phase %0.1f degrees",
      channel, constellation_name(target), symbol, carrier.frame_number(symbol),
      carrier.frame_position(symbol), phase_degrees);
endtask

// Check every matched frame of a channel around its switch
task automatic check_switch(input int channel, input int switch_frame, input int target,
                            input int back_frame, input int original);
  int frames_before;
  int expected;
  int frames_after;
  longint frame;
  logic [31:0] lock_count;
  frames_before = 0;
  frames_after  = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    frame = matched_frames[channel][i];
    if (frame >= switch_frame) begin
      frames_after++;
      expected = back_frame > 0 && frame >= back_frame ? original : target;
      if (matched_constellations[channel][i] != expected)
        fail($sformatf(
             "channel %0d transmitted frame %0d: the plant sent %s, not %s",
             channel,
             frame,
             constellation_name(
                 matched_constellations[channel][i]
             ),
             constellation_name(
                 expected
             )
             ));
      if (matched_mismatches[channel][i] != 0)
        fail($sformatf(
             "channel %0d transmitted frame %0d: %0d payload beats not reported as %s",
             channel,
             frame,
             matched_mismatches[channel][i],
             constellation_name(
                 expected
             )
             ));
      if (real'(matched_errors[channel][i]) > ser_limit * real'(PAYLOAD_LENGTH))
        fail($sformatf(
             "channel %0d transmitted frame %0d: %0d payload label errors, over the limit %0.2e",
             channel,
             frame,
             matched_errors[channel][i],
             ser_limit
             ));
    end else begin
      frames_before++;
      if (matched_mismatches[channel][i] != 0)
        fail($sformatf(
             "channel %0d transmitted frame %0d: %0d payload beats in another constellation before the switch",
             channel,
             frame,
             matched_mismatches[channel][i]
             ));
    end
    if (frame != switch_frame && frame != back_frame && matched_unlocked[channel][i] != 0)
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d beats without phase lock",
           channel,
           frame,
           matched_unlocked[channel][i]
           ));
  end
  $display("switch: channel %0d, %0d frames checked before the switch and %0d from frame %0d on",
           channel, frames_before, frames_after, switch_frame);
  if (frames_before < 1)
    fail($sformatf("channel %0d: no frame checked before the switch", channel));
  if (frames_after < plusarg_int("frames_after", 2))
    fail($sformatf(
         "channel %0d: %0d frames checked from the switch on, %0d needed",
         channel,
         frames_after,
         plusarg_int(
             "frames_after", 2
         )
         ));
  if (slip_reports[channel] != 0)
    fail($sformatf("channel %0d: %0d slips reported, none forced", channel, slip_reports[channel]));
  if (frame_lock_drops[channel] != 0)
    fail($sformatf("channel %0d lost frame lock %0d times", channel, frame_lock_drops[channel]));
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  if (lock_count !== 32'h0)
    fail($sformatf(
         "channel %0d: LOCK_COUNT reads %08x, no slip or loss expected", channel, lock_count));
endtask

// Forced constellation switch at a frame boundary, committed in the frame before
task automatic scenario_switch();
  tb_carrier carrier;
  int channels[2];
  int targets[2];
  real phases[2];
  real levels[2];
  int offsets[2];
  longint triggers[2];
  int count;
  int switch_frame;
  int back_frame;
  int first;
  channels[0] = plusarg_int("channel", 3);
  channels[1] = plusarg_int("second_channel", 4);
  targets[0] = plusarg_int("to", CONST_16QAM);
  targets[1] = plusarg_int("second_to", -1);
  phases[0] = plusarg_real("phase", 45.0);
  phases[1] = plusarg_real("second_phase", 135.0);
  levels[0] = esn0_db;
  levels[1] = plusarg_real("second_esn0", esn0_db);
  offsets[0] = plusarg_int("frame_offset", 1300);
  offsets[1] = plusarg_int("second_frame_offset", 1000);
  switch_frame = plusarg_int("switch_frame", 5);
  back_frame = plusarg_int("back_frame", -1);
  count = targets[1] < 0 ? 1 : 2;
  for (int i = 0; i < count; i++) begin
    carrier = make_carrier(channels[i], 100.0, constellation);
    for (int f = 1; f < switch_frame; f++) begin
      carrier.constellation_sequence.push_back(constellation);
    end
    for (int f = 0; f < SWITCH_FRAMES_AFTER; f++) begin
      carrier.constellation_sequence.push_back(
          back_frame > 0 && switch_frame + f >= back_frame ? constellation : targets[i]);
    end
    carrier.esn0_db = levels[i];
    carrier.freq_offset = plusarg_real("freq", 0.0);
    carrier.phase_noise_variance = plusarg_real("phase_noise", 1.0e-6);
    carrier.clock_offset_ppm = plusarg_real("ppm", 100.0);
    carrier.initial_phase = phases[i] * PI / 180.0;
    carrier.frame_offset = offsets[i];
    start_channel(channels[i], constellation + 1, hierarchical);
    skip_frames[channels[i]] = ACQUISITION_FRAMES;
    frame_report[channels[i]] = 1;
    triggers[i] = 2 * symbol_at(carrier, plusarg_int("commit_frame", switch_frame - 1), 700);
    $display("switch: channel %0d sends %s, then %s from frame %0d, at %0.1f dB and %0.1f degrees",
             channels[i], constellation_name(constellation), constellation_name(targets[i]),
             switch_frame, levels[i], phases[i]);
  end
  run_source(0);

  // Commit in the payload of the frame before the switch, earlier trigger first
  first = count == 2 && triggers[1] < triggers[0] ? 1 : 0;
  for (int k = 0; k < count; k++) begin
    int i;
    i = k == 0 ? first : 1 - first;
    wait_samples(channels[i], triggers[i]);
    commit_switch(channels[i], constellation, targets[i]);
  end

  // Switch back in the same way when asked
  if (back_frame > 0) begin
    for (int i = 0; i < count; i++) begin
      triggers[i] = 2 * symbol_at(u_channelizer.carriers[channels[i]], back_frame - 1, 700);
    end
    first = count == 2 && triggers[1] < triggers[0] ? 1 : 0;
    for (int k = 0; k < count; k++) begin
      int i;
      i = k == 0 ? first : 1 - first;
      wait_samples(channels[i], triggers[i]);
      commit_switch(channels[i], targets[i], constellation);
    end
  end
  while (cycle < run_cycles) @(posedge clk);
  check_counts();
  for (int i = 0; i < count; i++) begin
    check_channel_status(channels[i], back_frame > 0 ? constellation : targets[i]);
    expect_decisions(channels[i], plusarg_int("frames", 3), ser_limit, 0, 0);
    check_switch(channels[i], switch_frame, targets[i], back_frame, constellation);
  end
endtask

// Signed distance of a symbol from the nearest frame start at or after a reference start
function automatic int frame_offset_of(input longint symbol, input longint start);
  longint position;
  position = (symbol - start) % FRAME_LENGTH;
  if (position < 0) position += FRAME_LENGTH;
  if (position > FRAME_LENGTH / 2) position -= FRAME_LENGTH;
  return int'(position);
endfunction

function automatic string gap_name(input int gap);
  return gap == 3 ? "skip" : "stuff";
endfunction

// Name the frame position that a scenario puts its timing events on
function automatic string target_name(input int position);
  if (position == 0) return "first pilot symbol";
  if (position == PILOT_LENGTH) return "first payload symbol";
  return $sformatf("symbol at frame position %0d", position);
endfunction

// Report where the skips and stuffs of a channel fell, and count those next to a target position
task automatic report_timing_events(input int channel, input int target, output int on_target,
                                    output int near_start, output int locked_events);
  tb_carrier carrier;
  longint first_start;
  longint last_start;
  longint symbol;
  longint transmitted;
  longint nearest;
  longint distance;
  int offset;
  bit locked;
  carrier = u_channelizer.carriers[channel];
  on_target = 0;
  near_start = 0;
  locked_events = 0;
  foreach (carrier.timing_event_symbols[i]) begin
    symbol = carrier.timing_event_symbols[i];
    $display(
        "timing: channel %0d plant grid gives a %s before transmitted symbol %0d (frame position %0d)",
        channel, gap_name(carrier.timing_event_gaps[i]), symbol, frame_offset_of(
        symbol + longint'(carrier.frame_offset), 0));
  end
  if (locked_starts[channel].size() == 0 || !symbol_shift_known[channel]) begin
    fail($sformatf("channel %0d: no locked frame start matched, so no event can be placed", channel
         ));
    return;
  end
  first_start = locked_starts[channel][0];
  last_start  = locked_starts[channel][$];
  for (int i = 0; i < rhythm_symbols[channel].size(); i++) begin
    symbol = rhythm_symbols[channel][i];
    transmitted = symbol + symbol_shift[channel];
    offset = frame_offset_of(symbol, first_start);
    locked = symbol > first_start && symbol <= last_start;
    nearest = FRAME_LENGTH;
    foreach (carrier.timing_event_symbols[k]) begin
      distance = carrier.timing_event_symbols[k] - transmitted;
      if (distance < 0) distance = -distance;
      if (distance < nearest) nearest = distance;
    end
    $display(
        "timing: channel %0d NCO %s before symbol %0d (transmitted %0d), %0d from a frame start, %s, plant event %0d symbols away",
        channel, gap_name(rhythm_gaps[channel][i]), symbol, transmitted, offset,
        locked ? "frame locked" : "outside the locked frames", nearest);
    if (!locked) continue;
    locked_events++;
    cover_timing_step(rhythm_gaps[channel][i], offset);
    if (offset >= -1 && offset <= 2) near_start++;
    if (offset == target || offset == target + 1) begin
      on_target++;
      $display("skip: channel %0d NCO %s next to the %s of transmitted frame %0d", channel,
               gap_name(rhythm_gaps[channel][i]), target_name(target), carrier.frame_number(
               transmitted - longint'(offset)));
    end
  end
  if (rhythm_irregular[channel] != 0)
    fail($sformatf(
         "channel %0d: %0d beat gaps fit no strobe rhythm", channel, rhythm_irregular[channel]));
endtask

// Channels of the skip scenario
localparam int SKIP_CHANNELS = 4;

// Place the timing events of a carrier on one frame position of every frame. Symbol n lies at
// sample position (n - PULSE_SPAN - timing_offset) * step. A step of 2 -+ events / FRAME_LENGTH
// makes the fraction of that position wrap events times a frame, always at the same frame
// positions, and the NCO stuffs or skips where it wraps. The timing offset puts the fraction
// before the target symbol in the middle of that window.
function automatic void place_timing_events(input tb_carrier carrier, input int events,
                                            input real direction, input int target);
  real move;
  real step;
  real position;
  real wanted;
  real shift;
  longint target_symbol;
  move = real'(events) / real'(FRAME_LENGTH);
  step = 2.0 - direction * move;
  carrier.clock_offset_ppm = (2.0 / step - 1.0) * 1.0e6;
  target_symbol = symbol_at(carrier, 1, target);
  position = real'(target_symbol - 1 - PULSE_SPAN) * step;
  wanted = direction > 0.0 ? move / 2.0 : 1.0 - move / 2.0;
  shift = position - wanted - $floor(position - wanted);
  carrier.timing_offset = shift / step;
endfunction

// Skips and stuffs of the timing NCO placed on one frame position under frame lock, the first
// pilot symbol unless the case names another
task automatic scenario_skip_pilot();
  tb_carrier carrier;
  int constellations[SKIP_CHANNELS] = '{CONST_QPSK, CONST_16QAM, CONST_8PSK, CONST_QPSK};
  real directions[SKIP_CHANNELS] = '{1.0, -1.0, 1.0, -1.0};
  int channels;
  int events;
  int target;
  int on_target;
  int near_start;
  int locked_events;
  int total_on_target;
  int total_near;
  int total_locked;
  int frames_placed;
  int frames_missed;
  int expected_gap;
  int plant_frames;
  int window;
  bit placed;
  longint start;
  longint nearest;
  longint distance;
  logic [31:0] lock_count;
  logic [31:0] lock_events;
  logic [31:0] timing_loop;
  channels = plusarg_int("channels", SKIP_CHANNELS);
  events   = plusarg_int("events_per_frame", 12);
  window   = plusarg_int("window", 12);
  target   = plusarg_int("event_position", 0);
  if (!$value$plusargs("timing_loop=%h", timing_loop)) timing_loop = 32'h0000_3027;

  // Stuff on even channels and skip on odd ones, events times a frame
  for (int c = 0; c < channels; c++) begin
    carrier = make_carrier(c, 100.0, constellations[c]);
    place_timing_events(carrier, events, directions[c], target);
    write_register(channel_address(c, CFG_TIMING_LOOP_OFFSET), timing_loop);
    start_channel(c, constellations[c] + 1, constellations[c] >= CONST_16QAM ? 1 : 0);
    skip_frames[c]   = ACQUISITION_FRAMES;
    frame_report[c]  = 1;
    rhythm_period[c] = 400.0 / 100.0;
    $display("skip: channel %0d %s at %0.3f ppm, timing offset %0.6f symbol, frame offset %0d", c,
             constellation_name(constellations[c]), carrier.clock_offset_ppm,
             carrier.timing_offset, carrier.frame_offset);
  end
  run_source(run_cycles);
  check_counts();
  total_on_target = 0;
  total_near = 0;
  total_locked = 0;
  frames_placed = 0;
  frames_missed = 0;
  for (int c = 0; c < channels; c++) begin
    check_channel_status(c, constellations[c]);
    expect_decisions(c, plusarg_int("frames", 3), ser_limit, 0, 0);
    report_timing_events(c, target, on_target, near_start, locked_events);
    total_on_target += on_target;
    total_near += near_start;
    total_locked += locked_events;

    // Expect the plant's event exactly before the target symbol of every frame it made
    carrier = u_channelizer.carriers[c];
    expected_gap = directions[c] > 0.0 ? 1 : 3;
    plant_frames = 0;
    for (int f = 1; symbol_at(carrier, f + 1, 0) < carrier.symbols_made; f++) begin
      placed = 0;
      foreach (carrier.timing_event_symbols[i]) begin
        if (carrier.timing_event_symbols[i] == symbol_at(
                carrier, f, target
            ) && carrier.timing_event_gaps[i] == expected_gap)
          placed = 1;
      end
      plant_frames++;
      if (!placed)
        fail($sformatf(
             "channel %0d: the plant grid has no %s before the %s of frame %0d",
             c,
             gap_name(
                 expected_gap
             ),
             target_name(
                 target
             ),
             f
             ));
    end
    if (plant_frames < 3)
      fail($sformatf("channel %0d: %0d frames made, too few to place events", c, plant_frames));

    // Expect the NCO's event of the same kind within the jitter window of the target symbol of
    // every locked frame, and count the frames where it lands on that symbol
    for (int f = 1; f < locked_starts[c].size(); f++) begin
      start   = locked_starts[c][f] + target;
      nearest = FRAME_LENGTH;
      foreach (rhythm_symbols[c][i]) begin
        if (rhythm_gaps[c][i] != expected_gap) continue;
        if (rhythm_symbols[c][i] < start) distance = start - rhythm_symbols[c][i];
        else if (rhythm_symbols[c][i] > start + 1) distance = rhythm_symbols[c][i] - start - 1;
        else distance = 0;
        if (distance < nearest) nearest = distance;
      end
      $display("skip: channel %0d frame at beat %0d, nearest NCO %s %0d symbols from the %s", c,
               locked_starts[c][f], gap_name(expected_gap), nearest, target_name(target));
      if (nearest == 0) frames_placed++;
      if (nearest > window) begin
        frames_missed++;
        fail($sformatf(
             "channel %0d: no NCO %s within %0d symbols of the %s at beat %0d",
             c,
             gap_name(
                 expected_gap
             ),
             window,
             target_name(
                 target
             ),
             locked_starts[c][f]
             ));
      end
    end
    if (slip_reports[c] != 0)
      fail($sformatf("channel %0d: %0d slips reported, none forced", c, slip_reports[c]));
    if (frame_lock_drops[c] != 0)
      fail($sformatf("channel %0d lost frame lock %0d times", c, frame_lock_drops[c]));
    read_register(channel_address(c, LOCK_COUNT_OFFSET), lock_count);
    read_register(channel_address(c, EVENT_OFFSET), lock_events);
    if (lock_count !== 32'h0 || lock_events[1] !== 1'b0 || lock_events[3] !== 1'b0)
      fail($sformatf(
           "channel %0d: LOCK_COUNT %08x and EVENT %08x show a slip or a loss of frame lock",
           c,
           lock_count,
           lock_events
           ));
  end
  $display(
      "skip: %0d skips and stuffs under frame lock, %0d within a symbol of a frame start, %0d on the %s",
      total_locked, total_near, total_on_target, target_name(target));
  $display("skip: %0d locked frames with the NCO event on the %s, %0d outside %0d symbols of it",
           frames_placed, target_name(target), frames_missed, window);
  if (frames_placed < plusarg_int("on_target", 1))
    fail($sformatf(
         "%0d locked frames with the NCO event on the %s, %0d needed",
         frames_placed,
         target_name(
             target
         ),
         plusarg_int(
             "on_target", 1
         )
         ));
  if (total_on_target < plusarg_int("on_target", 1))
    fail($sformatf(
         "%0d NCO events inside the locked frames on the %s, %0d needed",
         total_on_target,
         target_name(
             target
         ),
         plusarg_int(
             "on_target", 1
         )
         ));
endtask

`include "tb_top_scurve.svh"
`include "tb_top_commit.svh"
`include "tb_top_commit_collide.svh"
`include "tb_top_blind.svh"
`include "tb_top_status.svh"
`include "tb_top_correction.svh"
`include "tb_top_iq.svh"
`include "tb_top_handoff.svh"
`include "tb_top_fade.svh"
`include "tb_top_restart.svh"

task automatic run_scenario();
  case (test_name)
    "single": scenario_single();
    "mix": scenario_mix();
    "slip": scenario_slip();
    "slip_turn": scenario_slip_turn();
    "false_lock": scenario_false_lock();
    "throughput": scenario_throughput();
    "fast": scenario_fast();
    "backpressure": scenario_backpressure();
    "burst": scenario_burst();
    "idle": scenario_idle();
    "reset": scenario_reset();
    "isolation": scenario_isolation();
    "phase_wrap": scenario_phase_wrap();
    "jitter": scenario_jitter();
    "restart_commit": scenario_restart_commit();
    "restart_load": scenario_restart_load();
    "restart_drain": scenario_restart_drain();
    "restart_quiet": scenario_restart_quiet();
    "restart_first_pass": scenario_restart_first_pass();
    "reset_first_pass": scenario_reset_first_pass();
    "lock_trials": scenario_lock_trials();
    "variance": scenario_variance();
    "switch": scenario_switch();
    "skip_pilot": scenario_skip_pilot();
    "scurve": scenario_scurve();
    "commit": scenario_commit();
    "commit_collide": scenario_commit_collide();
    "blind_switch": scenario_blind_switch();
    "blind_8psk": scenario_blind_8psk();
    "blind_freq_blocks": scenario_blind_freq_blocks();
    "blind_cycle": scenario_blind_cycle();
    "blind_detector_switch": scenario_blind_detector_switch();
    "blind_hangup": scenario_blind_hangup();
    "blind_stale": scenario_blind_stale();
    "blind_ambiguous": scenario_blind_ambiguous();
    "blind_isolation": scenario_blind_isolation();
    "level_step": scenario_level_step();
    "together": scenario_together();
    "collide": scenario_collide();
    "reset_sweep": scenario_reset_sweep();
    "iq_converge": scenario_iq_converge();
    "iq_blind": scenario_iq_blind();
    "iq_slip": scenario_iq_slip();
    "iq_held": scenario_iq_held();
    "iq_loop_hold": scenario_iq_loop_hold();
    "iq_enable": scenario_iq_enable();
    "iq_restart": scenario_iq_restart();
    "iq_commits": scenario_iq_commits();
    "iq_clamp": scenario_iq_clamp();
    "iq_isolation": scenario_iq_isolation();
    "iq_reset": scenario_iq_reset();
    "iq_phase_lock": scenario_iq_phase_lock();
    "iq_blind_unknown": scenario_iq_blind_unknown();
    "iq_hold_apply": scenario_iq_hold_apply();
    "handoff": scenario_handoff();
    "fade_image", "fade_block": scenario_fade();
    default: fail($sformatf("no scenario named %s", test_name));
  endcase
endtask
