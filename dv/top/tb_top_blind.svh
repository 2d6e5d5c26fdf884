// Blind channel scenarios

localparam logic [13:0] CLASS_COUNT_OFFSET = 14'h1C;
localparam logic [13:0] SNR_OFFSET = 14'h24;
localparam logic [31:0] EVENT_CHANGE = 32'h10;
localparam logic [31:0] EVENT_AMBIGUITY = 32'h20;

// Operating Es/N0 of each constellation in the classifier study
localparam real BLIND_OPERATING_ESN0[4] = '{10.0, 14.0, 17.0, 23.0};

// Frames of a blind channel, transmitted constellation against the reported one
int blind_confusion[4][4];
int blind_frames;
int blind_correct;
int blind_unmatched;

// Blind mode with the frequency estimate over 2^blocks_log2 pilot blocks
function automatic logic [31:0] blind_mode_word(input int blocks_log2);
  return mode_word(MODE_BLIND, 0) | (32'(blocks_log2) << 12);
endfunction

// Enable a blind channel before its carrier starts, so the commit is copied at once
task automatic start_blind_channel(input int channel, input int blocks_log2);
  start_channel(channel, MODE_BLIND, 0);
  if (blocks_log2 != 0) begin
    write_register(channel_address(channel, CFG_MODE_OFFSET), blind_mode_word(blocks_log2));
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_COMMIT);
  end
endtask

// Queue a repeating list of frame constellations after the first
function automatic void queue_frames(input tb_carrier carrier, input int constellation,
                                     input int count);
  for (int f = 0; f < count; f++) carrier.constellation_sequence.push_back(constellation);
endfunction

// Sample count of a channel at a transmitted frame position
function automatic longint sample_at(input tb_carrier carrier, input int frame, input int position);
  return 2 * symbol_at(carrier, frame, position);
endfunction

// Check the frames of a blind channel from one transmitted frame on. A frame that matches no
// transmitted frame counts as called wrong.
task automatic check_blind_frames(input int channel, input longint first_frame,
                                  input int frames_needed, input int misses_allowed,
                                  input real limit);
  int checked;
  int misses;
  int sent;
  int reported;
  int order;
  bit seen[int];
  longint frame;
  checked = 0;
  misses  = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    frame = matched_frames[channel][i];
    order = matched_order[channel][i];
    seen[order] = 1;
    if (frame < first_frame) continue;
    sent = matched_constellations[channel][i];
    reported = matched_reported[channel][i];
    $display(
        "blind: channel %0d frame %0d checked (transmitted frame %0d) sent %s, reported %s, %0d label errors",
        channel, order, frame, constellation_name(sent), constellation_name(reported),
        matched_errors[channel][i]);
    checked++;
    blind_frames++;
    blind_confusion[sent][reported]++;
    if (sent != reported) begin
      misses++;
      continue;
    end
    blind_correct++;

    // A frame called right must carry the winner on every payload beat
    if (matched_mismatches[channel][i] != 0)
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload beats not reported as %s",
           channel,
           frame,
           matched_mismatches[channel][i],
           constellation_name(
               sent
           )
           ));
    if (real'(matched_errors[channel][i]) > limit * real'(PAYLOAD_LENGTH))
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors, over the limit %0.2e",
           channel,
           frame,
           matched_errors[channel][i],
           limit
           ));
  end

  // Count the checked frames that matched nothing, placed by the symbol shift of the matched ones
  for (int n = 1; n <= frames_checked[channel]; n++) begin
    int u;
    if (seen.exists(n)) continue;
    u = n - 1;
    for (int i = 0; i < matched_order[channel].size(); i++) begin
      if (matched_order[channel][i] < n) u--;
    end
    sent = -1;
    reported = -1;
    if (u >= 0 && u < unmatched_starts[channel].size() && symbol_shift_known[channel]) begin
      sent = u_channelizer.carriers[channel].constellation_at(
          unmatched_starts[channel][u] + symbol_shift[channel] + PILOT_LENGTH);
      reported = unmatched_reported[channel][u];
    end
    $display(
        "blind: channel %0d frame %0d checked matches no transmitted frame, sent %s, reported %s",
        channel, n, sent < 0 ? "unknown" : constellation_name(sent),
        reported < 0 ? "unknown" : constellation_name(reported));
    checked++;
    blind_frames++;
    misses++;
    if (sent >= 0 && reported >= 0) blind_confusion[sent][reported]++;
    else blind_unmatched++;
  end
  $display("blind: channel %0d, %0d frames checked, %0d called wrong or unmatched", channel,
           checked, misses);
  if (checked < frames_needed)
    fail($sformatf("channel %0d: %0d frames checked, %0d needed", channel, checked, frames_needed));
  if (misses > misses_allowed)
    fail($sformatf(
         "channel %0d: %0d frames called wrong or unmatched, at most %0d allowed",
         channel,
         misses,
         misses_allowed
         ));
endtask

// Print the confusion matrix and the identification rate of the checked frames
function automatic real report_confusion();
  string line;
  real   rate;
  $display("blind: confusion matrix, rows sent, columns reported (QPSK 8PSK 16QAM 64QAM)");
  for (int sent = 0; sent < 4; sent++) begin
    line = "";
    for (int reported = 0; reported < 4; reported++)
    line = {line, $sformatf(" %5d", blind_confusion[sent][reported])};
    $display("blind:   %s%s", constellation_name(sent), line);
  end
  $display("blind:   %0d frames matched no transmitted frame and could not be placed",
           blind_unmatched);
  rate = blind_frames == 0 ? 0.0 : real'(blind_correct) / real'(blind_frames);
  $display("blind: %0d of %0d frames identified, %0.2f %%", blind_correct, blind_frames,
           100.0 * rate);
  return rate;
