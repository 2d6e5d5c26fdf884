// Status updates of every channel at once

localparam logic [31:0] EVENT_FRAME_LOST = 32'h02;
localparam logic [31:0] EVENT_SLIP = 32'h08;
localparam logic [31:0] EVENT_ALL = 32'h7F;

// Symbols before the first frame start, the same on every channel
localparam int TOGETHER_LEAD_SYMBOLS = 200;

// Frames of the common slip and of the cut
localparam int TOGETHER_SLIP_FRAME = 4;
localparam int TOGETHER_CUT_FRAME = 3;
localparam longint TOGETHER_CUT_SYMBOLS = 150;

// Es/N0 of the payload before the cut, low enough to lose phase lock
localparam real TOGETHER_NOISE_ESN0 = 0.0;

// Log every status register of a channel for the comparison with the model
task automatic log_status_registers(input int file, input int channel);
  logic [13:0] offsets[8] = '{
      STATUS_OFFSET,
      SYMBOL_COUNT_OFFSET,
      LOCK_COUNT_OFFSET,
      CLASS_COUNT_OFFSET,
      EVENT_OFFSET,
      SNR_OFFSET,
      FREQ_OFFSET,
      GAIN_OFFSET
  };
  string names[8] = '{
      "STATUS",
      "SYMBOL_COUNT",
      "LOCK_COUNT",
      "CLASS_COUNT",
      "EVENT",
      "SNR",
      "FREQ",
      "GAIN"
  };
  logic [31:0] value;
  foreach (offsets[i]) begin
    read_register(channel_address(channel, offsets[i]), value);
    $fdisplay(file, "%04x %s %0d %08x", channel_address(channel, offsets[i]), names[i], channel,
              value);
  end
  read_register(channel_address(channel, EVENT_MASK_OFFSET), value);
  $fdisplay(file, "%04x EVENT_MASK %0d %08x", channel_address(channel, EVENT_MASK_OFFSET), channel,
            value);
  read_register(correction_address(channel), value);
  $fdisplay(file, "%04x CORRECTION_COUNT %0d %08x", correction_address(channel), channel, value);
endtask

// Read the status registers of every channel once the run is idle
task automatic write_status_registers();
  int file;
  file = $fopen({run_dir, "/registers.log"}, "w");
  if (file == 0) fail($sformatf("cannot write %s/registers.log", run_dir));
  $fdisplay(file, "# registers read once idle: address name channel value");
  for (int c = 0; c < NUM_CHANNELS; c++) log_status_registers(file, c);
  $fclose(file);
  $display("status: registers of %0d channels written to registers.log", NUM_CHANNELS);
endtask

// Constellation mode of a channel: QPSK, 8PSK and hierarchical 16-QAM announced, every fourth blind
function automatic logic [31:0] together_mode_word(input int channel, input int miss_limit);
  int kind;
  kind = channel % 4;
  return kind == 3 ? 32'(MODE_BLIND) | (32'(DETECTOR_E3) << 4) | (32'(miss_limit) << 9) :
      32'(kind + 1) | (32'(DETECTOR_E3) << 4) | (32'(kind == 2) << 8) | (32'(miss_limit) << 9);
endfunction

// Give every channel a carrier at 6.25 Msample/s with its frames and symbols aligned to channel 0
task automatic together_start(input int miss_limit);
  tb_carrier carrier;
  int kind;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    kind = c % 4;
    carrier = make_carrier(c, fill_rate(0.0, NUM_CHANNELS), kind == 3 ? CONST_QPSK : kind);
    carrier.frame_offset = FRAME_LENGTH - TOGETHER_LEAD_SYMBOLS;
    carrier.timing_offset = 0.25;
    carrier.clock_offset_ppm = 20.0;

    // Blind channels change constellation every frame, so verdicts count changes
    if (kind == 3) begin
      for (int f = 0; f < 12; f++)
      carrier.constellation_sequence.push_back(f % 2 == 0 ? CONST_16QAM : CONST_QPSK);
    end
    start_channel_word(c, together_mode_word(c, miss_limit));
    skip_frames[c] = ACQUISITION_FRAMES;
  end
  status_reads_exact = 1;
