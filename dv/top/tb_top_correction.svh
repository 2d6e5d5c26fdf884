// Slips and false-lock corrections

localparam logic [13:0] CORRECTION_COUNT_BASE = 14'h100;
localparam logic [31:0] EVENT_CORRECTION = 32'h40;

function automatic logic [13:0] correction_address(input int channel);
  return CORRECTION_COUNT_BASE + 14'(4 * channel);
endfunction

// Slip counts and events of a channel against what its carrier was given
task automatic check_slip_counts(input int channel, input int slips, input int slip_units,
                                 input int corrections);
  logic [31:0] lock_count;
  logic [31:0] correction_count;
  logic [31:0] events;
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), correction_count);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  $display(
      "correction: channel %0d LOCK_COUNT %08x, CORRECTION_COUNT %08x, EVENT %08x, %0d slip reports of %0d units on the output",
      channel, lock_count, correction_count, events, slip_reports[channel], slip_steps[channel]);
  if (slip_reports[channel] != slips || slip_steps[channel] != slip_units)
    fail($sformatf(
         "channel %0d: %0d slip reports of %0d units, %0d of %0d expected",
         channel,
         slip_reports[channel],
         slip_steps[channel],
         slips,
         slip_units
         ));
  if (lock_count[15:0] !== 16'(slips))
    fail($sformatf(
         "channel %0d: LOCK_COUNT counts %0d slips, %0d expected", channel, lock_count[15:0], slips
         ));
  if (correction_count !== 32'(corrections))
    fail($sformatf(
         "channel %0d: CORRECTION_COUNT reads %08x, %0d corrections expected",
         channel,
         correction_count,
         corrections
         ));
  if (((events & EVENT_SLIP) != 0) != (slips != 0))
    fail($sformatf("channel %0d: EVENT %08x, slip bit expected %0d", channel, events, slips != 0));
  if (((events & EVENT_CORRECTION) != 0) != (corrections != 0))
    fail($sformatf(
         "channel %0d: EVENT %08x, correction bit expected %0d", channel, events, corrections != 0
         ));
endtask

// A slip must leave CORRECTION_COUNT and EVENT bit 6 alone
task automatic check_no_correction(input int channel);
  logic [31:0] correction_count;
  logic [31:0] events;
  read_register(correction_address(channel), correction_count);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  if (correction_count !== 32'h0 || (events & EVENT_CORRECTION) != 0)
    fail($sformatf(
         "channel %0d: CORRECTION_COUNT %08x and EVENT %08x show a correction for a slip",
         channel,
         correction_count,
         events
         ));
endtask

// Expect a masked-in correction to raise the interrupt, and its clear to drop it
task automatic check_correction_interrupt(input int channel);
  logic [31:0] value;
  read_register(IRQ_STATUS_ADDRESS, value);
  if (value !== 32'h1)
    fail($sformatf("IRQ_STATUS reads %08x with a masked-in correction event", value));
  read_register(channel < 32 ? IRQ_CHANNEL_LO_ADDRESS : IRQ_CHANNEL_HI_ADDRESS, value);
  if (value !== 32'h1 << (channel % 32))
    fail($sformatf("IRQ_CHANNEL reads %08x, only channel %0d has a correction", value, channel));
  if (dmd_host_irq !== 1'b1) fail("interrupt is low with a masked-in correction event");
  write_register(channel_address(channel, EVENT_OFFSET), EVENT_CORRECTION);
  wait_cycles(4);
  if (dmd_host_irq !== 1'b0) fail("interrupt is still high after the correction event was cleared");
endtask

// Read the status registers of one channel once the run is idle
task automatic write_channel_registers(input int channel);
  int file;
  file = $fopen({run_dir, "/registers.log"}, "w");
  if (file == 0) fail($sformatf("cannot write %s/registers.log", run_dir));
  $fdisplay(file, "# registers read once idle: address name channel value");
  log_status_registers(file, channel);
  $fclose(file);
endtask

// An announced carrier turned by a multiple of its symmetry angle between pilot blocks. The
// turn is a slip in report units of 45 degrees for 8PSK and 90 degrees otherwise.
task automatic scenario_slip_turn();
  tb_carrier carrier;
  int channel;
  int mode;
  real degrees;
  real unit;
  int slip_units;
  longint step_symbol;
  channel = plusarg_int("channel", 6);
  degrees = plusarg_real("turn", 90.0);
  unit = constellation == CONST_8PSK ? 45.0 : 90.0;
  slip_units = int'(degrees / unit) % (constellation == CONST_8PSK ? 8 : 4);
  if (slip_units < 0) slip_units += constellation == CONST_8PSK ? 8 : 4;
  carrier = make_carrier(channel, 100.0, constellation);
  carrier.slip_angle = degrees * PI / 180.0;
  step_symbol = symbol_at(carrier, plusarg_int("slip_frame", 5), 700);
  carrier.slip_symbols.push_back(step_symbol);
  mode = constellation + 1;
  write_register(channel_address(channel, EVENT_MASK_OFFSET), 32'hFFFF_FFFF);
  start_channel(channel, mode, hierarchical);
  skip_frames[channel] = ACQUISITION_FRAMES;
  $display("slip turn: %s on channel %0d turned %0.1f degrees at transmitted symbol %0d",
           constellation_name(constellation), channel, degrees, step_symbol);
  run_source(run_cycles);
  check_counts();
  check_channel_status(channel, constellation);

  // The turned frame matches nothing, every other frame must be clean
  expect_decisions(channel, 2, ser_limit, 1, 0);
  check_slip_counts(channel, 1, slip_units, 0);
  write_channel_registers(channel);
endtask

// An announced 16-QAM carrier with full decisions whose phase steps late in a payload onto a
// false lock point. The bit-accurate e3 detector of the full decision, averaged at 40 dB, falls
// below zero at 21.15 degrees and crosses upward at 22.95 (analysis.py, section falselock), so
// the basin below the point is 2 degrees wide and the loop, loud there, leaves it within a few
// hundred symbols. The step is therefore 24 degrees at position 1300, with no frequency offset
// or phase noise, which holds the loop at the point until the next pilot block resolves one
// 22.5-degree unit.
task automatic scenario_false_lock();
  tb_carrier carrier;
  int channel;
  real degrees;
  longint step_symbol;
  longint step_frame;
  int late_errors;
  int clean_frames;
  int clean_errors;
  bit corrected_seen;
  channel = plusarg_int("channel", 6);
  degrees = plusarg_real("turn", 24.0);
  step_frame = longint'(plusarg_int("slip_frame", 5));
  carrier = make_carrier(channel, 100.0, CONST_16QAM);
  carrier.slip_angle = degrees * PI / 180.0;
  carrier.freq_offset = plusarg_real("freq", 0.0);
  carrier.phase_noise_variance = plusarg_real("phase_noise", 0.0);
  step_symbol = symbol_at(carrier, int'(step_frame), plusarg_int("step_position", 1300));
  carrier.slip_symbols.push_back(step_symbol);
  write_register(channel_address(channel, EVENT_MASK_OFFSET), EVENT_CORRECTION);
  write_register(IRQ_ENABLE_ADDRESS, 32'h1);
  start_channel(channel, CONST_16QAM + 1, 0);
  skip_frames[channel] = ACQUISITION_FRAMES;
  $display("false lock: 16-QAM on channel %0d steps %0.1f degrees at transmitted symbol %0d",
           channel, degrees, step_symbol);
  run_source(run_cycles);
  check_counts();
  check_channel_status(channel, CONST_16QAM);

  // The stepped frame stays at the false lock point, every later frame is clean
  late_errors = -1;
  corrected_seen = 0;
  clean_frames = 0;
  clean_errors = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (matched_frames[channel][i] == step_frame) begin
      late_errors = matched_errors[channel][i];
      continue;
    end
    clean_frames++;
    clean_errors += matched_errors[channel][i];
    if (matched_frames[channel][i] == step_frame + 1) corrected_seen = 1;
  end
  if (late_errors < 0) $display("false lock: the stepped frame matches no transmitted frame");
  else $display("false lock: the stepped frame has %0d payload label errors", late_errors);
  $display("false lock: %0d other frames with %0d payload label errors", clean_frames,
           clean_errors);
  if (late_errors >= 0 && late_errors < plusarg_int("false_errors", 100))
    fail($sformatf(
         "channel %0d: the stepped frame has %0d payload label errors, the loop left the false lock point",
         channel,
         late_errors
         ));
  if (!corrected_seen)
    fail($sformatf(
         "channel %0d: transmitted frame %0d after the correction matches nothing",
         channel,
         step_frame + 1
         ));
  if (clean_frames < plusarg_int("frames", 2))
    fail($sformatf(
         "channel %0d: %0d clean frames checked, %0d needed",
         channel,
         clean_frames,
         plusarg_int(
             "frames", 2
         )
         ));
  else if (real'(clean_errors) > ser_limit * real'(clean_frames * PAYLOAD_LENGTH))
    fail($sformatf(
         "channel %0d: %0d payload label errors in %0d frames, over the limit %0.2e",
         channel,
         clean_errors,
         clean_frames,
         ser_limit
         ));
  if (frames_unmatched[channel] + (late_errors >= 0 ? 1 : 0) > 1)
    fail($sformatf(
         "channel %0d: %0d frames match no transmitted frame besides the stepped one",
         channel,
         frames_unmatched[channel] - (late_errors < 0 ? 1 : 0)
         ));
  check_slip_counts(channel, 0, 0, 1);
  check_correction_interrupt(channel);
  write_channel_registers(channel);
endtask