endfunction

// Frame lock, no slip and no loss on a blind channel
task automatic check_blind_lock(input int channel);
  logic [31:0] lock_count;
  if (slip_reports[channel] != 0)
    fail($sformatf("channel %0d: %0d slips reported, none forced", channel, slip_reports[channel]));
  if (frame_lock_drops[channel] != 0)
    fail($sformatf("channel %0d lost frame lock %0d times", channel, frame_lock_drops[channel]));
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  if (lock_count !== 32'h0)
    fail($sformatf(
         "channel %0d: LOCK_COUNT reads %08x, no slip or loss expected", channel, lock_count));
endtask

// Log the classifier registers of a channel for the comparison with the model
task automatic log_blind_registers(input int file, input int channel);
  logic [31:0] value;
  read_register(channel_address(channel, STATUS_OFFSET), value);
  $fdisplay(file, "%04x STATUS %0d %08x", channel_address(channel, STATUS_OFFSET), channel, value);
  read_register(channel_address(channel, CLASS_COUNT_OFFSET), value);
  $fdisplay(file, "%04x CLASS_COUNT %0d %08x", channel_address(channel, CLASS_COUNT_OFFSET),
            channel, value);
  read_register(channel_address(channel, EVENT_OFFSET), value);
  $fdisplay(file, "%04x EVENT %0d %08x", channel_address(channel, EVENT_OFFSET), channel, value);
  read_register(channel_address(channel, SNR_OFFSET), value);
  $fdisplay(file, "%04x SNR %0d %08x", channel_address(channel, SNR_OFFSET), channel, value);
  read_register(channel_address(channel, FREQ_OFFSET), value);
  $fdisplay(file, "%04x FREQ %0d %08x", channel_address(channel, FREQ_OFFSET), channel, value);
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), value);
  $fdisplay(file, "%04x LOCK_COUNT %0d %08x", channel_address(channel, LOCK_COUNT_OFFSET), channel,
            value);
  read_register(channel_address(channel, EVENT_MASK_OFFSET), value);
  $fdisplay(file, "%04x EVENT_MASK %0d %08x", channel_address(channel, EVENT_MASK_OFFSET), channel,
            value);
  read_register(correction_address(channel), value);
  $fdisplay(file, "%04x CORRECTION_COUNT %0d %08x", correction_address(channel), channel, value);
endtask

// Read the classifier registers of the blind channels once the run is idle
task automatic write_blind_registers(input int channels[$]);
  int file;
  file = $fopen({run_dir, "/registers.log"}, "w");
  $fdisplay(file, "# registers read once idle: address name channel value");
  foreach (channels[i]) log_blind_registers(file, channels[i]);
  $fclose(file);
endtask