endtask

// Run until channel 0 has sent a frame position, then let the pipeline empty
task automatic together_run_to(input int frame, input int position);
  wait_samples(0, 2 * symbol_at(u_channelizer.carriers[0], frame, position));
  check_counts();
endtask

// Every channel slips a quarter turn, or loses its carrier over a pilot block, at one symbol.
// The cut follows a payload in noise, so phase lock is lost first. 8PSK reports the quarter
// turn as two 45-degree units.
task automatic scenario_together();
  tb_carrier carrier;
  logic [31:0] lock_count;
  logic [31:0] events;
  bit cut;
  longint symbol;
  cut = plusarg_int("cut", 0) != 0;
  together_start(cut ? 1 : 3);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    carrier = u_channelizer.carriers[c];
    if (cut) begin
      carrier.payload_esn0_frame = TOGETHER_CUT_FRAME - 1;
      carrier.payload_esn0_db = TOGETHER_NOISE_ESN0;
      symbol = symbol_at(carrier, TOGETHER_CUT_FRAME, 0) - 50;
      carrier.mute_sample = 2 * symbol;
      carrier.mute_length = 2 * TOGETHER_CUT_SYMBOLS;
    end else begin
      symbol = symbol_at(carrier, TOGETHER_SLIP_FRAME, 700);
      carrier.slip_symbols.push_back(symbol);
    end
  end
  $display(
      "together: every channel %s at transmitted symbol %0d",
      cut ? "in noise over a payload, then silenced over a pilot block" : "slips a quarter turn",
      symbol);
  run_source(0);
  if (cut) together_run_to(TOGETHER_CUT_FRAME + 1, 400);
  else together_run_to(TOGETHER_SLIP_FRAME + 1, 400);

  // Counts that follow from the carriers alone, on the announced channels
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (c % 4 == 3) continue;
    read_register(channel_address(c, LOCK_COUNT_OFFSET), lock_count);
    read_register(channel_address(c, EVENT_OFFSET), events);
    if (cut && (lock_count !== 32'h0001_0000 || (events & EVENT_FRAME_LOST) == 0 ||
                frame_lock_drops[c] != 1))
      fail($sformatf(
           "channel %0d: LOCK_COUNT %08x, EVENT %08x and %0d frame lock drops for one cut",
           c,
           lock_count,
           events,
           frame_lock_drops[c]
           ));
    if (!cut && (lock_count !== 32'h0000_0001 || (events & EVENT_SLIP) == 0 ||
                 slip_reports[c] != 1 || slip_steps[c] != (c % 4 == 1 ? 2 : 1)))
      fail($sformatf(
           "channel %0d: LOCK_COUNT %08x, EVENT %08x and %0d slip reports for one quarter turn",
           c,
           lock_count,
           events,
           slip_reports[c]
           ));
  end
  write_status_registers();
endtask

// Slips of the collision scenario, one quarter turn a frame, each reported at the next block
localparam int COLLIDE_FIRST_SLIP_FRAME = 4;
localparam int COLLIDE_SLIPS = 4;

// Frame position of the loop hold sweep, clear of every pilot block
localparam int COLLIDE_HOLD_POSITION = 600;

int collide_count[NUM_CHANNELS];
bit collide_slip_seen[NUM_CHANNELS];
int collide_straddled = 0;
bit collide_reading = 0;

// Cycles from a sample's handshake to the read cycle and to the write cycle of its status update,
// with an idle queue
localparam int COLLIDE_UPDATE_READ = 64;
localparam int COLLIDE_UPDATE_WRITE = 66;

// Channel 0's sample with the slip report of pilot 32 arrives about 62 cycles after the count of
// collide_landing, as seen in the first runs of this case. The sweeps start 98 cycles before its
// update.
localparam int COLLIDE_SAMPLE_AFTER_COUNT = 62;
localparam int COLLIDE_LEAD_CYCLES = 98;

