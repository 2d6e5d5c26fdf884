// Frequency handoff scenarios

localparam int HANDOFF_POLL_POSITION = 700;
localparam int HANDOFF_POLL_LATEST = 1400;
localparam real FREQ_UNIT = 2147483648.0;

// Register reads at the poll position of every transmitted frame, one entry a poll
longint handoff_poll_frames[NUM_CHANNELS][$];
logic [31:0] handoff_poll_status[NUM_CHANNELS][$];
logic [31:0] handoff_poll_freq[NUM_CHANNELS][$];
logic [31:0] handoff_poll_events[NUM_CHANNELS][$];
logic [31:0] handoff_poll_lock_counts[NUM_CHANNELS][$];
logic [31:0] handoff_poll_corrections[NUM_CHANNELS][$];
int handoff_poll_slip_reports[NUM_CHANNELS][$];

function automatic real freq_value(input logic [31:0] word);
  return real'($signed(word)) / FREQ_UNIT;
endfunction

// Parse a comma-separated list of hexadecimal register words
function automatic void parse_words(input string text, ref int words[$]);
  int start;
  int value;
  words.delete();
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > start && $sscanf(text.substr(start, i - 1), "%h", value) == 1) words.push_back(value);
      else fail($sformatf("cannot read the word list '%s'", text));
      start = i + 1;
    end
  end
endfunction

// Read the status of a channel at a poll, clearing the events it saw
task automatic handoff_poll(input int channel, input longint frame);
  logic [31:0] status;
  logic [31:0] freq;
  logic [31:0] events;
  logic [31:0] lock_count;
  logic [31:0] corrections;
  read_register(channel_address(channel, STATUS_OFFSET), status);
  read_register(channel_address(channel, FREQ_OFFSET), freq);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  if (events != 0) write_register(channel_address(channel, EVENT_OFFSET), events);
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), corrections);
  handoff_poll_frames[channel].push_back(frame);
  handoff_poll_status[channel].push_back(status);
  handoff_poll_freq[channel].push_back(freq);
  handoff_poll_events[channel].push_back(events);
  handoff_poll_lock_counts[channel].push_back(lock_count);
  handoff_poll_corrections[channel].push_back(corrections);
  handoff_poll_slip_reports[channel].push_back(slip_reports[channel]);
  cover_handoff_poll(channel, frame, status, events, lock_count);
  $display(
      "handoff: channel %0d frame %0d STATUS %08x FREQ %0.6f EVENT %02x LOCK_COUNT %08x CORRECTION_COUNT %0d",
      channel, frame, status, freq_value(freq), events, lock_count, corrections);
endtask

// First polled frame from a frame on whose STATUS has a bit set, or -1
function automatic longint first_poll_with(input int channel, input int bit_index,
                                           input longint first = 0);
  foreach (handoff_poll_frames[channel][i])
  if (handoff_poll_frames[channel][i] >= first && handoff_poll_status[channel][i][bit_index])
    return handoff_poll_frames[channel][i];
  return -1;
endfunction

// Index of the poll of a frame, or -1
function automatic int poll_index(input int channel, input longint frame);
  foreach (handoff_poll_frames[channel][i]) if (handoff_poll_frames[channel][i] == frame) return i;
  return -1;
endfunction

// First frame of a channel decided right, and the number of later frames after an anchor frame
function automatic void frames_decided(input int channel, input int error_limit,
                                       input longint anchor, output longint decided,
                                       output int decided_order, output int after);
  decided = -1;
  decided_order = 0;
  after = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (decided >= 0 && matched_frames[channel][i] > anchor) after++;
    if (decided < 0 && matched_errors[channel][i] <= error_limit) begin
      decided = matched_frames[channel][i];
      decided_order = matched_order[channel][i];
    end
  end
endfunction

// Handoff frame, or the first frame polled with phase lock from it on when phase lock is timed
function automatic longint handoff_anchor(input int channel, input int blocks,
                                          input int lock_frames);
  longint handoff;
  longint phase_locked;
  handoff = first_poll_with(channel, 1) + longint'(blocks);
  phase_locked = first_poll_with(channel, 2, handoff);
  return lock_frames >= 0 && phase_locked > handoff ? phase_locked : handoff;
endfunction

