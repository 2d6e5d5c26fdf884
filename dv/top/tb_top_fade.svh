// Frequency handoff under imbalance and across a faded carrier

// Channels of both scenarios, each at the same rate
localparam int FADE_CHANNELS = 6;

// Label errors a payload may have within a symbol error rate
function automatic int fade_errors_allowed(input real limit);
  return int'($floor(limit * real'(PAYLOAD_LENGTH)));
endfunction

// First transmitted frame of a channel decided within a label error count, or -1
function automatic longint fade_first_right(input int channel, input int errors_allowed);
  foreach (matched_frames[channel][i]) begin
    if (matched_errors[channel][i] <= errors_allowed) return matched_frames[channel][i];
  end
  return -1;
endfunction

// Check every locked frame of a channel from a transmitted frame on. A frame that matches no
// transmitted frame fails, placed by the symbol shift of the matched ones.
function automatic void fade_check_frames(input int channel, input longint first_frame,
                                          input int errors_allowed, input int frames_needed);
  tb_carrier carrier;
  longint frame;
  int checked;
  int worst;
  int total;
  int unmatched;
  int unplaced;
  string placed;
  carrier = u_channelizer.carriers[channel];
  checked = 0;
  worst   = 0;
  total   = 0;
  foreach (matched_frames[channel][i]) begin
    frame = matched_frames[channel][i];
    if (frame < first_frame) continue;
    checked++;
    total += matched_errors[channel][i];
    if (matched_errors[channel][i] > worst) worst = matched_errors[channel][i];
    if (matched_errors[channel][i] > errors_allowed)
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors, %0d allowed",
           channel,
           frame,
           matched_errors[channel][i],
           errors_allowed
           ));
  end

  // Place the unmatched frames, and fail those from the first frame on or that cannot be placed
  unmatched = 0;
  unplaced = 0;
  placed = "";
  foreach (unmatched_starts[channel][u]) begin
    frame = -1;
    if (symbol_shift_known[channel])
      frame = carrier.frame_number(unmatched_starts[channel][u] + symbol_shift[channel]);
    if (frame >= 0 && frame < first_frame) continue;
    checked++;
    unmatched++;
    if (frame < 0) unplaced++;
    else placed = {placed, placed == "" ? "" : " ", $sformatf("%0d", frame)};
  end
  if (unmatched > 0)
    fail($sformatf(
         "channel %0d: %0d locked frames from transmitted frame %0d on match no transmitted frame (placed at transmitted frames [%s], %0d without a matched frame to place them by)",
         channel,
         unmatched,
         first_frame,
         placed,
         unplaced
         ));
  $display(
      "fade: channel %0d, %0d frames checked from transmitted frame %0d on, %0d unmatched, %0d payload label errors in the matched ones, at most %0d in a frame",
      channel, checked, first_frame, unmatched, total, worst);
  if (checked < frames_needed)
    fail($sformatf(
         "channel %0d: %0d frames checked from transmitted frame %0d on, %0d needed",
         channel,
         checked,
         first_frame,
         frames_needed
         ));
endfunction

// Frame lock kept, and no slip or false-lock correction when asked
task automatic fade_expect_steady(input int channel, input bit steps_judged);
  logic [31:0] lock_count;
  logic [31:0] correction_count;
  logic [31:0] events;
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), correction_count);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  $display(
      "fade: channel %0d LOCK_COUNT %08x, CORRECTION_COUNT %08x, EVENT %08x, %0d frame lock losses and %0d slip reports on the output",
      channel, lock_count, correction_count, events, frame_lock_drops[channel],
      slip_reports[channel]);
  if (frame_lock_drops[channel] != 0 || lock_count[31:16] != 0 || (events & EVENT_FRAME_LOST) != 0)
    fail($sformatf(
         "channel %0d: frame lock lost (%0d losses on the output, LOCK_COUNT %08x, EVENT %08x)",
         channel,
         frame_lock_drops[channel],
         lock_count,
         events
         ));
  if (!steps_judged) return;
  if (slip_reports[channel] != 0 || lock_count[15:0] != 0 || (events & EVENT_SLIP) != 0)
    fail($sformatf(
         "channel %0d: %0d slip reports, LOCK_COUNT %08x and EVENT %08x, no slip expected",
         channel,
         slip_reports[channel],
         lock_count,
         events
         ));
  if (correction_count != 0 || (events & EVENT_CORRECTION) != 0)
    fail($sformatf(
         "channel %0d: CORRECTION_COUNT %08x and EVENT %08x, no false-lock correction expected",
         channel,
         correction_count,
         events
         ));