// Sample count of channel 0 near pilot 32 of a frame. A symbol peaks PULSE_SPAN symbols after the
// plant's sample of its index.
function automatic longint collide_landing(input int frame);
  return 2 * (symbol_at(u_channelizer.carriers[0], frame, 32) - PULSE_SPAN) + 1;
endfunction

// Wait until the sweeps of a frame start, the updates of channels 0, 4, ... then following one a
// cycle
task automatic collide_wait_landing(input int frame);
  wait_samples(0, collide_landing(frame));
  wait_cycles(COLLIDE_SAMPLE_AFTER_COUNT + COLLIDE_UPDATE_WRITE - COLLIDE_LEAD_CYCLES);
endtask

// Channel whose update lands k-th. The schedule takes the channels in the order of their first
// due slot (channel mod 4), so channels 0, 4, ..., 60 land first, then 1, 5, ..., 61.
function automatic int collide_channel(input int k);
  return 4 * (k % (NUM_CHANNELS / 4)) + k / (NUM_CHANNELS / 4);
endfunction

// Check that LOCK_COUNT never goes back and never skips a slip
function automatic void collide_check_count(input int channel, input logic [31:0] value);
  int slips;
  slips = int'(value[15:0]);
  if (collide_count[channel] >= 0 && slips == collide_count[channel] + 1) collide_straddled++;
  if (collide_count[channel] >= 0 &&
      (slips < collide_count[channel] || slips > collide_count[channel] + 1))
    fail($sformatf(
         "channel %0d: LOCK_COUNT read %08x after a read of %0d slips",
         channel,
         value,
         collide_count[channel]
         ));
  collide_count[channel] = slips;
endfunction

// Read LOCK_COUNT and EVENT of every channel in turn while the reports land
task automatic collide_read_loop(input bit events_kept);
  logic [31:0] value;
  int channel;
  int k;
  k = 0;
  while (collide_reading) begin
    channel = collide_channel(k);
    read_register(channel_address(channel, LOCK_COUNT_OFFSET), value);
    collide_check_count(channel, value);
    read_register(channel_address(channel, EVENT_OFFSET), value);
    if (events_kept && collide_slip_seen[channel] && (value & EVENT_SLIP) == 0)
      fail($sformatf("channel %0d: EVENT %08x lost its slip bit without a write", channel, value));
    collide_slip_seen[channel] = (value & EVENT_SLIP) != 0;
    k = (k + 1) % NUM_CHANNELS;
  end
endtask

task automatic collide_stop_reads();
  collide_reading = 0;
  while (u_host.read_busy) @(posedge clk);
endtask

// Back-to-back reads of LOCK_COUNT and EVENT across the landing of every channel's slip
task automatic collide_reads(input int frame);
  int straddled_before;
  collide_wait_landing(frame);
  straddled_before = collide_straddled;
  collide_reading  = 1;
  fork
    collide_read_loop(1);
  join_none
  wait_cycles(600);
  collide_stop_reads();
  $display("collide: frame %0d, %0d reads saw a slip count one up on the read before", frame,
           collide_straddled - straddled_before);
endtask

// W1C of the slip bit swept across the landing, one channel after another, with reads alongside
task automatic collide_w1c(input int frame, input int shift);
  logic [31:0] value;
  int first_cleared;
  wait_samples(0, collide_landing(frame) - 600);
  for (int c = 0; c < NUM_CHANNELS; c++)
    write_register(channel_address(c, EVENT_OFFSET), EVENT_ALL);
  collide_wait_landing(frame);
  wait_cycles(shift);
  collide_reading = 1;
  fork
    collide_read_loop(0);
  join_none
  for (int k = 0; k < NUM_CHANNELS; k++)
    write_register(channel_address(collide_channel(k), EVENT_OFFSET), EVENT_SLIP);
  collide_stop_reads();
  wait_cycles(400);

  // A write before the channel's update keeps the bit, one after it clears the bit
  first_cleared = -1;
  for (int k = 0; k < NUM_CHANNELS; k++) begin
    read_register(channel_address(collide_channel(k), LOCK_COUNT_OFFSET), value);
    collide_check_count(collide_channel(k), value);
    read_register(channel_address(collide_channel(k), EVENT_OFFSET), value);
    if ((value & EVENT_SLIP) == 0 && first_cleared < 0) first_cleared = k;
    if ((value & EVENT_SLIP) != 0 && first_cleared >= 0)
      fail($sformatf(
           "frame %0d: channel %0d keeps its slip bit after channel %0d, written earlier, lost it",
           frame,
           collide_channel(
               k
           ),
           collide_channel(
               first_cleared
           )
           ));
  end
  $display("collide: frame %0d, shift %0d, slip bit kept on the first %0d channels written", frame,
           shift, first_cleared);
  if (first_cleared <= 0)
    fail($sformatf("frame %0d: the W1C sweep does not straddle the updates", frame));