// EVENT of a channel, then clear it
task automatic take_events(input int channel, output logic [31:0] events);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  write_register(channel_address(channel, EVENT_OFFSET), 32'h7F);
endtask

// Require the first frame of a blind change to be delivered and called right, and the frame
// before it to keep phase lock on every beat, so that the channel tracks across the boundary
task automatic check_switch_frames(input int channel, input longint switch_frame);
  bit delivered;
  bit preceding;
  delivered = 0;
  preceding = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (matched_frames[channel][i] == switch_frame) begin
      delivered = 1;
      $display("blind switch: channel %0d transmitted frame %0d reported as %s", channel,
               switch_frame, constellation_name(matched_reported[channel][i]));
      if (matched_reported[channel][i] != matched_constellations[channel][i])
        fail($sformatf(
             "channel %0d: transmitted frame %0d, the first of the change, reported as %s",
             channel,
             switch_frame,
             constellation_name(
                 matched_reported[channel][i]
             )
             ));
    end
    if (matched_frames[channel][i] == switch_frame - 1) begin
      preceding = 1;
      if (matched_unlocked[channel][i] != 0)
        fail($sformatf(
             "channel %0d transmitted frame %0d: %0d beats without phase lock before the change",
             channel,
             switch_frame - 1,
             matched_unlocked[channel][i]
             ));
    end
  end
  if (!delivered)
    fail($sformatf(
         "channel %0d: transmitted frame %0d, the first of the change, is not checked",
         channel,
         switch_frame
         ));
  if (!preceding)
    fail($sformatf(
         "channel %0d: transmitted frame %0d, the last before the change, is not checked",
         channel,
         switch_frame - 1
         ));
endtask

// Blind QPSK or another first constellation tracking a frequency offset, switched to 64-QAM and
// back without notice
task automatic scenario_blind_switch();
  tb_carrier carrier;
  int channel;
  int first;
  int switch_frame;
  int back_frame;
  int last_frame;
  int channels[$];
  logic [31:0] events;
  channel = plusarg_int("channel", 3);
  first = plusarg_int("from", CONST_QPSK);
  switch_frame = plusarg_int("switch_frame", 5);
  back_frame = plusarg_int("back_frame", 9);
  last_frame = plusarg_int("last_frame", 14);
  carrier = make_carrier(channel, 100.0, first);
  queue_frames(carrier, first, switch_frame - 1);
  queue_frames(carrier, CONST_64QAM, back_frame - switch_frame);
  queue_frames(carrier, first, last_frame + 20 - back_frame);
  carrier.freq_offset   = plusarg_real("freq", 0.005);
  carrier.initial_phase = plusarg_real("phase", 20.0) * PI / 180.0;
  carrier.frame_offset  = plusarg_int("frame_offset", 1300);
  start_blind_channel(channel, 0);
  skip_frames[channel]  = plusarg_int("skip", 1);
  frame_report[channel] = 1;
  $display("blind switch: channel %0d sends %s, 64-QAM from frame %0d, %s from frame %0d", channel,
           constellation_name(first), switch_frame, constellation_name(first), back_frame);
  run_source(0);

  // Clear the events of acquisition in the frame before each switch
  wait_samples(channel, sample_at(carrier, switch_frame - 1, 700));
  take_events(channel, events);
  $display("blind switch: EVENT %08x before the switch to 64-QAM", events);
  wait_samples(channel, sample_at(carrier, back_frame - 1, 700));
  take_events(channel, events);
  $display("blind switch: EVENT %08x before the switch back", events);
  if ((events & EVENT_CHANGE) == 0)
    fail($sformatf("channel %0d: no constellation change event for the switch to 64-QAM", channel));
  if ((events & EVENT_AMBIGUITY) != 0)
    fail($sformatf("channel %0d: ambiguity event at 64-QAM and %0.1f dB", channel, esn0_db));
  wait_samples(channel, sample_at(carrier, last_frame, 700));
  check_counts();
  read_register(channel_address(channel, EVENT_OFFSET), events);
  if ((events & EVENT_CHANGE) == 0)
    fail($sformatf("channel %0d: no constellation change event for the switch back", channel));
  if ((events & EVENT_AMBIGUITY) != 0)
    fail($sformatf("channel %0d: ambiguity event after the switch back", channel));
  check_channel_status(channel, first);
  check_blind_frames(channel, 0, plusarg_int("frames", 8), 0, ser_limit);
  check_blind_lock(channel);
  check_switch_frames(channel, switch_frame);
  check_switch_frames(channel, back_frame);
  void'(report_confusion());
  if (blind_confusion[CONST_64QAM][CONST_64QAM] < 2)
    fail($sformatf(
         "channel %0d: %0d 64-QAM frames identified, two needed",
         channel,
         blind_confusion[CONST_64QAM][CONST_64QAM]
         ));
  if (blind_confusion[first][first] < 2)
    fail($sformatf(
         "channel %0d: %0d %s frames identified, two needed",
         channel,
         blind_confusion[first][first],
         constellation_name(
             first
         )
         ));
  channels.push_back(channel);
  write_blind_registers(channels);
endtask

// Blind 8PSK carriers from random initial phases, one of them exactly 22.5 degrees off
task automatic scenario_blind_8psk();
  tb_carrier carrier;
  int count;
  int channels[$];
  real phases[$];
  count = plusarg_int("channels", 8);
  phases.push_back(22.5);
  phases.push_back(plusarg_real("second_phase", 67.5));
  for (int c = 0; c < count; c++) begin
    carrier = make_carrier(c, 400.0 / real'(count), CONST_8PSK);
    if (c < phases.size()) carrier.initial_phase = phases[c] * PI / 180.0;
    carrier.freq_offset = 0.0;
    start_blind_channel(c, 0);
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    $display("blind 8PSK: channel %0d starts at %0.2f degrees", c,
             carrier.initial_phase * 180.0 / PI);
    channels.push_back(c);
  end
  run_source(run_cycles);
  check_counts();
  for (int c = 0; c < count; c++) begin
    check_channel_status(c, CONST_8PSK);
    check_blind_frames(c, 0, plusarg_int("frames", 2), 0, ser_limit);
    check_blind_lock(c);
  end
  void'(report_confusion());
  write_blind_registers(channels);
endtask

// Blind channel whose frequency estimate sums four pilot blocks
task automatic scenario_blind_freq_blocks();
  tb_carrier carrier;
  int channel;
  int channels[$];
  int blocks_log2;
  logic [31:0] freq;
  channel = plusarg_int("channel", 5);
  blocks_log2 = plusarg_int("blocks_log2", 2);
  carrier = make_carrier(channel, 100.0, CONST_16QAM);
  queue_frames(carrier, CONST_QPSK, 1);
  queue_frames(carrier, CONST_64QAM, 1);
  queue_frames(carrier, CONST_8PSK, 1);
  carrier.freq_offset = plusarg_real("freq", 0.02);
  start_blind_channel(channel, blocks_log2);
  skip_frames[channel]  = plusarg_int("skip", (1 << blocks_log2) + 1);
  frame_report[channel] = 1;
  $display("blind blocks: channel %0d at a frequency offset of %0.4f, estimate over %0d blocks",
           channel, carrier.freq_offset, 1 << blocks_log2);
  run_source(run_cycles);
  check_counts();
  read_register(channel_address(channel, FREQ_OFFSET), freq);
  $display("blind blocks: FREQ %08x after the handoff", freq);
  check_channel_status(channel, -1);
  check_blind_frames(channel, 0, plusarg_int("frames", 3), 0, ser_limit);
  check_blind_lock(channel);
  void'(report_confusion());
  channels.push_back(channel);
  write_blind_registers(channels);
endtask

// Counts read in mid payload of every transmitted frame of the cycling channels
localparam int CYCLE_POLL_POSITION = 700;
localparam int CYCLE_POLL_LATEST = 1400;
longint cycle_poll_frames[NUM_CHANNELS][$];
int cycle_poll_corrections[NUM_CHANNELS][$];
int cycle_poll_ambiguous[NUM_CHANNELS][$];

// Read CORRECTION_COUNT and CLASS_COUNT of every channel once in each transmitted frame, in the
// order in which the channels reach the poll position, until the run's cycles are spent
task automatic poll_cycle_counts(input int count, input longint last_cycle);
  tb_carrier carrier;
  longint next_frame[NUM_CHANNELS];
  longint target;
  longint best_target;
  longint position;
  int best;
  logic [31:0] corrections;
  logic [31:0] classes;
  for (int c = 0; c < count; c++) begin
    carrier = u_channelizer.carriers[c];
    next_frame[c] = 0;
    while (symbol_at(carrier, int'(next_frame[c]), CYCLE_POLL_POSITION) < 0) next_frame[c]++;
  end
  forever begin
    best = -1;
    best_target = 0;
    for (int c = 0; c < count; c++) begin
      target = sample_at(u_channelizer.carriers[c], int'(next_frame[c]), CYCLE_POLL_POSITION);
      if (best < 0 || target < best_target) begin
        best = c;
        best_target = target;
      end
    end
    while (u_channelizer.accepted[best] < best_target && cycle < last_cycle) @(posedge clk);
    if (cycle >= last_cycle) break;
    read_register(correction_address(best), corrections);
    read_register(channel_address(best, CLASS_COUNT_OFFSET), classes);
    carrier  = u_channelizer.carriers[best];
    position = u_channelizer.accepted[best] / 2 - symbol_at(carrier, int'(next_frame[best]), 0);
    if (position > CYCLE_POLL_LATEST)
      fail($sformatf(
           "channel %0d: counts of frame %0d read at frame position %0d, after the poll window",
           best,
           next_frame[best],
           position
           ));
    cycle_poll_frames[best].push_back(next_frame[best]);
    cycle_poll_corrections[best].push_back(int'(corrections));
    cycle_poll_ambiguous[best].push_back(int'(classes[31:16]));
    next_frame[best]++;
  end
endtask

// A false-lock correction at the pilot block of frame f must follow a frame f - 1 that the
// classifier called wrong or ambiguous. A frame that matched no transmitted frame counts as
// called wrong.
function automatic int check_cycle_corrections(input int channel);
  longint frame;
  int corrections;
  int total;
  bit ambiguous;
  bit matched;
  bit right;
  total = 0;
  for (int i = 1; i < cycle_poll_frames[channel].size(); i++) begin
    frame = cycle_poll_frames[channel][i];
    corrections = cycle_poll_corrections[channel][i] - cycle_poll_corrections[channel][i-1];
    if (corrections == 0) continue;
    total += corrections;
    ambiguous = i >= 2 && cycle_poll_ambiguous[channel][i-1] != cycle_poll_ambiguous[channel][i-2];
    matched = 0;
    right = 0;
    for (int m = 0; m < matched_frames[channel].size(); m++) begin
      if (matched_frames[channel][m] != frame - 1) continue;
      matched = 1;
      right   = matched_reported[channel][m] == matched_constellations[channel][m];
    end
    $display(
        "blind cycle: channel %0d, %0d corrections at the pilots of transmitted frame %0d, frame %0d %s%s",
        channel, corrections, frame, frame - 1,
        !matched ? "matched no transmitted frame" : right ? "called right" : "called wrong",
        ambiguous ? " and ambiguous" : "");
    if (corrections > 1)
      fail($sformatf(
           "channel %0d: %0d corrections at the pilot block of transmitted frame %0d, one at most",
           channel,
           corrections,
           frame
           ));
    if (matched && right && !ambiguous)
      fail($sformatf(
           "channel %0d: a false-lock correction at transmitted frame %0d after frame %0d was called right",
           channel,
           frame,
           frame - 1
           ));
  end
  return total;
endfunction

// Blind channels cycling through every constellation at its operating Es/N0
// Detectors e1, e2, e4 and e5
localparam int OTHER_DETECTORS[4] = '{0, 1, 3, 4};

task automatic scenario_blind_cycle();
  tb_carrier carrier;
  int count;
  int channels[$];
  int corrections;
  real rate;
  real rate_limit;
  longint last_cycle;
  count = plusarg_int("channels", 8);
  rate_limit = plusarg_real("rate_limit", 0.964);
  for (int c = 0; c < count; c++) begin
    carrier = make_carrier(c, 400.0 / real'(count), CONST_QPSK);
    for (int k = 1; k < 4; k++) carrier.constellation_sequence.push_back(k);
    foreach (BLIND_OPERATING_ESN0[k])
    carrier.esn0_sequence.push_back(BLIND_OPERATING_ESN0[k] + plusarg_real("esn0_offset", 0.0));

    // Give the channels the detectors other than e3 in turn when asked
    if (plusarg_int("other_detectors", 0) != 0)
      start_channel_word(c, (blind_mode_word(0) & ~32'h70) | (32'(OTHER_DETECTORS[c%4]) << 4));
    else start_blind_channel(c, 0);
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    channels.push_back(c);
  end
  $display("blind cycle: %0d channels, QPSK at 10 dB, 8PSK at 14, 16-QAM at 17, 64-QAM at 23",
           count);
  last_cycle = cycle + run_cycles;
  run_source(0);
  poll_cycle_counts(count, last_cycle);
  while (cycle < last_cycle) @(posedge clk);
  check_counts();
  corrections = 0;
  for (int c = 0; c < count; c++) begin
    check_blind_frames(c, 0, plusarg_int("frames", 4), count * 100, plusarg_real("ser", 2.0e-2));
    check_blind_lock(c);
    corrections += check_cycle_corrections(c);
  end
  $display("blind cycle: %0d false-lock corrections in all", corrections);
  rate = report_confusion();
  for (int k = 0; k < 4; k++) begin
    int row;
    row = 0;
    for (int r = 0; r < 4; r++) row += blind_confusion[k][r];
    if (row == 0) fail($sformatf("no %s frame was checked", constellation_name(k)));
  end
  if (rate < rate_limit)
    fail($sformatf(
         "%0.2f %% of the frames identified, under the %0.2f %% of the classifier study",
         100.0 * rate,
         100.0 * rate_limit
         ));
  write_blind_registers(channels);
endtask

// Require a channel's checked frames to cover a span of transmitted frames
task automatic check_frames_cover(input int channel, input int first, input int last);
  bit seen[longint];
  foreach (matched_frames[channel][i]) seen[matched_frames[channel][i]] = 1;
  for (int f = first; f <= last; f++) begin
    if (!seen.exists(longint'(f)))
      fail($sformatf(
           "channel %0d: transmitted frame %0d was not delivered as a matching frame", channel, f));
  end
endtask

// One frame's payload at low Es/N0 ends without a winner and keeps the previous constellation
task automatic scenario_blind_ambiguous();
  tb_carrier carrier;
  int channel;
  int low_frame;
  int kept;
  bit class_checks;
  int channels[$];
  logic [31:0] events;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  channel      = plusarg_int("channel", 2);
  low_frame    = plusarg_int("low_frame", 4);
  kept         = plusarg_int("blind_constellation", CONST_16QAM);
  class_checks = plusarg_int("class_checks", 1) != 0;
  carrier      = make_carrier(channel, 100.0, kept);
  queue_frames(carrier, kept, low_frame - 1);
  queue_frames(carrier, CONST_QPSK, 1);
  queue_frames(carrier, kept, 30);
  carrier.payload_esn0_frame = longint'(low_frame);
  carrier.payload_esn0_db = plusarg_real("low_esn0", 0.0);
  carrier.window_turn = plusarg_real("low_turn", 0.0) * PI / 180.0;
  start_blind_channel(channel, 0);
  skip_frames[channel]  = plusarg_int("skip", 1);
  frame_report[channel] = 1;
  $display(
      "blind ambiguity: channel %0d sends %s, frame %0d QPSK at %0.1f dB, window turned %0.1f degrees",
      channel, constellation_name(kept), low_frame, carrier.payload_esn0_db,
      carrier.window_turn * 180.0 / PI);
  run_source(0);

  // Clear the events of acquisition before the low frame
  wait_samples(channel, sample_at(carrier, low_frame - 1, 700));
  take_events(channel, events);
  read_register(channel_address(channel, CLASS_COUNT_OFFSET), count_before);
  $display("blind ambiguity: EVENT %08x and CLASS_COUNT %08x before the low frame", events,
           count_before);
  wait_samples(channel, sample_at(carrier, low_frame, 700));
  take_events(channel, events);
  read_register(channel_address(channel, CLASS_COUNT_OFFSET), count_after);
  read_register(channel_address(channel, STATUS_OFFSET), status);
  $display("blind ambiguity: EVENT %08x, CLASS_COUNT %08x and STATUS %08x in the low frame",
           events, count_after, status);

  // Expect the classifier to keep the constellation through the low frame
  if (class_checks) begin
    if ((events & EVENT_AMBIGUITY) == 0)
      fail($sformatf("channel %0d: no ambiguity event in the low frame", channel));
    if ((events & EVENT_CHANGE) != 0)
      fail($sformatf("channel %0d: a constellation change without a winner", channel));
    if (count_after == count_before)
      fail($sformatf(
           "channel %0d: CLASS_COUNT stays %08x through an ambiguous frame", channel, count_after));
    if (int'(status[4:3]) != kept)
      fail($sformatf(
           "channel %0d: STATUS %08x reports %s in the low frame, %s kept expected",
           channel,
           status,
           constellation_name(
               int'(status[4:3])
           ),
           constellation_name(
               kept
           )
           ));
  end
  wait_samples(channel, sample_at(carrier, low_frame + plusarg_int("frames_after", 4), 700));
  check_counts();
  check_channel_status(channel, kept);

  // The low frame rarely matches its labels, and if it does it must have kept its constellation
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (class_checks && matched_frames[channel][i] == longint'(low_frame) &&
        matched_reported[channel][i] != kept)
      fail($sformatf(
           "channel %0d low frame %0d reported as %s, %s kept expected",
           channel,
           low_frame,
           constellation_name(
               matched_reported[channel][i]
           ),
           constellation_name(
               kept
           )
           ));
  end

  // The low frame counts as called wrong, and so may the next, which starts from the phase that
  // the kept decisions left at low Es/N0, unless the case allows only the low frame
  check_blind_frames(channel, 0, plusarg_int("frames", 6), plusarg_int("misses", 2), ser_limit);

  // Expect the frames after the low one delivered, with no slip or loss, once the gain recovers
  if (plusarg_int("recovery_checks", 0) != 0) begin
    check_frames_cover(channel, low_frame + 1, low_frame + plusarg_int("frames_after", 4) - 1);
    check_blind_lock(channel);
  end
  void'(report_confusion());
  channels.push_back(channel);
  write_blind_registers(channels);
endtask

// Check every frame of an announced channel from its first checked one
task automatic check_announced_frames(input int channel, input int frames_needed, input real limit);
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    $display(
        "level step: channel %0d transmitted frame %0d, %0d label errors, %0d beats without phase lock",
        channel, matched_frames[channel][i], matched_errors[channel][i],
        matched_unlocked[channel][i]);
    if (real'(matched_errors[channel][i]) > limit * real'(PAYLOAD_LENGTH))
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors, over the limit %0.2e",
           channel,
           matched_frames[channel][i],
           matched_errors[channel][i],
           limit
           ));
    if (matched_reported[channel][i] != matched_constellations[channel][i])
      fail($sformatf(
           "channel %0d transmitted frame %0d reported as %s",
           channel,
           matched_frames[channel][i],
           constellation_name(
               matched_reported[channel][i]
           )
           ));
  end
  if (frames_unmatched[channel] != 0)
    fail($sformatf(
         "channel %0d: %0d frames match no transmitted frame", channel, frames_unmatched[channel]));
  if (matched_frames[channel].size() < frames_needed)
    fail($sformatf(
         "channel %0d: %0d frames checked, %0d needed",
         channel,
         matched_frames[channel].size(),
         frames_needed
         ));
endtask

// Carrier level stepped at a frame boundary on a blind and an announced 16-QAM channel
task automatic scenario_level_step();
  tb_carrier blind_carrier;
  tb_carrier announced_carrier;
  int blind;
  int announced;
  int step_frame;
  int frames_after;
  real step_db;
  int channels[$];
  blind                              = plusarg_int("channel", 2);
  announced                          = plusarg_int("announced_channel", 3);
  step_frame                         = plusarg_int("level_frame", 4);
  step_db                            = plusarg_real("level_db", 6.0);
  frames_after                       = plusarg_int("frames_after", 2);

  // Step both carriers at their own frame boundary
  blind_carrier                      = make_carrier(blind, 100.0, CONST_16QAM);
  announced_carrier                  = make_carrier(announced, 100.0, CONST_16QAM);
  blind_carrier.level_step_frame     = longint'(step_frame);
  blind_carrier.level_step_db        = step_db;
  announced_carrier.level_step_frame = longint'(step_frame);
  announced_carrier.level_step_db    = step_db;
  start_blind_channel(blind, 0);
  start_channel(announced, CONST_16QAM + 1, 1);
  skip_frames[blind] = plusarg_int("skip", 1);
  skip_frames[announced] = ACQUISITION_FRAMES;
  frame_report[blind] = 1;
  frame_report[announced] = 1;
  $display(
      "level step: channels %0d (blind) and %0d (16-QAM) at amplitude %0.3f, stepped by %0.1f dB from frame %0d",
      blind, announced, amplitude, step_db, step_frame);
  run_source(0);
  wait_samples(blind, sample_at(blind_carrier, step_frame + frames_after, 700));
  wait_samples(announced, sample_at(announced_carrier, step_frame + frames_after, 700));
  check_counts();

  // Expect every frame from the step on to be delivered clean, with no slip or loss
  check_channel_status(blind, CONST_16QAM);
  check_channel_status(announced, CONST_16QAM);
  check_blind_frames(blind, 0, plusarg_int("frames", frames_after), 0, ser_limit);
  check_announced_frames(announced, plusarg_int("frames", frames_after), ser_limit);
  check_frames_cover(blind, step_frame, step_frame + frames_after - 1);
  check_frames_cover(announced, step_frame, step_frame + frames_after - 1);
  check_blind_lock(blind);
  check_blind_lock(announced);
  void'(report_confusion());
  channels.push_back(blind);
  channels.push_back(announced);
  write_blind_registers(channels);
endtask

// Blind channel 9 alone or among 63 channels that change constellation and are reconfigured
task automatic scenario_blind_isolation();
  tb_carrier carrier;
  int channel;
  int shared;
  longint samples;
  int channels[$];
  channel = 9;
  shared  = plusarg_int("shared", 0);
  samples = longint'(plusarg_int("samples", 9 * 2 * FRAME_LENGTH));
  carrier = make_carrier(channel, plusarg_real("rate", 100.0), CONST_16QAM);
  queue_frames(carrier, CONST_QPSK, 1);
  queue_frames(carrier, CONST_64QAM, 1);
  queue_frames(carrier, CONST_8PSK, 1);
  u_channelizer.schedule.limit(channel, samples);
  start_blind_channel(channel, 0);
  skip_frames[channel]  = plusarg_int("skip", 1);
  frame_report[channel] = 1;
  if (shared != 0) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c == channel) continue;
      carrier = make_carrier(c, fill_rate(100.0, NUM_CHANNELS - 1), c % 4);
      carrier.random_constellations = 15;
      if (c % 3 == 0) start_blind_channel(c, 0);
      else start_channel(c, c % 4 + 1, (c % 4) >= 2 ? 1 : 0);
    end
  end
  u_channelizer.running = 1;
  if (shared != 0) begin
    fork
      reconfigure_others(channel);
    join_none
  end
  wait_samples(channel, samples);
  background_stop = 1;
  $display("blind isolation: channel %0d took %0d samples, %0d reconfigurations of other channels",
           channel, u_channelizer.accepted[channel], background_actions);
  wait_cycles(1000);
  check_counts();
  check_blind_frames(channel, 0, plusarg_int("frames", 4), 0, ser_limit);
  check_blind_lock(channel);
  channels.push_back(channel);
  write_blind_registers(channels);
endtask

// Blind mode with the detector e(detector + 1)
function automatic logic [31:0] blind_detector_word(input int detector);
  return (blind_mode_word(0) & ~32'h70) | (32'(detector) << 4);
endfunction

// Matched frames of a channel that were sent and reported in one constellation
function automatic int frames_called(input int channel, input int constellation_sent);
  int count;
  count = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (matched_constellations[channel][i] == constellation_sent &&
        matched_reported[channel][i] == constellation_sent)
      count++;
  end
  return count;
endfunction

// Phase lock on every beat of the matched frames after a channel's first checked one, except in
// the transmitted frames from one to another, over the last matched frame and in STATUS at the end
task automatic check_blind_phase_lock(input int channel, input longint except_from,
                                      input longint except_to);
  logic [31:0] status;
  int last;
  longint frame;
  last = matched_frames[channel].size() - 1;
  for (int i = 1; i <= last; i++) begin
    frame = matched_frames[channel][i];
    if ((frame >= except_from && frame <= except_to) || matched_unlocked[channel][i] == 0) continue;
    fail($sformatf(
         "channel %0d transmitted frame %0d: %0d beats without phase lock",
         channel,
         matched_frames[channel][i],
         matched_unlocked[channel][i]
         ));
  end
  if (last < 0) fail($sformatf("channel %0d: no matched frame to judge the phase lock", channel));
  else if (matched_unlocked[channel][last] != 0)
    fail($sformatf(
         "channel %0d: %0d beats without phase lock in its last matched frame %0d",
         channel,
         matched_unlocked[channel][last],
         matched_frames[channel][last]
         ));
  read_register(channel_address(channel, STATUS_OFFSET), status);
  $display("blind phase lock: channel %0d STATUS %08x at the end", channel, status);
  if (status[2] !== 1'b1)
    fail($sformatf("channel %0d: STATUS %08x shows no phase lock at the end", channel, status));
endtask

// Number of detectors, e1 to e5, one blind channel each
localparam int BLIND_DETECTORS = 5;

// Read and clear EVENT of every detector channel at one frame position, earliest channel first
task automatic take_detector_events(input int frame, input int position,
                                    output logic [31:0] events[BLIND_DETECTORS]);
  bit taken[BLIND_DETECTORS];
  int best;
  longint target;
  longint best_target;
  for (int c = 0; c < BLIND_DETECTORS; c++) taken[c] = 0;
  for (int k = 0; k < BLIND_DETECTORS; k++) begin
    best = -1;
    best_target = 0;
    for (int c = 0; c < BLIND_DETECTORS; c++) begin
      if (taken[c]) continue;
      target = sample_at(u_channelizer.carriers[c], frame, position);
      if (best < 0 || target < best_target) begin
        best = c;
        best_target = target;
      end
    end
    wait_samples(best, best_target);
    take_events(best, events[best]);
    taken[best] = 1;
    $display("blind detectors: channel %0d EVENT %08x at position %0d of frame %0d", best,
             events[best], position, frame);
  end
endtask

// Blind channels with the detectors e1 to e5, tracking QPSK and switched to 64-QAM at a frame
// boundary without notice
task automatic scenario_blind_detector_switch();
  tb_carrier carrier;
  int switch_frame;
  int last_frame;
  int channels[$];
  logic [31:0] taken[BLIND_DETECTORS];
  logic [31:0] events;
  switch_frame = plusarg_int("switch_frame", 5);
  last_frame   = plusarg_int("last_frame", 8);
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    carrier = make_carrier(c, 400.0 / real'(BLIND_DETECTORS), CONST_QPSK);
    queue_frames(carrier, CONST_QPSK, switch_frame - 1);
    queue_frames(carrier, CONST_64QAM, last_frame + 20 - switch_frame);
    carrier.freq_offset  = (c % 2 == 0 ? 1.0 : -1.0) * plusarg_real("freq", 0.005);
    carrier.frame_offset = 1300 - 150 * c;
    start_channel_word(c, blind_detector_word(c));
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    channels.push_back(c);
    $display(
        "blind detector switch: channel %0d with e%0d sends QPSK, 64-QAM from frame %0d, at %0.1f dB, frequency offset %0.4f",
        c, c + 1, switch_frame, carrier.esn0_db, carrier.freq_offset);
  end
  run_source(0);

  // Clear the events of acquisition in the frame before the switch
  take_detector_events(switch_frame - 1, 700, taken);

  // Run every channel to the last frame
  for (int c = 0; c < BLIND_DETECTORS; c++)
    wait_samples(c, sample_at(u_channelizer.carriers[c], last_frame, 700));
  check_counts();
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    read_register(channel_address(c, EVENT_OFFSET), events);
    $display("blind detector switch: channel %0d EVENT %08x after the switch", c, events);
    if ((events & EVENT_CHANGE) == 0)
      fail($sformatf("channel %0d: no constellation change event for the switch to 64-QAM", c));
    if ((events & EVENT_AMBIGUITY) != 0)
      fail($sformatf("channel %0d: ambiguity event at %0.1f dB", c, esn0_db));
    check_channel_status(c, CONST_64QAM);
    check_blind_frames(c, 0, plusarg_int("frames", 5), 0, ser_limit);
    check_blind_lock(c);
    check_blind_phase_lock(c, longint'(switch_frame), longint'(switch_frame));
    if (frames_called(c, CONST_QPSK) < 2)
      fail($sformatf(
           "channel %0d: %0d QPSK frames identified, two needed", c, frames_called(c, CONST_QPSK)));
    if (frames_called(c, CONST_64QAM) < 2)
      fail($sformatf(
           "channel %0d: %0d 64-QAM frames identified, two needed", c, frames_called(c, CONST_64QAM)
           ));
  end
  void'(report_confusion());
  write_blind_registers(channels);
endtask

// Blind channels with the detectors e1 to e5, each carrier starting at the hang-up point of the
// QPSK decision that a blind channel tracks with until its first winner
task automatic scenario_blind_hangup();
  tb_carrier carrier;
  int channels[$];
  logic [31:0] events;
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    carrier = make_carrier(c, 400.0 / real'(BLIND_DETECTORS), constellation);
    carrier.freq_offset = 0.0;
    carrier.phase_noise_variance = plusarg_real("phase_noise", 0.0);
    carrier.initial_phase = plusarg_real("phase", 45.0) * PI / 180.0;
    start_channel_word(c, blind_detector_word(c));
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    channels.push_back(c);
    $display("blind hang-up: channel %0d with e%0d sends %s at %0.1f dB from %0.2f degrees", c,
             c + 1, constellation_name(constellation), carrier.esn0_db,
             carrier.initial_phase * 180.0 / PI);
  end
  run_source(run_cycles);
  check_counts();
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    read_register(channel_address(c, EVENT_OFFSET), events);
    $display("blind hang-up: channel %0d EVENT %08x at the end", c, events);
    if ((events & (EVENT_CHANGE | EVENT_AMBIGUITY)) != 0)
      fail($sformatf(
           "channel %0d: EVENT %08x, no constellation change or ambiguity expected", c, events));
    check_channel_status(c, constellation);
    check_blind_frames(c, 0, plusarg_int("frames", 3), 0, ser_limit);
    check_blind_lock(c);
    check_blind_phase_lock(c, -1, -1);
  end
  void'(report_confusion());
  write_blind_registers(channels);
endtask

// Blind channels with the detectors e1 to e5 on 16-QAM, whose carriers turn to 64-QAM with the
// window of the first 64-QAM frame turned so that its verdict is ambiguous. That frame keeps the
// stored 16-QAM, and the next one must call 64-QAM.
task automatic scenario_blind_stale();
  tb_carrier carrier;
  int stale_frame;
  int last_frame;
  int channels[$];
  logic [31:0] events[BLIND_DETECTORS];
  stale_frame = plusarg_int("stale_frame", 4);
  last_frame  = plusarg_int("last_frame", 7);
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    carrier = make_carrier(c, 400.0 / real'(BLIND_DETECTORS), CONST_16QAM);
    queue_frames(carrier, CONST_16QAM, stale_frame - 1);
    queue_frames(carrier, CONST_64QAM, last_frame + 20 - stale_frame);
    carrier.payload_esn0_frame = longint'(stale_frame);
    carrier.payload_esn0_db = esn0_db;
    carrier.window_turn = plusarg_real("turn", -9.0) * PI / 180.0;
    carrier.frame_offset = 1300 - 150 * c;
    start_channel_word(c, blind_detector_word(c));
    skip_frames[c]  = plusarg_int("skip", 1);
    frame_report[c] = 1;
    channels.push_back(c);
    $display(
        "blind stale: channel %0d with e%0d sends 16-QAM, 64-QAM from frame %0d with its window turned %0.1f degrees, at %0.1f dB",
        c, c + 1, stale_frame, carrier.window_turn * 180.0 / PI, carrier.esn0_db);
  end
  run_source(0);

  // Expect the turned window to end ambiguous and keep 16-QAM
  take_detector_events(stale_frame - 1, 700, events);
  take_detector_events(stale_frame, 700, events);
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    if ((events[c] & EVENT_AMBIGUITY) == 0)
      fail($sformatf("channel %0d: no ambiguity event in the turned frame", c));
    if ((events[c] & EVENT_CHANGE) != 0)
      fail($sformatf("channel %0d: a constellation change in the turned frame", c));
  end
  for (int c = 0; c < BLIND_DETECTORS; c++)
    wait_samples(c, sample_at(u_channelizer.carriers[c], last_frame, 700));
  check_counts();
  for (int c = 0; c < BLIND_DETECTORS; c++) begin
    read_register(channel_address(c, EVENT_OFFSET), events[c]);
    $display("blind stale: channel %0d EVENT %08x at the end", c, events[c]);
    if ((events[c] & EVENT_CHANGE) == 0)
      fail($sformatf("channel %0d: no constellation change to 64-QAM after the turned frame", c));
    if ((events[c] & EVENT_AMBIGUITY) != 0)
      fail($sformatf("channel %0d: an ambiguity event after the turned frame", c));
    check_channel_status(c, CONST_64QAM);

    // The turned frame is demapped as 16-QAM and counts as called wrong
    for (int i = 0; i < matched_frames[c].size(); i++) begin
      if (matched_frames[c][i] == longint'(stale_frame) && matched_reported[c][i] != CONST_16QAM)
        fail($sformatf(
             "channel %0d turned frame %0d reported as %s, 16-QAM kept expected",
             c,
             stale_frame,
             constellation_name(
                 matched_reported[c][i]
             )
             ));
    end
    check_blind_frames(c, 0, plusarg_int("frames", 4), 1, ser_limit);
    check_blind_lock(c);
    check_blind_phase_lock(c, longint'(stale_frame), longint'(stale_frame + 1));
    if (frames_called(c, CONST_64QAM) < 2)
      fail($sformatf(
           "channel %0d: %0d 64-QAM frames identified after the turned frame, two needed",
           c,
           frames_called(
               c, CONST_64QAM
           )
           ));
  end
  void'(report_confusion());
  write_blind_registers(channels);
endtask
