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
// reach it, until each is done or the run ends
task automatic handoff_run(input int channels, input int blocks[$], input int lock_frames,
                           input int frames_after, input int error_limit);
  tb_carrier carrier;
  longint next_frame[NUM_CHANNELS];
  longint target;
  longint best_target;
  longint position;
  bit done[NUM_CHANNELS];
  int best;
  for (int c = 0; c < channels; c++) begin
    carrier = u_channelizer.carriers[c];
    next_frame[c] = 0;
    done[c] = 0;
    while (symbol_at(carrier, int'(next_frame[c]), HANDOFF_POLL_POSITION) < 0) next_frame[c]++;
  end
  forever begin
    best = -1;
    best_target = 0;
    for (int c = 0; c < channels; c++) begin
      if (done[c]) continue;
      target = sample_at(u_channelizer.carriers[c], int'(next_frame[c]), HANDOFF_POLL_POSITION);
      if (best < 0 || target < best_target) begin
        best = c;
        best_target = target;
      end
    end
    if (best < 0) break;
    while (u_channelizer.accepted[best] < best_target && cycle < run_cycles) @(posedge clk);
    if (cycle >= run_cycles) begin
      $display("handoff: run ends at cycle %0d with channels still polled", cycle);
      break;
    end
    handoff_poll(best, next_frame[best]);
    carrier  = u_channelizer.carriers[best];
    position = u_channelizer.accepted[best] / 2 - symbol_at(carrier, int'(next_frame[best]), 0);
    if (position > HANDOFF_POLL_LATEST)
      fail($sformatf(
           "channel %0d: status of frame %0d read at frame position %0d, after the poll window",
           best,
           next_frame[best],
           position
           ));
    next_frame[best]++;
    done[best] =
        handoff_done(best, next_frame[best], blocks[best], lock_frames, frames_after, error_limit);
  end
endtask

// Check the frames of a channel from the first one decided right, and its steps and status
task automatic check_handoff_channel(input int channel, input int blocks, input int error_limit,
                                     input int lock_frames, input int frames_after,
                                     input real freq_bound, output bit locked_before);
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
  if (status[1:0] !== 2'b11 || status[2] !== 1'b1)
    fail(
        $sformatf(
        "channel %0d: STATUS %08x once idle lacks enable, frame lock or phase lock", channel, status
        ));
  if (freq_value(
          freq
      ) - carrier.freq_offset > freq_bound || carrier.freq_offset - freq_value(
          freq
      ) > freq_bound)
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

// Hierarchical 16-QAM channels at a narrow phase loop, with the frequency estimate over 1, 2,
// 4 or 8 pilot blocks per channel and the carriers' offsets spread over a range
task automatic scenario_handoff();
  tb_carrier carrier;
  real list[$];
  int blocks_log2[$];
  int blocks[$];
  int channels;
  int phase_loop;
  int lock_frames;
  int frames_after;
  int error_limit;
  real spread;
  real freq_bound;
  int locked_handoffs;
  bit locked_before;
  logic [31:0] mode;
  string text;
  channels = plusarg_int("channels", 8);
  lock_frames = plusarg_int("lock_frames", -1);
  frames_after = plusarg_int("frames_after", 2);
  spread = plusarg_real("freq_spread", 0.0);
  freq_bound = plusarg_real("freq_bound", 1.7e-4);
  error_limit = int'($floor(ser_limit * real'(PAYLOAD_LENGTH)));
  if (!$value$plusargs("phase_loop=%h", phase_loop)) phase_loop = 32'h33EB;
  if (!$value$plusargs("blocks_log2=%s", text)) text = "0";
  parse_offsets(text, list);
  foreach (list[i]) blocks_log2.push_back(int'(list[i]));
  status_reads_exact = 1;

  for (int c = 0; c < channels; c++) begin
    carrier = make_carrier(c, 400.0 / real'(channels), CONST_16QAM);
    carrier.freq_offset = channels > 1 ? spread * (2.0 * real'(c) / real'(channels - 1) - 1.0) : 0.0;
    carrier.phase_noise_variance = 0.0;
    carrier.clock_offset_ppm = 0.0;
    blocks.push_back(1 << blocks_log2[c%blocks_log2.size()]);
    mode = mode_word(CONST_16QAM + 1, hierarchical) |
        (32'(blocks_log2[c%blocks_log2.size()]) << 12);
    write_register(channel_address(c, CFG_PHASE_LOOP_OFFSET), 32'(phase_loop));
    start_channel_word(c, mode);
    skip_frames[c]  = 0;
    frame_report[c] = 1;
    $display(
        "handoff: channel %0d 16-QAM at %0.1f dB, offset %0.6f, phase %0.1f degrees, frame offset %0d, B = %0d",
        c, carrier.esn0_db, carrier.freq_offset, carrier.initial_phase * 180.0 / PI,
        carrier.frame_offset, blocks[c]);
  end
  run_source(0);
  handoff_run(channels, blocks, lock_frames, frames_after, error_limit);
  check_counts();
  locked_handoffs = 0;
  for (int c = 0; c < channels; c++) begin
    check_handoff_channel(c, blocks[c], error_limit, lock_frames, frames_after, freq_bound,
                          locked_before);
    locked_handoffs += locked_before ? 1 : 0;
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