// Tell whether a channel has been polled far enough past its handoff and phase lock, and has
// enough frames decided right
function automatic bit handoff_done(input int channel, input longint next_frame, input int blocks,
                                    input int lock_frames, input int frames_after,
                                    input int error_limit);
  longint handoff;
  longint phase_locked;
  longint decided;
  int decided_order;
  int after;
  if (first_poll_with(channel, 1) < 0) return 0;
  handoff = first_poll_with(channel, 1) + longint'(blocks);
  phase_locked = first_poll_with(channel, 2, handoff);
  if (next_frame <= handoff + 1) return 0;
  if (lock_frames >= 0 && (phase_locked < 0 || phase_locked > handoff + longint'(lock_frames)))
    return next_frame > handoff + longint'(lock_frames) + 1;
  frames_decided(channel, error_limit, handoff_anchor(channel, blocks, lock_frames), decided,
                 decided_order, after);
  return after >= frames_after;
endfunction

// Poll every channel at the poll position of each transmitted frame, in the order the channels
// reach it, until each is done or the run ends. The block counts follow the channel list.
task automatic handoff_run(input int channel_list[$], input int blocks[$], input int lock_frames,
                           input int frames_after, input int error_limit,
                           input int poll_frames = 0);
  tb_carrier carrier;
  longint next_frame[NUM_CHANNELS];
  longint target;
  longint best_target;
  longint position;
  bit done[NUM_CHANNELS];
  int best;
  int channel;
  foreach (channel_list[k]) begin
    carrier = u_channelizer.carriers[channel_list[k]];
    next_frame[k] = 0;
    done[k] = 0;
    while (symbol_at(carrier, int'(next_frame[k]), HANDOFF_POLL_POSITION) < 0) next_frame[k]++;
  end
  forever begin
    best = -1;
    best_target = 0;
    foreach (channel_list[k]) begin
      if (done[k]) continue;
      target = sample_at(u_channelizer.carriers[channel_list[k]], int'(next_frame[k]),
                         HANDOFF_POLL_POSITION);
      if (best < 0 || target < best_target) begin
        best = k;
        best_target = target;
      end
    end
    if (best < 0) break;
    channel = channel_list[best];
    while (u_channelizer.accepted[channel] < best_target && cycle < run_cycles) @(posedge clk);
    if (cycle >= run_cycles) begin
      $display("handoff: run ends at cycle %0d with channels still polled", cycle);
      break;
    end
    handoff_poll(channel, next_frame[best]);
    carrier  = u_channelizer.carriers[channel];
    position = u_channelizer.accepted[channel] / 2 - symbol_at(carrier, int'(next_frame[best]), 0);
    if (position > HANDOFF_POLL_LATEST)
      fail($sformatf(
           "channel %0d: status of frame %0d read at frame position %0d, after the poll window",
           channel,
           next_frame[best],
           position
           ));
    next_frame[best]++;
    if (poll_frames > 0) done[best] = next_frame[best] >= longint'(poll_frames);
    else
      done[best] = handoff_done(
          channel, next_frame[best], blocks[best], lock_frames, frames_after, error_limit
      );
  end
endtask

// Check the frames of a channel from the first one decided right, and its steps and status
task automatic check_handoff_channel(
    input int channel, input int blocks, input int error_limit, input int lock_frames,
    input int frames_after, input real freq_bound, input bit ahead_only, input bit idle_lock,
    output bit locked_before, output bit decided_ahead);
  tb_carrier carrier;
  longint locked;
  longint handoff;
  longint phase_locked;
  longint decided;
  longint anchor;
  longint frame;
  int decided_order;
  int decided_poll;
  int after;
  int bad;
  int index;
  int lead_limit;
  bit matched_order_seen[int];
  logic [31:0] status;
  logic [31:0] freq;
  logic [31:0] events;
  logic [31:0] lock_count;
  logic [31:0] corrections;
  logic [31:0] slips_before;
  logic [31:0] corrections_before;
  logic [31:0] events_after;
  int slip_reports_before;
  real freq_before;
  real freq_after;
  carrier = u_channelizer.carriers[channel];
  locked_before = 0;
  decided_ahead = 0;

  // Place frame lock, the handoff and phase lock on the transmitted frames
  locked = first_poll_with(channel, 1);
  if (locked < 0) begin
    fail($sformatf("channel %0d: STATUS never shows frame lock", channel));
    return;
  end
  handoff = locked + longint'(blocks);
  phase_locked = first_poll_with(channel, 2, handoff);
  index = poll_index(channel, handoff);
  freq_before = index > 0 ? freq_value(handoff_poll_freq[channel][index-1]) : 0.0;
  freq_after = index >= 0 ? freq_value(handoff_poll_freq[channel][index]) : 0.0;
  locked_before = index > 0 && handoff_poll_status[channel][index-1][2];
  $display(
      "handoff: channel %0d offset %0.6f, frame lock in frame %0d, handoff at pilot 35 of frame %0d (B = %0d), FREQ %0.6f before and %0.6f after it, phase lock %0d in the frame before, first phase lock from the handoff on in frame %0d",
      channel, carrier.freq_offset, locked, handoff, blocks, freq_before, freq_after,
      locked_before, phase_locked);

  // Expect phase lock within the set number of frames of the handoff
  if (lock_frames >= 0) begin
    if (phase_locked < 0)
      fail($sformatf("channel %0d: STATUS shows no phase lock from the handoff on", channel));
    else if (phase_locked > handoff + longint'(lock_frames))
      fail($sformatf(
           "channel %0d: phase lock first polled in frame %0d, %0d frames after the handoff in frame %0d, at most %0d allowed",
           channel,
           phase_locked,
           phase_locked - handoff,
           handoff,
           lock_frames
           ));
  end

  // Find the first frame decided right
  anchor = handoff_anchor(channel, blocks, lock_frames);
  frames_decided(channel, error_limit, anchor, decided, decided_order, after);
  foreach (matched_order[channel][i]) matched_order_seen[matched_order[channel][i]] = 1;

  // Take a channel decided right in the payload just ahead of its first collected frame as
  // decided right in that earlier frame, so that every collected frame is then judged. With
  // B = 1 this earlier frame is the one before the handoff, which the output does not frame.
  if (lead_length > 0) begin
    lead_limit = int'($floor(ser_limit * real'(lead_length)));
    $display(
        "handoff: channel %0d has %0d label errors in the last %0d payload symbols of frame %0d, ahead of its first collected frame, at %0d degrees (%0d allowed)",
        channel, lead_errors[channel], lead_length, lead_frame[channel],
        90 * lead_quarter[channel], lead_limit);
    if (lead_errors[channel] >= 0 && lead_errors[channel] <= lead_limit &&
        lead_frame[channel] < handoff) begin
      decided_ahead = 1;
      decided = lead_frame[channel];
      decided_order = 0;
      after = 0;
      foreach (matched_frames[channel][i]) if (matched_frames[channel][i] > anchor) after++;
    end
  end
  if (ahead_only && !decided_ahead) begin
    $display(
        "handoff: channel %0d was not decided right ahead of its first collected frame and is not judged",
        channel);
    return;
  end
  if (decided < 0) begin
    fail($sformatf(
         "channel %0d: none of %0d checked frames has at most %0d payload label errors",
         channel,
         frames_checked[channel],
         error_limit
         ));
    return;
  end

  // Expect every later frame to match and to be decided right
  bad = 0;
  for (int i = 0; i < matched_frames[channel].size(); i++) begin
    if (matched_order[channel][i] <= decided_order) continue;
    frame = matched_frames[channel][i];
    if (matched_errors[channel][i] > error_limit) begin
      bad++;
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors after frame %0d was decided right, at most %0d allowed",
           channel,
           frame,
           matched_errors[channel][i],
           decided,
           error_limit
           ));
    end
  end
  for (int order = decided_order + 1; order <= frames_checked[channel]; order++) begin
    if (matched_order_seen.exists(order)) continue;
    bad++;
    fail($sformatf(
         "channel %0d: checked frame %0d matches no transmitted frame after frame %0d was decided right",
         channel,
         order,
         decided
         ));
  end
  $display(
      "handoff: channel %0d first decided right in transmitted frame %0d, %0d later frames wrong or unmatched, %0d frames decided after frame %0d",
      channel, decided, bad, after, anchor);
  if (after < frames_after)
    fail($sformatf(
         "channel %0d: %0d frames checked after frame %0d, the later of the handoff and phase lock, %0d needed",
         channel,
         after,
         anchor,
         frames_after
         ));

  // Take the counts and events from the poll of the first frame decided right, which follows
  // the step of its own pilot block. A slip of that block can reach the output on the next
  // frame start, so the output's slip reports count from the poll of the frame after it.
  decided_poll = poll_index(channel, decided);
  if (decided_poll < 0) begin
    fail($sformatf(
         "channel %0d: frame %0d, the first decided right, was not polled", channel, decided));
    return;
  end
  slips_before = handoff_poll_lock_counts[channel][decided_poll];
  corrections_before = handoff_poll_corrections[channel][decided_poll];
  index = poll_index(channel, decided + 1);
  slip_reports_before = slip_reports[channel];
  if (index >= 0) slip_reports_before = handoff_poll_slip_reports[channel][index];
  events_after = '0;
  foreach (handoff_poll_frames[channel][i])
    if (i > decided_poll) events_after |= handoff_poll_events[channel][i];

  // Read the status once idle
  read_register(channel_address(channel, STATUS_OFFSET), status);
  read_register(channel_address(channel, FREQ_OFFSET), freq);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), corrections);
  events_after |= events;
  $display(
      "handoff: channel %0d once idle STATUS %08x, FREQ %0.6f (offset %0.6f), LOCK_COUNT %08x, CORRECTION_COUNT %0d, EVENT %02x since the check began, %0d slip reports on the output",
      channel, status, freq_value(freq), carrier.freq_offset, lock_count, corrections,
      events_after, slip_reports[channel] - slip_reports_before);
  if (idle_lock && (status[1:0] !== 2'b11 || status[2] !== 1'b1))
    fail(
        $sformatf(
        "channel %0d: STATUS %08x once idle lacks enable, frame lock or phase lock", channel, status
        ));
  if (!idle_lock && status[1:0] !== 2'b11)
    fail($sformatf("channel %0d: STATUS %08x once idle lacks enable or frame lock", channel, status
         ));
  if (freq_bound > 0.0 && (freq_value(
          freq
      ) - carrier.freq_offset > freq_bound || carrier.freq_offset - freq_value(
          freq
      ) > freq_bound))
    fail($sformatf(
         "channel %0d: FREQ gives %0.6f cycle a symbol, more than %0.2e from the offset %0.6f",
         channel,
         freq_value(
             freq
         ),
         freq_bound,
         carrier.freq_offset
         ));

  // Expect no slip, correction or loss of frame lock
  if (frame_lock_drops[channel] != 0 || lock_count[31:16] != 0 || (events_after & EVENT_FRAME_LOST) != 0)
    fail($sformatf(
         "channel %0d: frame lock lost (%0d drops on the output, LOCK_COUNT %08x, EVENT %02x)",
         channel,
         frame_lock_drops[channel],
         lock_count,
         events_after
         ));
  if (lock_count[15:0] != slips_before[15:0] || (events_after & EVENT_SLIP) != 0 ||
      slip_reports[channel] != slip_reports_before)
    fail($sformatf(
         "channel %0d: a slip (LOCK_COUNT %0d, %0d at the start of the check, EVENT %02x, %0d slip reports on the output)",
         channel,
         lock_count[15:0],
         slips_before[15:0],
         events_after,
         slip_reports[channel] - slip_reports_before
         ));
  if (corrections != corrections_before || (events_after & EVENT_CORRECTION) != 0)
    fail($sformatf(
         "channel %0d: a false-lock correction (CORRECTION_COUNT %0d, %0d at the start of the check, EVENT %02x)",
         channel,
         corrections,
         corrections_before,
         events_after
         ));
endtask

// Check a channel whose phase lock must come within a bound of frames of the handoff and hold to
// the end. Frames are judged from the first poll with phase lock, or from the bound when phase
// lock comes later or never, so a late lock cannot shorten the judged span.
task automatic check_handoff_held(input int channel, input int blocks, input int error_limit,
                                  input int lock_frames, input int frames_after,
                                  input real freq_bound, input real handoff_bound,
                                  output bit locked_before);
  tb_carrier carrier;
  longint locked;
  longint handoff;
  longint phase_locked;
  longint anchor;
  longint frame;
  int index;
  int anchor_poll;
  int judged;
  int lost;
  int unmatched;
  int polls_unlocked;
  int frames_unlocked;
  real freq_handoff;
  real freq_final;
  logic [31:0] status;
  logic [31:0] freq;
  logic [31:0] events;
  logic [31:0] lock_count;
  logic [31:0] corrections;
  logic [31:0] slips_before;
  logic [31:0] corrections_before;
  logic [31:0] events_after;
  int slip_reports_before;
  carrier = u_channelizer.carriers[channel];
  locked_before = 0;

  // Place frame lock, the handoff and phase lock on the transmitted frames
  locked = first_poll_with(channel, 1);
  if (locked < 0) begin
    fail($sformatf("channel %0d: STATUS never shows frame lock", channel));
    return;
  end
  handoff = locked + longint'(blocks);
  phase_locked = first_poll_with(channel, 2, handoff);
  index = poll_index(channel, handoff);
  freq_handoff = index >= 0 ? freq_value(handoff_poll_freq[channel][index]) : 0.0;
  locked_before = index > 0 && handoff_poll_status[channel][index-1][2];
  $display(
      "handoff: channel %0d offset %0.6f, frame lock in frame %0d, handoff in frame %0d (B = %0d), FREQ %0.6f in its poll, phase lock %0d in the frame before, first phase lock from the handoff on in frame %0d",
      channel, carrier.freq_offset, locked, handoff, blocks, freq_handoff, locked_before,
      phase_locked);

  // Expect FREQ to take the offset in the handoff frame
  if (handoff_bound > 0.0) begin
    if (index < 0)
      fail($sformatf("channel %0d: handoff frame %0d was not polled", channel, handoff));
    else if (freq_handoff - carrier.freq_offset > handoff_bound ||
             carrier.freq_offset - freq_handoff > handoff_bound)
      fail($sformatf(
           "channel %0d: FREQ %0.6f in the poll of handoff frame %0d, more than %0.2e from the offset %0.6f",
           channel,
           freq_handoff,
           handoff,
           handoff_bound,
           carrier.freq_offset
           ));
  end

  // Expect phase lock within the bound
  if (phase_locked < 0)
    fail($sformatf("channel %0d: STATUS shows no phase lock from the handoff on", channel));
  else if (phase_locked > handoff + longint'(lock_frames))
    fail($sformatf(
         "channel %0d: phase lock first polled in frame %0d, %0d frames after the handoff in frame %0d, at most %0d allowed",
         channel,
         phase_locked,
         phase_locked - handoff,
         handoff,
         lock_frames
         ));
  anchor = phase_locked >= 0 && phase_locked <= handoff + longint'(lock_frames) ? phase_locked :
      handoff + longint'(lock_frames);

  // Expect phase lock to hold in every later poll and on every beat of every later frame
  polls_unlocked = 0;
  frames_unlocked = 0;
  if (phase_locked >= 0) begin
    foreach (handoff_poll_frames[channel][i])
    if (handoff_poll_frames[channel][i] > phase_locked && !handoff_poll_status[channel][i][2])
      polls_unlocked++;
    foreach (matched_frames[channel][i])
    if (matched_frames[channel][i] > phase_locked && matched_unlocked[channel][i] > 0)
      frames_unlocked++;
    if (polls_unlocked > 0 || frames_unlocked > 0)
      fail($sformatf(
           "channel %0d: phase lock lost after frame %0d, %0d polls without STATUS bit 2 and %0d frames with beats without phase lock",
           channel,
           phase_locked,
           polls_unlocked,
           frames_unlocked
           ));
  end

  // Judge every matched frame after the anchor, and count the frames lost after the handoff
  judged = 0;
  lost   = 0;
  foreach (matched_frames[channel][i]) begin
    frame = matched_frames[channel][i];
    if (frame > handoff && matched_errors[channel][i] > error_limit) lost++;
    if (frame <= anchor) continue;
    judged++;
    if (matched_errors[channel][i] > error_limit)
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors after phase lock in frame %0d, at most %0d allowed",
           channel,
           frame,
           matched_errors[channel][i],
           anchor,
           error_limit
           ));
  end

  // Place the unmatched frames by the symbol shift of the matched ones
  unmatched = 0;
  foreach (unmatched_starts[channel][u]) begin
    frame = -1;
    if (symbol_shift_known[channel])
      frame = carrier.frame_number(unmatched_starts[channel][u] + symbol_shift[channel]);
    if (frame < 0 || frame > handoff) lost++;
    if (frame < 0 || frame > anchor) unmatched++;
  end
  if (unmatched > 0)
    fail($sformatf(
         "channel %0d: %0d locked frames after frame %0d match no transmitted frame",
         channel,
         unmatched,
         anchor
         ));
  if (judged < frames_after)
    fail($sformatf(
         "channel %0d: %0d frames checked after frame %0d, %0d needed",
         channel,
         judged,
         anchor,
         frames_after
         ));

  // Take the counts and events from the poll of the anchor frame. A slip of its block can
  // reach the output on the next frame start, so the slip reports count from the next poll.
  anchor_poll = poll_index(channel, anchor);
  if (anchor_poll < 0) begin
    fail($sformatf("channel %0d: frame %0d, where the check begins, was not polled", channel, anchor
         ));
    return;
  end
  slips_before = handoff_poll_lock_counts[channel][anchor_poll];
  corrections_before = handoff_poll_corrections[channel][anchor_poll];
  index = poll_index(channel, anchor + 1);
  slip_reports_before = slip_reports[channel];
  if (index >= 0) slip_reports_before = handoff_poll_slip_reports[channel][index];
  events_after = '0;
  foreach (handoff_poll_frames[channel][i])
    if (i > anchor_poll) events_after |= handoff_poll_events[channel][i];

  // Read the status once idle
  read_register(channel_address(channel, STATUS_OFFSET), status);
  read_register(channel_address(channel, FREQ_OFFSET), freq);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), corrections);
  events_after |= events;
  freq_final = freq_value(freq);
  $display(
      "handoff: channel %0d once idle STATUS %08x, FREQ %0.6f (offset %0.6f), LOCK_COUNT %08x, CORRECTION_COUNT %0d, EVENT %02x since frame %0d, %0d slip reports on the output",
      channel, status, freq_final, carrier.freq_offset, lock_count, corrections, events_after,
      anchor, slip_reports[channel] - slip_reports_before);
  $display(
      "handoff summary: channel %0d offset %0.6f, handoff frame %0d, first phase lock in frame %0d (%0d frames after the handoff), %0d frames lost after the handoff, %0d judged from frame %0d, final FREQ error %0.2e",
      channel, carrier.freq_offset, handoff, phase_locked,
      phase_locked >= 0 ? phase_locked - handoff : -1, lost, judged, anchor,
      freq_final - carrier.freq_offset);
  if (status[1:0] !== 2'b11 || status[2] !== 1'b1)
    fail(
        $sformatf(
        "channel %0d: STATUS %08x once idle lacks enable, frame lock or phase lock", channel, status
        ));
  if (freq_final - carrier.freq_offset > freq_bound || carrier.freq_offset - freq_final > freq_bound)
    fail($sformatf(
         "channel %0d: FREQ gives %0.6f cycle a symbol, more than %0.2e from the offset %0.6f",
         channel,
         freq_final,
         freq_bound,
         carrier.freq_offset
         ));

  // Expect no slip, correction or loss of frame lock
  if (frame_lock_drops[channel] != 0 || lock_count[31:16] != 0 || (events_after & EVENT_FRAME_LOST) != 0)
    fail($sformatf(
         "channel %0d: frame lock lost (%0d drops on the output, LOCK_COUNT %08x, EVENT %02x)",
         channel,
         frame_lock_drops[channel],
         lock_count,
         events_after
         ));
  if (lock_count[15:0] != slips_before[15:0] || (events_after & EVENT_SLIP) != 0 ||
      slip_reports[channel] != slip_reports_before)
    fail($sformatf(
         "channel %0d: a slip after frame %0d (LOCK_COUNT %0d, %0d in its poll, EVENT %02x, %0d slip reports on the output)",
         channel,
         anchor,
         lock_count[15:0],
         slips_before[15:0],
         events_after,
         slip_reports[channel] - slip_reports_before
         ));
  if (corrections != corrections_before || (events_after & EVENT_CORRECTION) != 0)
    fail($sformatf(
         "channel %0d: a false-lock correction after frame %0d (CORRECTION_COUNT %0d, %0d in its poll, EVENT %02x)",
         channel,
         anchor,
         corrections,
         corrections_before,
         events_after
         ));
