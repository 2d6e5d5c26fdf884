// Frame sync checker
module jd_frame_sync_checker
  import jd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input symbol_pass_t                               timing_frame_pass_s0,
    input rotated_pass_t                              derotator_frame_pass_s10,
    input iq_signs_t                                  detector_frame_iq_s12,
    input logic                                       detector_frame_settled_s14,
    input channel_clear_t                             ingress_ctx_clear,
    input frame_flags_t                               frame_symbol_flags_s10,
    input timing_hold_write_t                         frame_timing_hold_s10,
    input commit_request_t                            frame_ingress_commit_s10,
    input update_write_t                              frame_derotator_update_s13,
    input freq_handoff_write_t                        freq_derotator_handoff_s26,
    input frame_status_t                              frame_regs_status_s14,
    input logic                                       class_known_s9,
    input union_ctx_t                                 union_ctx_s10,
    input logic                                       step_write_s12,
    input logic                                       increment_write_s12,
    input logic                                       handoff_apply_s12,
    input logic                [PHASE_STEP_WIDTH-1:0] step_s12,
    input logic                                       spoil_write_s13,
    input logic                                       union_write_s14,
    input union_ctx_t                                 union_write_data_s14,
    input logic                                       window_write_s14,
    input logic                                       freq_write_s14,
    input union_freq_t                                freq_data_s14,
    input logic                                       class_write_s14,
    input logic                                       class_verdict_s14,
    input logic                                       clear_s14,
    input logic                                       iq_write_s14,
    input union_ctx_t                                 iq_data_s14,
    input frame_track_ctx_t                           track_ctx_s9,
    input logic                                       match_s10,
    input frame_track_ctx_t                           track_write_data_s13,
    input frame_pilot_ctx_t                           pilot_write_data_s13,
    input frame_pilot_ctx_t                           pilot_ctx_s9,
    input frame_pilot_ctx_t                           pilot_bank_data_s13
);

  localparam int unsigned CHANNEL_CODES = 1 << CHANNEL_WIDTH;
  localparam int unsigned SPACING_WIDTH = 3;
  localparam int unsigned HANDOFF_DELAY = 16;
  localparam int unsigned STATUS_DELAY = 14;
  localparam int unsigned LABEL_INDEX_WIDTH = $clog2(PILOT_LENGTH);
  localparam int unsigned HANDED_OFF_DELAY = 13;
  localparam int unsigned UNION_DELAY = 4;
  localparam int unsigned LOCK_STATE_STAGE = 2;
  localparam int unsigned SETTLED_STAGE = 4;
  localparam int WEAK_LOG2 = 14;
  localparam int WEAK_ODD_BASE = 23170;
  localparam int REESTIMATE_SHIFT_LIMIT = 3;
  localparam int ALIGNED_ANGLE_LIMIT = 2048;
  localparam int SECTORS = 32;
  localparam int PILOT_TANGENTS[3] = '{51, 106, 171};

  // Threshold 2^(14 + k/2) of the pass's power target, with k in half octaves rounded up
  function automatic int weak_limit(logic [7:0] gain_target);
    int level;
    int half;
    level = (int'($signed(gain_target)) + 8) >>> 4;
    if (level % 2 == 0) begin
      return 1 << (WEAK_LOG2 + level / 2);
    end
    half = (level - 1) / 2;
    return (half >= 0) ? (WEAK_ODD_BASE << half) : (WEAK_ODD_BASE >> -half);
  endfunction

  function automatic logic below_weak(logic signed [FREQ_SUM_WIDTH-1:0] value, int limit);
    return int'(value) > -limit && int'(value) < limit;
  endfunction

  // Residual rotation r32 of a coherent pilot sum, in units of 11.25 degrees
  function automatic int pilot_residual(int sum_i, int sum_q);
    int magnitude_i;
    int magnitude_q;
    int crossings;
    int octant;
    int sector;
    magnitude_i = (sum_i < 0) ? -sum_i : sum_i;
    magnitude_q = (sum_q < 0) ? -sum_q : sum_q;
    crossings   = 0;
    foreach (PILOT_TANGENTS[k]) begin
      if (magnitude_q <= magnitude_i) begin
        crossings += int'(256 * magnitude_q >= PILOT_TANGENTS[k] * magnitude_i);
      end else begin
        crossings += int'(256 * magnitude_i >= PILOT_TANGENTS[k] * magnitude_q);
      end
    end
    octant = (magnitude_q <= magnitude_i) ? crossings : 7 - crossings;
    if (sum_i >= 0 && sum_q >= 0) sector = octant;
    else if (sum_q >= 0) sector = 15 - octant;
    else if (sum_i < 0) sector = 16 + octant;
    else sector = 31 - octant;
    return (sector + SECTORS - 4) % SECTORS;
  endfunction

  // A non-zero handoff whose angle, before the shift by s, lies outside 2^-9 cycle per symbol
  function automatic logic pilot_unsettled(freq_t value, logic handed_off,
                                           logic [FRAME_BLOCK_WIDTH-1:0] blocks);
    int shift;
    int shifted;
    shift = 0;
    while (handed_off && shift < REESTIMATE_SHIFT_LIMIT && (int'(blocks) >> (shift + 1)) != 0) begin
      shift++;
    end
    shifted = int'(value >>> 12);
    return shifted >= (ALIGNED_ANGLE_LIMIT >> shift) || shifted <= -(ALIGNED_ANGLE_LIMIT >> shift);
  endfunction

  typedef logic [FRAME_MATCH_WIDTH:0] match_total_t;

  typedef struct packed {
    logic                frame;
    channel_t            channel;
    symbol_count_t       symbol_count;
    logic                loop_hold;
    constellation_mode_e mode;
    logic                hierarchical;
    logic                iq_enable;
    logic                iq_hold;
    logic [1:0]          freq_blocks_log2;
  } entry_t;

  typedef struct packed {
    logic                         frame_lock;
    logic [FRAME_COUNT_WIDTH-1:0] frame_position;
    channel_t                     channel;
    symbol_count_t                symbol_count;
    logic                         block_found;
    logic                         weak_sum;
    logic                         handed_off;
    logic                         blind;
    logic                         armed;
    logic [FRAME_BLOCK_WIDTH-1:0] blocks;
    logic                         found_before;
    logic                         loop_hold;
    logic                         due;
    logic                         aligned_read;
    logic                         aligned_rule;
    logic                         pilot_judged;
    logic                         quadrant_read;
    logic                         quadrant_rule;
    logic                         deferred;
  } handoff_source_t;

  logic frame_s0;
  logic frame_s10;
  frame_track_ctx_t track_s10;
  frame_pilot_ctx_t pilot_read_s10;
  logic aligned_rule_s10;
  logic quadrant_rule_s10;
  logic pilot_judged_s10;
  logic deferred_s10;
  logic block_found_s10;
  logic weak_s10;
  logic [CHANNEL_CODES-1:0] seen;
  logic [SPACING_WIDTH-1:0] age[CHANNEL_CODES];
  handoff_source_t source_s10;
  handoff_source_t source_history[HANDOFF_DELAY];
  logic settled_history[HANDOFF_DELAY];
  entry_t entry_history[STATUS_DELAY];
  logic unused_fields;
  constellation_mode_e mode_s10;
  logic announced_s10;
  constellation_e announced_constellation_s10;
  logic [CHANNEL_CODES-1:0] handoff_pending;
  logic class_known_s10;
  logic [14:11] fail_history;
  logic fail_s10;
  logic fail_s12;
  logic [PHASE_STEP_WIDTH-1:0] step_s13;
  logic field_write_s14;
  iq_field_t field_s14;
  union_ctx_t verdict_mask;
  union_ctx_t union_read[UNION_DELAY];
  union_ctx_t merged_expect_s14;

  assign frame_s0 = timing_frame_pass_s0.valid & timing_frame_pass_s0.strobe
      & ~timing_frame_pass_s0.drain;
  assign frame_s10 = derotator_frame_pass_s10.valid & derotator_frame_pass_s10.strobe
      & ~derotator_frame_pass_s10.drain;

  assign unused_fields = ^{
    timing_frame_pass_s0,
    derotator_frame_pass_s10,
    detector_frame_iq_s12,
    frame_ingress_commit_s10,
    freq_derotator_handoff_s26,
    frame_regs_status_s14,
    union_ctx_s10,
    union_write_data_s14,
    freq_data_s14,
    iq_data_s14,
    track_s10,
    track_write_data_s13,
    pilot_write_data_s13,
    pilot_read_s10,
    pilot_bank_data_s13
  };

  // Delay the entering pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STATUS_DELAY; stage++) begin
        entry_history[stage] <= '0;
      end
    end else begin
      entry_history[0] <= '{
          frame: frame_s0,
          channel: timing_frame_pass_s0.channel,
          symbol_count: timing_frame_pass_s0.symbol_count,
          loop_hold: timing_frame_pass_s0.loop_hold,
          mode: timing_frame_pass_s0.configuration.constellation_mode,
          hierarchical: timing_frame_pass_s0.configuration.hierarchical,
          iq_enable: timing_frame_pass_s0.configuration.iq_enable,
          iq_hold: timing_frame_pass_s0.configuration.iq_hold,
          freq_blocks_log2: timing_frame_pass_s0.configuration.freq_blocks_log2
      };
      for (int stage = 1; stage < STATUS_DELAY; stage++) begin
        entry_history[stage] <= entry_history[stage-1];
      end
    end
  end

  // Count the block's matches through the pass's own label
  always_ff @(posedge clk) begin
    track_s10 <= track_ctx_s9;
    pilot_read_s10 <= pilot_ctx_s9;
  end

  assign block_found_s10 = match_total_t'(track_s10.match_count) + match_total_t'(match_s10)
      >= match_total_t'(FRAME_CONFIRM_THRESHOLD);

  // Align a trusted block whose coherent sum lies within 11.25 degrees of the right rotation, and
  // mark one within 11.25 degrees of a turn by 90, 180 or 270 degrees
  always_comb begin
    int residual;
    int quadrant_offset;
    residual = pilot_residual(int'(pilot_read_s10.coherent.total.sum_i),
                              int'(pilot_read_s10.coherent.total.sum_q));
    aligned_rule_s10 = block_found_s10 && (residual == 0 || residual == SECTORS - 1);
    quadrant_offset = (residual + 1) % (SECTORS / 4);
    quadrant_rule_s10 = block_found_s10 && (quadrant_offset == 0 || quadrant_offset == 1)
        && !(residual == 0 || residual == SECTORS - 1);
  end

  // Judge the frequency sum that the pass read, against the threshold of its power target
  assign weak_s10 = below_weak(
      union_ctx_s10.freq.sum_i, weak_limit(derotator_frame_pass_s10.configuration.gain_target)
  ) && below_weak(
      union_ctx_s10.freq.sum_q, weak_limit(derotator_frame_pass_s10.configuration.gain_target)
  );

  // Note a hierarchical or nested 16-QAM or 64-QAM pass that read its pilots aligned
  assign pilot_judged_s10 = pilot_read_s10.coherent.spoil.pilots_aligned
      && derotator_frame_pass_s10.configuration.hierarchical
      && (mode_s10 == MODE_16QAM || mode_s10 == MODE_64QAM);

  // Note such a pass at block B that read the quadrant flag, whose first handoff waits a block
  assign deferred_s10 = pilot_read_s10.coherent.spoil.pilots_quadrant
      && derotator_frame_pass_s10.configuration.hierarchical
      && (mode_s10 == MODE_16QAM || mode_s10 == MODE_64QAM)
      && int'(track_s10.blocks) == (1 << entry_history[DEROTATOR_LATENCY-1].freq_blocks_log2);

  // Delay the source pass of steps and handoffs
  assign source_s10 = '{
          frame_lock: frame_symbol_flags_s10.frame_lock,
          frame_position: frame_symbol_flags_s10.frame_position,
          channel: derotator_frame_pass_s10.channel,
          symbol_count: derotator_frame_pass_s10.symbol_count,
          block_found: block_found_s10,
          weak_sum: weak_s10,
          handed_off: track_s10.handed_off,
          blind: mode_s10 == MODE_BLIND,
          armed: track_s10.armed,
          blocks: track_s10.blocks,
          found_before: track_s10.misses == '0,
          loop_hold: derotator_frame_pass_s10.loop_hold,
          aligned_read: pilot_read_s10.coherent.spoil.pilots_aligned,
          aligned_rule: aligned_rule_s10,
          pilot_judged: pilot_judged_s10,
          quadrant_read: pilot_read_s10.coherent.spoil.pilots_quadrant,
          quadrant_rule: quadrant_rule_s10,
          deferred: deferred_s10,
          due: int'(track_s10.blocks) >= (1 << entry_history[DEROTATOR_LATENCY-1].freq_blocks_log2)
      };

  always_ff @(posedge clk) begin
    source_history[0] <= source_s10;
    for (int stage = 1; stage < HANDOFF_DELAY; stage++) begin
      source_history[stage] <= source_history[stage-1];
    end
  end

  // Mark a pass settled when it read the phase lock set, or when its lock word was judged
  // settled and the channel is not blind. A blind channel's first handoff heeds L alone.
  always_ff @(posedge clk) begin
    settled_history[0] <= 1'b0;
    for (int stage = 1; stage < HANDOFF_DELAY; stage++) begin
      settled_history[stage] <= settled_history[stage-1];
    end
    settled_history[LOCK_STATE_STAGE] <= detector_frame_iq_s12.locked;
    settled_history[SETTLED_STAGE] <= settled_history[SETTLED_STAGE-1]
        || (detector_frame_settled_s14 && !source_history[SETTLED_STAGE-1].blind);
  end

  // Apply a re-estimate four symbols ahead of the first symbol after the classification window
  if (REESTIMATE_APPLY_WRITER + UPDATE_LEAD_SYMBOLS != CLASS_APPLY_POSITION) begin : g_apply_point
    $error(
        "re-estimate apply writer %0d does not lead position %0d by %0d symbols",
        REESTIMATE_APPLY_WRITER,
        CLASS_APPLY_POSITION,
        UPDATE_LEAD_SYMBOLS
    );
  end

  // Track the cycles since each channel's last frame pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
      for (int channel = 0; channel < CHANNEL_CODES; channel++) begin
        age[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CHANNEL_CODES; channel++) begin
        if (age[channel] != '1) begin
          age[channel] <= age[channel] + SPACING_WIDTH'(1);
        end
      end
      if (frame_s0) begin
        seen[timing_frame_pass_s0.channel] <= 1'b1;
        age[timing_frame_pass_s0.channel]  <= '0;
      end
    end
  end

  // Frame passes of one channel are four cycles apart
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_s0 && seen[timing_frame_pass_s0.channel]
    |-> age[timing_frame_pass_s0.channel] >= SPACING_WIDTH'(MIN_SPACING - 1));

  // The derotated pass is the pass that entered ten cycles earlier
  a_rotated_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##DEROTATOR_LATENCY frame_s10 == entry_history[DEROTATOR_LATENCY-1].frame);

  a_rotated_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##DEROTATOR_LATENCY frame_s10
    |-> derotator_frame_pass_s10.channel == entry_history[DEROTATOR_LATENCY-1].channel
    && derotator_frame_pass_s10.symbol_count == entry_history[DEROTATOR_LATENCY-1].symbol_count);

  assign mode_s10 = derotator_frame_pass_s10.configuration.constellation_mode;
  assign announced_s10 = (mode_s10 == MODE_QPSK) || (mode_s10 == MODE_8PSK)
      || (mode_s10 == MODE_16QAM) || (mode_s10 == MODE_64QAM);
  assign announced_constellation_s10 = (mode_s10 == MODE_8PSK) ? CONST_8PSK
      : (mode_s10 == MODE_16QAM) ? CONST_16QAM : (mode_s10 == MODE_64QAM) ? CONST_64QAM
      : CONST_QPSK;

  // Flags follow the frame position
  a_flags_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    !frame_symbol_flags_s10.frame_lock |-> frame_symbol_flags_s10 == '0);

  // Class fields follow the mode, and the window flag only blind payload
  a_class_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.frame_lock && announced_s10
    |-> frame_symbol_flags_s10.class_applied
    && frame_symbol_flags_s10.class_constellation == announced_constellation_s10);

  a_class_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.frame_lock && !announced_s10 && mode_s10 != MODE_BLIND
    |-> !frame_symbol_flags_s10.class_applied
    && frame_symbol_flags_s10.class_constellation == CONST_QPSK);

  // The window flag marks the classification window, and the coast flag a held payload after it
  a_class_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.class_window
    |-> mode_s10 == MODE_BLIND
    && frame_symbol_flags_s10.frame_position >= FRAME_COUNT_WIDTH'(CLASS_WINDOW_FIRST)
    && frame_symbol_flags_s10.frame_position < FRAME_COUNT_WIDTH'(CLASS_APPLY_POSITION)
    && !frame_symbol_flags_s10.class_applied);

  a_coast :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.coast
    |-> mode_s10 == MODE_BLIND
    && frame_symbol_flags_s10.frame_position >= FRAME_COUNT_WIDTH'(CLASS_APPLY_POSITION)
    && !frame_symbol_flags_s10.class_window);

  // A timing hold comes with every frame pass, and holds only for a blind channel under lock
  a_timing_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##DEROTATOR_LATENCY frame_timing_hold_s10.valid == entry_history[DEROTATOR_LATENCY-1].frame);

  a_timing_hold_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_timing_hold_s10.valid
    |-> frame_s10 && frame_timing_hold_s10.channel == derotator_frame_pass_s10.channel
    && frame_timing_hold_s10.parity == derotator_frame_pass_s10.symbol_count[0]);

  a_timing_hold_blind :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_timing_hold_s10.valid && frame_timing_hold_s10.hold
    |-> mode_s10 == MODE_BLIND && frame_symbol_flags_s10.frame_lock
    && frame_symbol_flags_s10.frame_position + FRAME_COUNT_WIDTH'(2)
       >= FRAME_COUNT_WIDTH'(CLASS_WINDOW_FIRST));

  a_flags_frame_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.frame_lock |-> frame_s10);

  a_flags_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.frame_lock
    |-> frame_symbol_flags_s10.frame_position < FRAME_COUNT_WIDTH'(FRAME_LENGTH)
    && frame_symbol_flags_s10.frame_start == (frame_symbol_flags_s10.frame_position == '0)
    && frame_symbol_flags_s10.pilot
       == (frame_symbol_flags_s10.frame_position < FRAME_COUNT_WIDTH'(PILOT_LENGTH))
    && frame_symbol_flags_s10.first_payload
       == (frame_symbol_flags_s10.frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH)));

  a_flags_label :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.pilot
    |-> frame_symbol_flags_s10.pilot_label
        == PILOT_LABELS[LABEL_INDEX_WIDTH'(frame_symbol_flags_s10.frame_position)]);

  a_flags_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_symbol_flags_s10.slip != '0 |-> frame_symbol_flags_s10.first_payload);

  // A commit request comes with an unlocked pass or a frame start of the same channel
  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_ingress_commit_s10.valid
    |-> (!frame_symbol_flags_s10.frame_lock || frame_symbol_flags_s10.frame_start)
    && frame_ingress_commit_s10.channel == derotator_frame_pass_s10.channel
    && derotator_frame_pass_s10.commit_pending);

  // Every update write comes from a locked pass of its channel, due four symbols later
  a_update_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 frame_derotator_update_s13.valid
    |-> source_history[2].frame_lock
    && frame_derotator_update_s13.channel == source_history[2].channel
    && frame_derotator_update_s13.apply_count
       == source_history[2].symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS)
    && frame_derotator_update_s13.value.kind != update_kind_e'(2'd3));

  // At most one update per pass, so an increment never goes out with a step
  a_update_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {step_write_s12, increment_write_s12, handoff_apply_s12}
  ));

  // A step follows the resolving pilot
  a_update_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_derotator_update_s13.valid
    && frame_derotator_update_s13.value.kind == UPDATE_PHASE_STEP
    |-> frame_derotator_update_s13.value.payload[PHASE_STEP_WIDTH-1:0] != '0
    && frame_derotator_update_s13.value.payload[UPDATE_PAYLOAD_WIDTH-1:PHASE_STEP_WIDTH] == '0
    && frame_derotator_update_s13.increment_q == '0
    && source_history[2].frame_position == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH));

  // An increment follows a resolving pilot whose step is zero, within the increment limit
  a_update_increment :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_derotator_update_s13.valid
    && frame_derotator_update_s13.value.kind == UPDATE_INCREMENT
    |-> source_history[2].frame_position == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)
    && step_s13 == '0
    && $signed(
      frame_derotator_update_s13.value.payload
  ) >= -$signed(
      IQ_INCREMENT_WIDTH'(IQ_INCREMENT_LIMIT)
  ) && $signed(
      frame_derotator_update_s13.increment_q
  ) >= -$signed(
      IQ_INCREMENT_WIDTH'(IQ_INCREMENT_LIMIT)
  ));

  // The first handoff applies from position 43 of the frame that handed off and is not armed,
  // and a re-estimate from position 162 of an armed frame, each on every such locked pass
  a_update_handoff_every :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock
    && ((source_history[2].handed_off && !source_history[2].armed
         && source_history[2].frame_position == FRAME_COUNT_WIDTH'(HANDOFF_APPLY_WRITER))
        || (source_history[2].armed
         && source_history[2].frame_position == FRAME_COUNT_WIDTH'(REESTIMATE_APPLY_WRITER)))
    |-> frame_derotator_update_s13.valid
    && frame_derotator_update_s13.value.kind == UPDATE_HANDOFF);

  a_update_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_derotator_update_s13.valid
    && frame_derotator_update_s13.value.kind == UPDATE_HANDOFF
    |-> ((source_history[2].frame_position == FRAME_COUNT_WIDTH'(HANDOFF_APPLY_WRITER)
          && source_history[2].handed_off && !source_history[2].armed)
         || (source_history[2].frame_position == FRAME_COUNT_WIDTH'(REESTIMATE_APPLY_WRITER)
          && source_history[2].armed))
    && handoff_pending[frame_derotator_update_s13.channel]
    && frame_derotator_update_s13.value.payload == '0
    && frame_derotator_update_s13.increment_q == '0);

  // A handoff follows the first payload symbol of a locked channel
  a_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid
    |-> source_history[HANDOFF_DELAY-1].frame_lock
    && source_history[HANDOFF_DELAY-1].frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH)
    && freq_derotator_handoff_s26.channel == source_history[HANDOFF_DELAY-1].channel);

  // Every first payload symbol after the first handoff re-estimates
  a_reestimate :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY source_history[HANDOFF_DELAY-1].frame_lock
    && source_history[HANDOFF_DELAY-1].handed_off
    && source_history[HANDOFF_DELAY-1].frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH)
    |-> freq_derotator_handoff_s26.valid);

  // A first handoff needs a found, strong and due block with the loop free
  a_handoff_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid && !source_history[HANDOFF_DELAY-1].handed_off
    |-> source_history[HANDOFF_DELAY-1].found_before && source_history[HANDOFF_DELAY-1].due
    && !source_history[HANDOFF_DELAY-1].loop_hold);

  a_handoff_strong :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid && !source_history[HANDOFF_DELAY-1].handed_off
    |-> !source_history[HANDOFF_DELAY-1].weak_sum);

  // Any handoff of a settled pass is zero
  a_handoff_settled_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid && settled_history[HANDOFF_DELAY-1]
    |-> freq_derotator_handoff_s26.freq == '0);

  // A hierarchical or nested pass at block B that read the quadrant flag makes no first handoff
  a_handoff_quadrant_deferred :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid && !source_history[HANDOFF_DELAY-1].handed_off
    |-> !source_history[HANDOFF_DELAY-1].deferred);

  // A non-zero handoff of a hierarchical or nested pass that read its pilots aligned comes from
  // an angle of 2^-9 cycle per symbol or more. After the shift by s a re-estimate cannot tell
  // -2048 from the few angles just above it, which the estimator's checker judges.
  a_handoff_pilots_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid
    && source_history[HANDOFF_DELAY-1].pilot_judged && freq_derotator_handoff_s26.freq != '0
    |-> pilot_unsettled(
      freq_derotator_handoff_s26.freq,
      source_history[HANDOFF_DELAY-1].handed_off,
      source_history[HANDOFF_DELAY-1].blocks
  ));

  // A re-estimate from a missed block, a weak sum or a held loop is zero
  a_reestimate_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##HANDOFF_DELAY freq_derotator_handoff_s26.valid && source_history[HANDOFF_DELAY-1].handed_off
    && (!source_history[HANDOFF_DELAY-1].found_before || source_history[HANDOFF_DELAY-1].weak_sum
        || source_history[HANDOFF_DELAY-1].loop_hold)
    |-> freq_derotator_handoff_s26.freq == '0);

  // Only a pass that hands off sets handed_off
  a_handed_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock && !source_history[2].handed_off
    && track_write_data_s13.handed_off
    |-> ##HANDED_OFF_DELAY freq_derotator_handoff_s26.valid);

  // The block count never falls within a lock
  a_blocks_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock && track_write_data_s13.locked
    |-> track_write_data_s13.blocks >= source_history[2].blocks);

  // A missed block or a weak sum at the first payload symbol before the handoff writes the
  // sum as zero
  a_restart_zero_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##4 source_history[3].frame_lock
    && source_history[3].frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH)
    && source_history[3].blocks != '0 && !source_history[3].handed_off
    && (!source_history[3].found_before || source_history[3].weak_sum)
    |-> freq_write_s14 && union_write_data_s14.freq.sum_i == '0
    && union_write_data_s14.freq.sum_q == '0);

  // The estimator writes the union at pilots 0 to 34 and at the first payload symbol only
  a_union_freq_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##4 freq_write_s14
    |-> source_history[3].frame_lock
    && (source_history[3].frame_position < FRAME_COUNT_WIDTH'(PILOT_LENGTH - 1)
        || source_history[3].frame_position == FRAME_COUNT_WIDTH'(PILOT_LENGTH)));

  // A block with fewer than 18 matches through pilot 32 resolves as a zero step, with no write
  // and no event
  a_untrusted_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##2 step_write_s12 |-> source_history[1].block_found);

  a_untrusted_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock
    && source_history[2].frame_position == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)
    && !source_history[2].block_found
    |-> pilot_write_data_s13.rotation == '0 && !pilot_write_data_s13.slipped);

  a_untrusted_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##4 frame_regs_status_s14.valid
    && (frame_regs_status_s14.slip || frame_regs_status_s14.correction)
    |-> source_history[3].block_found);

  // The locked pass at position 32 writes the pilots' alignment by the rule, and every pass
  // that leaves the coherent sum idle, unlocked or from position 33 on, keeps the flag it read
  a_pilots_aligned_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock
    && source_history[2].frame_position == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)
    |-> pilot_bank_data_s13.coherent.spoil.pilots_aligned == source_history[2].aligned_rule);

  a_pilots_aligned_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 entry_history[12].frame
    && !(source_history[2].frame_lock
         && source_history[2].frame_position <= FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH))
    |-> pilot_bank_data_s13.coherent.spoil.pilots_aligned == source_history[2].aligned_read);

  // The same pass writes the quadrant flag by its rule, and the same passes keep it
  a_pilots_quadrant_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 source_history[2].frame_lock
    && source_history[2].frame_position == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)
    |-> pilot_bank_data_s13.coherent.spoil.pilots_quadrant == source_history[2].quadrant_rule);

  a_pilots_quadrant_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 entry_history[12].frame
    && !(source_history[2].frame_lock
         && source_history[2].frame_position <= FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH))
    |-> pilot_bank_data_s13.coherent.spoil.pilots_quadrant == source_history[2].quadrant_read);

  // Status reports every frame pass
  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##STATUS_DELAY frame_regs_status_s14.valid == entry_history[STATUS_DELAY-1].frame);

  a_status_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_regs_status_s14.valid
    |-> !(frame_regs_status_s14.lock_acquired && frame_regs_status_s14.lock_lost)
    && (!frame_regs_status_s14.lock_acquired || frame_regs_status_s14.frame_lock)
    && (!frame_regs_status_s14.lock_lost || !frame_regs_status_s14.frame_lock));

  // A resolved step is a slip, a correction or neither, only under lock
  a_status_step_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_regs_status_s14.valid
    |-> !(frame_regs_status_s14.slip && frame_regs_status_s14.correction)
    && (!(frame_regs_status_s14.slip || frame_regs_status_s14.correction)
    || frame_regs_status_s14.frame_lock));

  // One member of the union is written per pass, and a write-back that meets the estimator
  // merges with it in the pilots
  a_union_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        window_write_s14,
        freq_write_s14,
        class_write_s14,
        clear_s14,
        iq_write_s14 && !freq_write_s14
      }
  ));

  a_union_merge_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##4 freq_write_s14 && iq_write_s14
    |-> source_history[3].frame_position <= FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH));

  // An estimator write is the word as read, with the estimator's fields and the corrector's
  // field each replaced by its writer
  always_ff @(posedge clk) begin
    union_read[0] <= union_ctx_s10;
    for (int stage = 1; stage < UNION_DELAY; stage++) begin
      union_read[stage] <= union_read[stage-1];
    end
  end

  always_comb begin
    merged_expect_s14 = union_read[UNION_DELAY-1];
    merged_expect_s14.freq.sum_i = freq_data_s14.sum_i;
    merged_expect_s14.freq.sum_q = freq_data_s14.sum_q;
    merged_expect_s14.freq.previous_i = freq_data_s14.previous_i;
    merged_expect_s14.freq.previous_q = freq_data_s14.previous_q;
    if (iq_write_s14) begin
      merged_expect_s14.iq.field = iq_data_s14.iq.field;
    end
  end

  a_union_freq_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##UNION_DELAY freq_write_s14 |-> union_write_data_s14 == merged_expect_s14);

  // Track the handoffs that wait for their apply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_pending <= '0;
    end else begin
      if (freq_derotator_handoff_s26.valid) begin
        handoff_pending[freq_derotator_handoff_s26.channel] <= 1'b1;
      end
      if (frame_derotator_update_s13.valid
          && frame_derotator_update_s13.value.kind == UPDATE_HANDOFF) begin
        handoff_pending[frame_derotator_update_s13.channel] <= 1'b0;
      end
      if (ingress_ctx_clear.valid) begin
        handoff_pending[ingress_ctx_clear.channel] <= 1'b0;
      end
    end
  end

  // The phase detector hands over the sign pair of every frame pass
  a_iq_signs :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_history[11].frame
    |-> detector_frame_iq_s12.valid && detector_frame_iq_s12.channel == entry_history[11].channel);

  // Recompute the failure of the adaptation from the pass, as it read the banks
  always_ff @(posedge clk) begin
    class_known_s10 <= class_known_s9;
  end

  assign fail_s10 = !entry_history[9].iq_enable || entry_history[9].iq_hold
      || entry_history[9].loop_hold
      || (entry_history[9].mode == MODE_BLIND && !class_known_s10)
      || (union_ctx_s10.classifier.verdict.held
          && frame_symbol_flags_s10.frame_position >= FRAME_COUNT_WIDTH'(CLASS_STORE_POSITION));

  always_ff @(posedge clk) begin
    fail_history[11] <= fail_s10;
    fail_history[12] <= fail_history[11];
    fail_history[13] <= fail_s12;
    fail_history[14] <= fail_history[13];
    step_s13 <= step_s12;
  end

  assign fail_s12 = fail_history[12] || (!detector_frame_iq_s12.locked
      && entry_history[11].hierarchical
      && (entry_history[11].mode == MODE_16QAM || entry_history[11].mode == MODE_64QAM));

  // Bits 70 to 96 of every layout but the window and the classifier's sums are the field
  assign field_write_s14 = union_write_s14 && !window_write_s14
      && !(class_write_s14 && !class_verdict_s14);
  assign field_s14 = union_write_data_s14.iq.field;

  // The field is never live after a failing pass, and a failing decision writes no increment
  a_iq_drop_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(field_write_s14 && !(freq_write_s14 && !iq_write_s14) && field_s14.live
      && fail_history[14])
    && !(frame_derotator_update_s13.valid
         && frame_derotator_update_s13.value.kind == UPDATE_INCREMENT && fail_history[13]));

  // The field starts with zero sums, and the sums stay within their saturation
  a_iq_field_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (clear_s14 || (class_write_s14 && class_verdict_s14))
    |-> field_s14.sum_re == '0 && field_s14.sum_im == '0);

  a_iq_field_range :
  assert property (@(posedge clk) disable iff (!rst_n) field_write_s14 |-> $signed(
      field_s14.sum_re
  ) >= -$signed(
      IQ_SUM_WIDTH'(IQ_SUM_LIMIT)
  ) && $signed(
      field_s14.sum_im
  ) >= -$signed(
      IQ_SUM_WIDTH'(IQ_SUM_LIMIT)
  ));

  // A write-back follows a read of a live field in a word of the verdict layout, which holds
  // the estimator's fields too during the pilots
  always_comb begin
    verdict_mask = union_ctx_s10;
    verdict_mask.iq.field = '0;
    if (frame_symbol_flags_s10.frame_position <= FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)) begin
      verdict_mask.freq.sum_i = '0;
      verdict_mask.freq.sum_q = '0;
      verdict_mask.freq.previous_i = '0;
      verdict_mask.freq.previous_q = '0;
    end
    verdict_mask.classifier.verdict.held = 1'b0;
    verdict_mask.classifier.verdict.winner = 1'b0;
    verdict_mask.classifier.verdict.constellation = CONST_QPSK;
  end

  a_iq_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) ##4 iq_write_s14 |-> $past(
      union_ctx_s10.iq.field.live, 4
  ) && $past(
      verdict_mask, 4
  ) == '0 && source_history[3].frame_lock);

  // The spoil flag is written only by locked passes from position 33 to 163
  a_iq_spoil :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##3 spoil_write_s13
    |-> source_history[2].frame_lock
    && source_history[2].frame_position > FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH)
    && source_history[2].frame_position < FRAME_COUNT_WIDTH'(CLASS_VERDICT_POSITION));