endtask

// Print FREQ and GAIN of every channel at a set spacing until the run ends
task automatic fade_poll(input longint end_cycle, input longint every);
  logic [31:0] freq;
  logic [31:0] gain;
  tb_carrier carrier;
  longint symbol;
  while (cycle + every < end_cycle) begin
    wait_cycles(every);
    for (int c = 0; c < FADE_CHANNELS; c++) begin
      carrier = u_channelizer.carriers[c];
      symbol  = u_channelizer.accepted[c] / 2;
      read_register(channel_address(c, FREQ_OFFSET), freq);
      read_register(channel_address(c, GAIN_OFFSET), gain);
      $display(
          "fade: channel %0d near frame %0d position %0d, FREQ %0d (%0.6f cycle a symbol), GAIN %0d",
          c, carrier.frame_number(symbol), carrier.frame_position(symbol), $signed(freq),
          real'($signed(freq)) / 2147483648.0, gain[15:0]);
    end
  end
  while (cycle < end_cycle) @(posedge clk);
endtask

// Write the status registers of the channels once idle, for the comparison with the model
task automatic fade_write_registers(input bit coefficients);
  int file;
  logic [31:0] word;
  file = $fopen({run_dir, "/registers.log"}, "w");
  if (file == 0) fail($sformatf("cannot write %s/registers.log", run_dir));
  $fdisplay(file, "# registers read once idle: address name channel value");
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    log_status_registers(file, c);
    if (coefficients) begin
      read_coefficient(c, word);
      $fdisplay(file, "%04x IQ_COEFF %0d %08x", iq_coeff_address(c), c, word);
    end
  end
  $fclose(file);
endtask

// Announced 64-QAM at 27 dB without frequency offset, with the modulator's imbalance and the
// corrector at rate code 0, the frequency estimate over one block on even channels and four on
// odd ones. A channel decided right must stay so through the handoff and after it.
task automatic scenario_fade_image();
  tb_carrier carrier;
  int blocks_log2;
  int errors_allowed;
  longint first_right;
  logic [31:0] mode;
  errors_allowed = fade_errors_allowed(ser_limit);
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    carrier = make_carrier(c, plusarg_real("rate", 64.0), CONST_64QAM);
    carrier.freq_offset = 0.0;
    blocks_log2 = c % 2 == 0 ? 0 : 2;
    mode = mode_word(CONST_64QAM + 1, hierarchical) | iq_mode_bits(1, 0, 0) |
        (32'(blocks_log2) << 12);
    start_channel_word(c, mode);
    frame_report[c] = 1;
    $display(
        "fade image: channel %0d 64-QAM at %0.1f dB, imbalance %s, carrier phase %0.1f degrees, frame offset %0d, CFG_MODE %08x (B = %0d)",
        c, carrier.esn0_db, iq_setting(carrier), carrier.initial_phase * 180.0 / PI,
        carrier.frame_offset, mode, 1 << blocks_log2);
  end
  u_channelizer.running = 1;
  fade_poll(run_cycles, longint'(plusarg_int("poll_cycles", 10000)));
  check_counts();

  // Judge every frame after the first one decided right
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    first_right = fade_first_right(c, errors_allowed);
    $display(
        "fade image: channel %0d first decided within %0d label errors in transmitted frame %0d",
        c, errors_allowed, first_right);
    if (first_right < 0) fail($sformatf("channel %0d: no frame decided within the limit", c));
    else fade_check_frames(c, first_right + 1, errors_allowed, plusarg_int("frames", 8));
    fade_expect_steady(c, 1);
  end
  fade_write_registers(1);
endtask

// Announced QPSK at 18 dB and hierarchical 16-QAM at 24 dB, whose carriers are absent for the
// whole of one frame after the block of frame lock while their noise goes on. The estimate
// must not be taken from the missed block, and every channel must come back.
task automatic scenario_fade_block();
  tb_carrier carrier;
  int constellation_of[FADE_CHANNELS];
  int fade_frame;
  int first_frame;
  longint first;
  logic [31:0] events;
  logic [31:0] status;
  fade_frame  = plusarg_int("fade_frame", 2);
  first_frame = plusarg_int("first_frame", fade_frame + 2);
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    constellation_of[c] = c % 2 == 0 ? CONST_QPSK : CONST_16QAM;
    carrier = make_carrier(c, plusarg_real("rate", 64.0), constellation_of[c]);
    carrier.esn0_db = constellation_of[c] == CONST_QPSK ? plusarg_real("esn0_qpsk", 18.0) :
        plusarg_real("esn0_16qam", 24.0);
    carrier.frame_offset = plusarg_int("frame_offset", 1200);

    // Mute the symbols of the whole frame, from the sample at the peak of its first symbol
    first = symbol_at(carrier, fade_frame, 0);
    carrier.mute_sample = longint'($floor(2.0 * (real'(first - PULSE_SPAN) - carrier.timing_offset) /
                                          (1.0 + carrier.clock_offset_ppm * 1.0e-6)));
    carrier.mute_length =
        longint'($ceil(2.0 * real'(FRAME_LENGTH) / (1.0 + carrier.clock_offset_ppm * 1.0e-6)));
    carrier.mute_keeps_noise = 1;
    start_channel(c, constellation_of[c] + 1, constellation_of[c] == CONST_16QAM ? 1 : 0);
    frame_report[c] = 1;
    $display(
        "fade block: channel %0d %s at %0.1f dB, offset %0.6f cycle a symbol, carrier phase %0.1f degrees, carrier absent from sample %0d for %0d samples (frame %0d)",
        c, constellation_name(constellation_of[c]), carrier.esn0_db, carrier.freq_offset,
        carrier.initial_phase * 180.0 / PI, carrier.mute_sample, carrier.mute_length, fade_frame);
  end
  run_source(0);

  // Expect frame lock from the block of the frame before the fade
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    wait_samples(c, sample_at(u_channelizer.carriers[c], fade_frame - 1, 1000));
    read_register(channel_address(c, EVENT_OFFSET), events);
    read_register(channel_address(c, STATUS_OFFSET), status);
    $display("fade block: channel %0d at frame %0d position 1000, EVENT %08x, STATUS %08x", c,
             fade_frame - 1, events, status);
    if ((events & EVENT_FRAME_LOCK) == 0 || status[1] !== 1'b1)
      fail($sformatf(
           "channel %0d: no frame lock in frame %0d, so its block did not bring it",
           c,
           fade_frame - 1
           ));
  end
  fade_poll(run_cycles, longint'(plusarg_int("poll_cycles", 10000)));
  check_counts();

  // Expect the offset in FREQ and clean payloads once the carrier is back
  for (int c = 0; c < FADE_CHANNELS; c++) begin
    check_channel_status(c, constellation_of[c]);
    fade_check_frames(c, first_frame, fade_errors_allowed(ser_limit), plusarg_int("frames", 4));
    fade_expect_steady(c, 0);
  end
  fade_write_registers(0);
endtask

task automatic scenario_fade();
  if (test_name == "fade_image") scenario_fade_image();
  else scenario_fade_block();
endtask