endtask

// Wait for the handshake of a sample of one channel, returning its cycle
task automatic collide_wait_sample(input int channel, output longint handshake);
  do @(posedge clk); while (!(chz_dmd_tvalid && dmd_chz_tready && int'(chz_dmd_tdest) == channel));
  handshake = edge_index($time);
endtask

// LOOP_HOLD written from 0 to 1 on one channel after another, each with its write cycle a set
// distance from the update of a sample taken with LOOP_HOLD set. Every channel holds its loops for
// about two symbols only.
task automatic collide_hold(input int shift);
  logic [31:0] value;
  longint handshake;
  int channel;
  int offset;
  for (int k = 0; k < NUM_CHANNELS; k++) begin
    channel = collide_channel(k);
    offset  = (k + shift) % 9 - 4;
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_LOOP_HOLD);
    collide_wait_sample(channel, handshake);
    collide_wait_sample(channel, handshake);

    // Drop LOOP_HOLD after the sample's lookup, then raise it again near the sample's update
    collide_wait_sample(channel, handshake);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE);
    while (edge_index($time) < handshake + COLLIDE_UPDATE_READ - 3 + offset) @(posedge clk);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_LOOP_HOLD);
    read_register(channel_address(channel, SCURVE_SUM_OFFSET), value);
    read_register(channel_address(channel, SCURVE_COUNT_OFFSET), value);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE);
    read_register(channel_address(channel, SCURVE_SUM_OFFSET), value);
    read_register(channel_address(channel, SCURVE_COUNT_OFFSET), value);
  end
endtask