endmodule

bind jd_frame_sync jd_frame_sync_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .timing_frame_pass_s0      (timing_frame_pass_s0),
    .derotator_frame_pass_s10  (derotator_frame_pass_s10),
    .detector_frame_iq_s12     (detector_frame_iq_s12),
    .detector_frame_settled_s14(detector_frame_settled_s14),
    .ingress_ctx_clear         (ingress_ctx_clear),
    .frame_symbol_flags_s10    (frame_symbol_flags_s10),
    .frame_timing_hold_s10     (frame_timing_hold_s10),
    .frame_ingress_commit_s10  (frame_ingress_commit_s10),
    .frame_derotator_update_s13(frame_derotator_update_s13),
    .freq_derotator_handoff_s26(freq_derotator_handoff_s26),
    .frame_regs_status_s14     (frame_regs_status_s14),
    .class_known_s9            (track_ctx_s9.class_known),
    .union_ctx_s10             (union_ctx_s10),
    .step_write_s12            (step_write_s12),
    .increment_write_s12       (increment_write_s12),
    .handoff_apply_s12         (handoff_apply_pipe[12]),
    .step_s12                  (step_s12),
    .spoil_write_s13           (spoil_write_s13),
    .union_write_s14           (union_write_s14),
    .union_write_data_s14      (union_write_data_s14),
    .window_write_s14          (window_write_s14),
    .freq_write_s14            (freq_write_s14),
    .freq_data_s14             (freq_data_s14),
    .class_write_s14           (class_write_s14),
    .class_verdict_s14         (verdict_pipe[14]),
    .clear_s14                 (clear_s14),
    .iq_write_s14              (iq_write_s14),
    .iq_data_s14               (iq_data_s14),
    .track_ctx_s9              (track_ctx_s9),
    .match_s10                 (match_s10),
    .track_write_data_s13      (track_write_data_s13),
    .pilot_write_data_s13      (pilot_write_data_s13),
    .pilot_ctx_s9              (pilot_ctx_s9),
    .pilot_bank_data_s13       (pilot_bank_data_s13)
);