endtask

// Check a channel whose every frame from a set number of frames after frame lock on must be
// decided right, whatever its phase lock, which is only recorded
task automatic check_handoff_from(input int channel, input int from_frames, input int error_limit,
                                  input int frames_after, input int target);
  tb_carrier carrier;
  longint locked;
  longint first;
  longint phase_locked;
  longint frame;
  int first_poll;
  int index;
  int judged;
  int wrong;
  int unmatched;
  int polls_judged;
  int polls_locked;
  int frames_locked;
  real freq_final;
  logic [31:0] status;
  logic [31:0] freq;
  logic [31:0] events;
  logic [31:0] lock_count;
  logic [31:0] corrections;
  logic [31:0] slips_before;
  logic [31:0] corrections_before;
  logic [31:0] events_after;
  int slip_reports_before;
  carrier = u_channelizer.carriers[channel];

  // Place frame lock, the first judged frame and the first phase lock on the transmitted frames
  locked  = first_poll_with(channel, 1);
  if (locked < 0) begin
    fail($sformatf("channel %0d: STATUS never shows frame lock", channel));
    return;
  end
  first = locked + longint'(from_frames);
  phase_locked = first_poll_with(channel, 2);

  // Judge every matched frame from the first judged frame on
  judged = 0;
  wrong = 0;
  frames_locked = 0;
  foreach (matched_frames[channel][i]) begin
    frame = matched_frames[channel][i];
    if (frame < first) continue;
    judged++;
    if (matched_unlocked[channel][i] == 0) frames_locked++;
    if (matched_errors[channel][i] > error_limit) begin
      wrong++;
      fail($sformatf(
           "channel %0d transmitted frame %0d: %0d payload label errors, at most %0d allowed from frame %0d on",
           channel,
           frame,
           matched_errors[channel][i],
           error_limit,
           first
           ));
    end
  end

  // Place the unmatched frames by the symbol shift of the matched ones
  unmatched = 0;
  foreach (unmatched_starts[channel][u]) begin
    frame = -1;
    if (symbol_shift_known[channel])
      frame = carrier.frame_number(unmatched_starts[channel][u] + symbol_shift[channel]);
    if (frame < 0 || frame >= first) unmatched++;
  end
  if (unmatched > 0)
    fail($sformatf(
         "channel %0d: %0d locked frames from frame %0d on match no transmitted frame",
         channel,
         unmatched,
         first
         ));
  if (judged < frames_after)
    fail($sformatf(
         "channel %0d: %0d frames checked from frame %0d on, %0d needed",
         channel,
         judged,
         first,
         frames_after
         ));

  // Count the polls with phase lock from the first judged frame on
  polls_judged = 0;
  polls_locked = 0;
  foreach (handoff_poll_frames[channel][i]) begin
    if (handoff_poll_frames[channel][i] < first) continue;
    polls_judged++;
    if (handoff_poll_status[channel][i][2]) polls_locked++;
  end

  // Take the counts and events from the poll of the first judged frame, which follows the step
  // of its own pilot block. A slip of that block can reach the output on the next frame start,
  // so the output's slip reports count from the poll of the frame after it.
  first_poll = poll_index(channel, first);
  if (first_poll < 0) begin
    fail($sformatf("channel %0d: frame %0d, the first judged, was not polled", channel, first));
    return;
  end
  slips_before = handoff_poll_lock_counts[channel][first_poll];
  corrections_before = handoff_poll_corrections[channel][first_poll];
  index = poll_index(channel, first + 1);
  slip_reports_before = slip_reports[channel];
  if (index >= 0) slip_reports_before = handoff_poll_slip_reports[channel][index];
  events_after = '0;
  foreach (handoff_poll_frames[channel][i])
    if (i > first_poll) events_after |= handoff_poll_events[channel][i];

  // Read the status once idle
  read_register(channel_address(channel, STATUS_OFFSET), status);
  read_register(channel_address(channel, FREQ_OFFSET), freq);
  read_register(channel_address(channel, EVENT_OFFSET), events);
  read_register(channel_address(channel, LOCK_COUNT_OFFSET), lock_count);
  read_register(correction_address(channel), corrections);
  events_after |= events;
  freq_final = freq_value(freq);
  $display(
      "handoff: channel %0d once idle STATUS %08x, FREQ %0.6f (offset %0.6f), LOCK_COUNT %08x, CORRECTION_COUNT %0d, EVENT %02x since frame %0d, %0d slip reports on the output",
      channel, status, freq_final, carrier.freq_offset, lock_count, corrections, events_after,
      first, slip_reports[channel] - slip_reports_before);
  $display(
      "target summary: channel %0d %s target %0d offset %0.6f, frame lock in frame %0d, %0d frames judged from frame %0d, %0d wrong, %0d unmatched, first phase lock in frame %0d, phase lock in %0d of %0d polls and on every beat of %0d judged frames, %0d slips in all, final FREQ error %0.2e",
      channel, constellation_name(carrier.constellation_sequence[0]), target, carrier.freq_offset,
      locked, judged, first, wrong, unmatched, phase_locked, polls_locked, polls_judged,
      frames_locked, lock_count[15:0], freq_final - carrier.freq_offset);

  // Expect no slip, correction or loss of frame lock
  if (status[1:0] !== 2'b11)
    fail($sformatf("channel %0d: STATUS %08x once idle lacks enable or frame lock", channel, status
         ));
  if (frame_lock_drops[channel] != 0 || lock_count[31:16] != 0 || (events_after & EVENT_FRAME_LOST) != 0)
    fail($sformatf(
         "channel %0d: frame lock lost (%0d drops on the output, LOCK_COUNT %08x, EVENT %02x)",
         channel,
         frame_lock_drops[channel],
         lock_count,
         events_after
         ));
  if (lock_count[15:0] != slips_before[15:0] || (events_after & EVENT_SLIP) != 0 ||
      slip_reports[channel] != slip_reports_before)
    fail($sformatf(
         "channel %0d: a slip after frame %0d (LOCK_COUNT %0d, %0d in its poll, EVENT %02x, %0d slip reports on the output)",
         channel,
         first,
         lock_count[15:0],
         slips_before[15:0],
         events_after,
         slip_reports[channel] - slip_reports_before
         ));
  if (corrections != corrections_before || (events_after & EVENT_CORRECTION) != 0)
    fail($sformatf(
         "channel %0d: a false-lock correction after frame %0d (CORRECTION_COUNT %0d, %0d in its poll, EVENT %02x)",
         channel,
         first,
         corrections,
         corrections_before,
         events_after
         ));
endtask

// Announced channels, hierarchical 16-QAM at a narrow phase loop unless told otherwise, with the
// frequency estimate over 1, 2, 4 or 8 pilot blocks per channel and the carriers' offsets spread
// over a range or drawn at random. The per-channel lists follow the channel list and repeat.
task automatic scenario_handoff();
  tb_carrier carrier;
  real list[$];
  real freq_range[$];
  real amplitude_range[$];
  real gain_targets[$];
  real constellation_list[$];
  real esn0_list[$];
  int phase_loop_list[$];
  int blocks_log2[$];
  int blocks[$];
  int channel_list[$];
  int targets[$];
  int channels;
  int channel_first;
  int channel_step;
  int channel;
  int handoff_constellation;
  int channel_constellation;
  int phase_loop;
  int lock_frames;
  int frames_after;
  int poll_frames;
  int error_limit;
  int judge_from;
  int target;
  int gain;
  bit lock_held;
  bit iq_enable;
  bit ahead_only;
  bit idle_lock;
  real spread;
  real freq_bound;
  real handoff_bound;
  int locked_handoffs;
  int handoffs_decided_ahead;
  int lead_decided;
  bit locked_before;
  bit decided_ahead;
  logic [31:0] mode;
  logic [31:0] gain_word;
  string text;
  channels = plusarg_int("channels", 8);
  channel_first = plusarg_int("channel_first", 0);
  channel_step = plusarg_int("channel_step", 1);
  handoff_constellation = plusarg_int("constellation", CONST_16QAM);
  lock_frames = plusarg_int("lock_frames", -1);
  frames_after = plusarg_int("frames_after", 2);
  poll_frames = plusarg_int("poll_frames", 0);
  judge_from = plusarg_int("judge_from", -1);
  lock_held = plusarg_int("lock_held", 0) != 0;
  iq_enable = plusarg_int("iq_enable", 0) != 0;
  ahead_only = plusarg_int("ahead_only", 0) != 0;
  idle_lock = plusarg_int("idle_lock", 1) != 0;
  spread = plusarg_real("freq_spread", 0.0);
  freq_bound = plusarg_real("freq_bound", 1.7e-4);
  handoff_bound = plusarg_real("handoff_bound", 0.0);
  error_limit = int'($floor(ser_limit * real'(PAYLOAD_LENGTH)));
  if (!$value$plusargs("phase_loop=%h", phase_loop)) phase_loop = 32'h33EB;
  if (!$value$plusargs("blocks_log2=%s", text)) text = "0";
  parse_offsets(text, list);
  foreach (list[i]) blocks_log2.push_back(int'(list[i]));
  if ($value$plusargs("freq_range=%s", text)) parse_offsets(text, freq_range);
  if ($value$plusargs("amplitude_range=%s", text)) parse_offsets(text, amplitude_range);
  if ($value$plusargs("gain_targets=%s", text)) parse_offsets(text, gain_targets);
  if ($value$plusargs("constellations=%s", text)) parse_offsets(text, constellation_list);
  if ($value$plusargs("esn0_list=%s", text)) parse_offsets(text, esn0_list);
  if ($value$plusargs("phase_loops=%s", text)) parse_words(text, phase_loop_list);
  if (lock_held && lock_frames < 0) fail("+lock_held needs +lock_frames");
  lead_length  = plusarg_int("lead_symbols", 0);
  lead_decided = plusarg_int("lead_decided", 1);
  if (lead_length < 0 || lead_length > PAYLOAD_LENGTH)
    fail($sformatf("+lead_symbols=%0d outside 0 to %0d", lead_length, PAYLOAD_LENGTH));
  if (lock_held && lead_length > 0) fail("+lead_symbols is judged without +lock_held only");
  if (judge_from >= 0 && (lock_held || lead_length > 0))
    fail("+judge_from is judged without +lock_held and +lead_symbols only");
  if (channel_first < 0 || channel_step < 1 ||
      channel_first + channel_step * (channels - 1) >= NUM_CHANNELS)
    fail($sformatf(
         "%0d channels from channel %0d in steps of %0d do not fit in %0d",
         channels,
         channel_first,
         channel_step,
         NUM_CHANNELS
         ));
  status_reads_exact = 1;

  for (int k = 0; k < channels; k++) begin
    channel = channel_first + channel_step * k;
    channel_list.push_back(channel);
    channel_constellation = constellation_list.size() > 0 ?
        int'(constellation_list[k%constellation_list.size()]) : handoff_constellation;
    carrier = make_carrier(channel, 400.0 / real'(channels), channel_constellation);
    carrier.freq_offset = channels > 1 ? spread * (2.0 * real'(k) / real'(channels - 1) - 1.0) : 0.0;
    carrier.phase_noise_variance = 0.0;
    carrier.clock_offset_ppm = 0.0;
    carrier.frame_offset = plusarg_int("frame_offset", carrier.frame_offset);
    if (esn0_list.size() > 0) carrier.esn0_db = esn0_list[k%esn0_list.size()];

    // Draw the offset's size from a range and its sign at random
    if (freq_range.size() == 2)
      carrier.freq_offset = (carrier.data_rng.uniform() < 0.5 ? -1.0 : 1.0) *
          (freq_range[0] + (freq_range[1] - freq_range[0]) * carrier.data_rng.uniform());

    // Draw the level, and match the initial gain to it at the channel's power target
    if (amplitude_range.size() == 2)
      carrier.amplitude = amplitude_range[0] +
          (amplitude_range[1] - amplitude_range[0]) * carrier.data_rng.uniform();
    target = gain_targets.size() > 0 ? int'(gain_targets[k%gain_targets.size()]) : 0;
    targets.push_back(target);
    gain = initial_gain;
    if (amplitude_range.size() == 2 || gain_targets.size() > 0)
      gain = int'(4096.0 / (carrier.amplitude * CORDIC_GAIN) * $pow(2.0, real'(target) / 64.0));
    if (gain > 65535) gain = 65535;
    gain_word = 32'h0200_0000 | (32'(target & 8'hFF) << 16) | 32'(gain & 16'hFFFF);

    blocks.push_back(1 << blocks_log2[k%blocks_log2.size()]);
    mode = mode_word(channel_constellation + 1, hierarchical) |
        (32'(blocks_log2[k%blocks_log2.size()]) << 12) | iq_mode_bits(iq_enable, 0, 0);
    if (phase_loop_list.size() > 0) phase_loop = phase_loop_list[k%phase_loop_list.size()];
    write_register(channel_address(channel, CFG_PHASE_LOOP_OFFSET), 32'(phase_loop));
    start_channel_gain(channel, mode, gain_word);
    skip_frames[channel]  = 0;
    frame_report[channel] = 1;
    $display(
        "handoff: channel %0d %s at %0.1f dB, offset %0.6f, phase %0.1f degrees, frame offset %0d, level %0.4f, imbalance %s, CFG_MODE %08x (B = %0d), CFG_PHASE_LOOP %08x, CFG_GAIN %08x",
        channel, constellation_name(channel_constellation), carrier.esn0_db, carrier.freq_offset,
        carrier.initial_phase * 180.0 / PI, carrier.frame_offset, carrier.amplitude, iq_setting(
        carrier), mode, blocks[k], phase_loop, gain_word);
  end
  run_source(0);
  handoff_run(channel_list, blocks, lock_frames, frames_after, error_limit, poll_frames);
  check_counts();
  locked_handoffs = 0;
  handoffs_decided_ahead = 0;
  foreach (channel_list[k]) begin
    decided_ahead = 0;
    locked_before = 0;
    if (judge_from >= 0)
      check_handoff_from(channel_list[k], judge_from, error_limit, frames_after, targets[k]);
    else if (lock_held)
      check_handoff_held(channel_list[k], blocks[k], error_limit, lock_frames, frames_after,
                         freq_bound, handoff_bound, locked_before);
    else
      check_handoff_channel(channel_list[k], blocks[k], error_limit, lock_frames, frames_after,
                            freq_bound, ahead_only, idle_lock, locked_before, decided_ahead);
    locked_handoffs += locked_before ? 1 : 0;
    handoffs_decided_ahead += decided_ahead ? 1 : 0;
  end

  // Require enough channels decided right ahead of the handoff, so that the run judges them
  if (lead_length > 0) begin
    $display("handoff: %0d of %0d channels decided right ahead of their first collected frame",
             handoffs_decided_ahead, channels);
    if (handoffs_decided_ahead < lead_decided)
      fail($sformatf(
           "%0d channels decided right ahead of their first collected frame, %0d needed",
           handoffs_decided_ahead,
           lead_decided
           ));
  end

  // Require the handoff under phase lock on enough channels, so that the run exercises it
  $display("handoff: %0d of %0d channels polled with phase lock in the frame before the handoff",
           locked_handoffs, channels);
  if (locked_handoffs < plusarg_int("locked_handoffs", 0))
    fail($sformatf(
         "%0d channels with phase lock before the handoff, %0d needed",
         locked_handoffs,
         plusarg_int(
             "locked_handoffs", 0
         )
         ));
endtask