// Host accesses aimed at the cycles in which the slips of all 64 channels update their registers
task automatic scenario_collide();
  tb_carrier carrier;
  logic [31:0] value;
  together_start(3);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    collide_count[c] = -1;
    collide_slip_seen[c] = 0;
    carrier = u_channelizer.carriers[c];
    for (int f = 0; f < COLLIDE_SLIPS; f++)
    carrier.slip_symbols.push_back(symbol_at(carrier, COLLIDE_FIRST_SLIP_FRAME + f, 700));
  end
  run_source(0);

  // Reads alone, then W1C sweeps at three shifts, then the loop hold sweeps
  collide_reads(COLLIDE_FIRST_SLIP_FRAME + 1);
  for (int k = 1; k < COLLIDE_SLIPS; k++) collide_w1c(COLLIDE_FIRST_SLIP_FRAME + 1 + k, k - 1);
  wait_samples(
      0, 2 * symbol_at(
      u_channelizer.carriers[0], COLLIDE_FIRST_SLIP_FRAME + COLLIDE_SLIPS, COLLIDE_HOLD_POSITION));
  collide_hold(0);
  collide_hold(4);
  if (collide_straddled == 0) fail("no LOCK_COUNT read ever saw a slip land");
  together_run_to(COLLIDE_FIRST_SLIP_FRAME + COLLIDE_SLIPS + 1, 400);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (c % 4 == 3) continue;
    read_register(channel_address(c, LOCK_COUNT_OFFSET), value);
    if (value !== 32'(COLLIDE_SLIPS))
      fail($sformatf(
           "channel %0d: LOCK_COUNT %08x after %0d quarter-turn slips", c, value, COLLIDE_SLIPS));
  end
  write_status_registers();
endtask

// Cycles of the initialization sweep after the internal reset, and the first cycles in which the
// host ports and the sample input can carry a handshake, counted from the end of the internal reset
localparam int SWEEP_CYCLES = 64;
localparam int SWEEP_HOST_OPEN = 64;
localparam int SWEEP_SAMPLE_OPEN = 65;

// Cycle of a rising edge counted from the end of the last internal reset. The internal reset ends
// at the second rising edge after rst_n rises, and its cycle 0 begins there.
function automatic longint sweep_cycle(input longint clock_edge);
  return clock_edge - reset_cycles[$] - 2;
endfunction

// Wait for the rising edge that begins a cycle of the sweep count
task automatic wait_sweep_cycle(input longint target);
  while (sweep_cycle(edge_index($time)) + 1 < target) @(posedge clk);
endtask

// First cycles with VALID and with a handshake on each port after the last reset: AW, W, AR and
// the sample input
longint first_valid[4];
longint first_handshake[4];

task automatic watch_ports(input longint limit);
  bit valid[4];
  bit ready[4];
  bit done;
  longint now;
  foreach (first_handshake[i]) begin
    first_valid[i] = -1;
    first_handshake[i] = -1;
  end
  done = 0;
  now  = sweep_cycle(edge_index($time));
  while (!done && now < limit) begin
    @(posedge clk);
    now = sweep_cycle(edge_index($time));

    // Check that no output is valid before the ports open
    if (now < SWEEP_HOST_OPEN && (dmd_dec_tvalid || dmd_host_bvalid || dmd_host_rvalid ||
                                  dmd_host_irq))
      fail($sformatf(
           "cycle %0d of the sweep count: output valid %0d, BVALID %0d, RVALID %0d, interrupt %0d",
           now,
           dmd_dec_tvalid,
           dmd_host_bvalid,
           dmd_host_rvalid,
           dmd_host_irq
           ));
    valid = '{host_dmd_awvalid, host_dmd_wvalid, host_dmd_arvalid, chz_dmd_tvalid};
    ready = '{dmd_host_awready, dmd_host_wready, dmd_host_arready, dmd_chz_tready};
    done  = 1;
    foreach (valid[i]) begin
      if (valid[i] && first_valid[i] < 0) first_valid[i] = now;
      if (valid[i] && ready[i] && first_handshake[i] < 0) first_handshake[i] = now;
      done &= first_handshake[i] >= 0;
    end
  end
endtask

// Compare the first handshake of every port with the cycle the interface gives
function automatic void check_first_handshakes(input string when, input longint start,
                                               input int host_cycle, input int sample_cycle);
  string names[4] = '{"write address", "write data", "read address", "sample input"};
  int expected;
  foreach (names[i]) begin
    expected = i == 3 ? sample_cycle : host_cycle;
    if (expected < start) expected = int'(start);
    $display("reset: %s, %s valid from cycle %0d, first handshake in cycle %0d, expected %0d",
             when, names[i], first_valid[i], first_handshake[i], expected);
    if (first_valid[i] != start)
      fail($sformatf(
           "%s: %s valid from cycle %0d, not from cycle %0d", when, names[i], first_valid[i], start
           ));
    if (first_handshake[i] != expected)
      fail($sformatf(
           "%s: first %s handshake in cycle %0d of the sweep count, the interface gives cycle %0d",
           when,
           names[i],
           first_handshake[i],
           expected
           ));
  end
endfunction

// A write, a read and a sample presented together from the edge that begins a sweep cycle
task automatic present_accesses(input string when, input longint start, input int host_cycle,
                                input int sample_cycle);
  logic [31:0] written;
  logic [31:0] identity;
  logic [31:0] readback;
  logic [ 1:0] write_response;
  logic [ 1:0] read_response;
  written = mode_word(CONST_16QAM + 1, 1);

  // Start the source before the edge that begins the cycle, with channel 0 due at once
  wait_sweep_cycle(start - 1);
  @(negedge clk);
  u_channelizer.schedule.due[0] = real'(u_channelizer.schedule.slot);
  u_channelizer.running = 1;
  @(posedge clk);
  fork
    watch_ports(start + 200);
    u_host.write(channel_address(0, CFG_MODE_OFFSET), written, write_response);
    u_host.read(ID_ADDRESS, identity, read_response);
  join
  check_first_handshakes(when, start, host_cycle, sample_cycle);
  if (write_response !== 2'b00 || read_response !== 2'b00 || identity !== ID_VALUE)
    fail($sformatf(
         "%s: first write answered %0d, first read gave %08x answered %0d",
         when,
         write_response,
         identity,
         read_response
         ));
  read_register(channel_address(0, CFG_MODE_OFFSET), readback);
  if (readback !== written)
    fail($sformatf(
         "%s: CFG_MODE of channel 0 reads %08x after writing %08x", when, readback, written));
endtask

// Every channel's configuration and status as the sweep leaves them
task automatic check_swept_registers();
  logic [31:0] value;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    read_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), value);
    if (value !== 32'h0000_2E26)
      fail($sformatf("channel %0d: CFG_PHASE_LOOP reads %08x after the sweep", c, value));
    read_register(channel_address(c, STATUS_OFFSET), value);
    if (value !== 32'h0)
      fail($sformatf("channel %0d: STATUS reads %08x after the sweep", c, value));
    read_register(channel_address(c, LOCK_COUNT_OFFSET), value);
    if (value !== 32'h0)
      fail($sformatf("channel %0d: LOCK_COUNT reads %08x after the sweep", c, value));
  end
endtask

// Stop offering samples and wait until the one on offer is taken
task automatic hold_source();
  u_channelizer.running = 0;
  while (chz_dmd_tvalid) @(posedge clk);
endtask

task automatic start_reset_channels();
  for (int c = 0; c < 8; c++) start_channel(4 * c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
endtask

// Reset in mid-traffic during and after the initialization sweep, with every port offered a
// transfer in the first cycle after the internal reset and in the first cycle after the sweep
task automatic scenario_reset_sweep();
  tb_carrier carrier;
  int length;
  length = plusarg_int("reset_length", 13);
  discards_expected = 1;
  for (int c = 0; c < 8; c++) begin
    carrier = make_carrier(4 * c, 40.0, c % 4);
    start_channel(4 * c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
  end
  run_source(run_cycles / 4);

  // Reset with samples moving, transfers offered from cycle 0
  hold_source();
  apply_reset(length);
  present_accesses("after the sweep of a reset in traffic", 0, SWEEP_HOST_OPEN, SWEEP_SAMPLE_OPEN);
  check_swept_registers();
  start_reset_channels();
  wait_cycles(run_cycles / 4);

  // Reset again in the middle of the sweep, which starts over
  hold_source();
  apply_reset(length);
  wait_sweep_cycle(SWEEP_CYCLES / 2);
  apply_reset(5);
  present_accesses("after a reset during the sweep", 0, SWEEP_HOST_OPEN, SWEEP_SAMPLE_OPEN);
  start_reset_channels();
  wait_cycles(run_cycles / 4);

  // Reset with transfers offered first in the cycle after the sweep
  hold_source();
  apply_reset(length);
  present_accesses("offered after the sweep", SWEEP_CYCLES, SWEEP_HOST_OPEN, SWEEP_SAMPLE_OPEN);
  start_reset_channels();
  wait_cycles(run_cycles / 4);

  // Reset once the pipeline has emptied, transfers offered from cycle 0
  hold_source();
  wait_cycles(4 * jd_pkg::PASS_LATENCY);
  apply_reset(length);
  present_accesses("after a reset when idle", 0, SWEEP_HOST_OPEN, SWEEP_SAMPLE_OPEN);
  start_reset_channels();
  wait_cycles(run_cycles / 4);
  check_counts();
  write_status_registers();
endtask
