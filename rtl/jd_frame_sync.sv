// Frame sync
module jd_frame_sync
  import jd_pkg::*;
  import jd_cordic_vector_table_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  symbol_pass_t        timing_frame_pass_s0,
    input  rotated_pass_t       derotator_frame_pass_s10,
    input  iq_signs_t           detector_frame_iq_s12,
    input  logic                detector_frame_settled_s14,
    input  channel_clear_t      ingress_ctx_clear,
    output frame_flags_t        frame_symbol_flags_s10,
    output timing_hold_write_t  frame_timing_hold_s10,
    output commit_request_t     frame_ingress_commit_s10,
    output update_write_t       frame_derotator_update_s13,
    output freq_handoff_write_t freq_derotator_handoff_s26,
    output frame_status_t       frame_regs_status_s14,
    output class_event_t        frame_regs_class_event_s14
);

  localparam int unsigned ANGLE_ITERATIONS = 6;
  localparam int unsigned ANGLE_LATENCY = (ANGLE_ITERATIONS + 1) / 2 + 1;
  localparam int unsigned TRACK_READ_STAGE = 8;
  localparam int unsigned LAST_STAGE = 14;
  localparam int unsigned LABEL_INDEX_WIDTH = $clog2(PILOT_LENGTH);
  localparam int unsigned QUARTER_TURN = 1 << (FRAME_ANGLE_WIDTH - 2);
  localparam int unsigned LIMIT_WIDTH = FRAME_MISS_WIDTH + 1;

  typedef logic [FRAME_COUNT_WIDTH-1:0] position_t;
  typedef logic [FRAME_ANGLE_WIDTH-1:0] angle_t;
  typedef logic [FRAME_MATCH_WIDTH-1:0] match_count_t;
  typedef logic [FRAME_BLOCK_WIDTH-1:0] block_t;
  typedef logic [(1<<LABEL_INDEX_WIDTH)-1:0][1:0] label_table_t;

  typedef union_classifier_t class_word_t;

  // Bits of the union word that an estimator write puts back, the corrector's field aside
  typedef struct packed {
    logic [FREQ_KEPT_HIGH_BITS-1:0]               high;
    logic [IQ_FIELD_LSB-FREQ_KEPT_MIDDLE_LSB-1:0] middle;
    logic [FREQ_KEPT_LOW_BITS-1:0]                low;
  } freq_kept_t;

  typedef struct packed {
    constellation_e constellation;
    logic           known;
  } class_state_t;

  typedef struct packed {
    channel_t                    channel;
    sample_count_t               sample_count;
    symbol_count_t               symbol_count;
    logic                        loop_hold;
    logic                        commit_pending;
    constellation_mode_e         mode;
    logic                        hierarchical;
    logic [FRAME_MISS_WIDTH-1:0] miss_limit;
    logic [1:0]                  freq_blocks_log2;
    logic                        iq_enable;
    logic                        iq_hold;
    logic [IQ_RATE_WIDTH-1:0]    iq_rate;
  } pass_info_t;

  // Pilot labels and differential labels, zero past the pilot block
  function automatic logic [1:0] pilot_quadrant(logic [1:0] label);
    return {label[1], label[1] ^ label[0]};
  endfunction

  function automatic label_table_t pilot_label_table();
    label_table_t table_value;
    table_value = '0;
    for (int k = 0; k < PILOT_LENGTH; k++) begin
      table_value[k] = PILOT_LABELS[k];
    end
    return table_value;
  endfunction

  function automatic label_table_t pilot_difference_table();
    label_table_t table_value;
    table_value = '0;
    for (int k = 0; k < PILOT_DIFF_LENGTH; k++) begin
      table_value[k+1] = pilot_quadrant(PILOT_LABELS[k+1]) - pilot_quadrant(PILOT_LABELS[k]);
    end
    return table_value;
  endfunction

  localparam label_table_t PILOT_LABEL_TABLE = pilot_label_table();
  localparam label_table_t PILOT_DIFFERENCE_TABLE = pilot_difference_table();

  // Pass pipeline
  logic                                                  frame_s0;
  pass_info_t                                            info_s0;
  logic             [                      LAST_STAGE:1] frame_pipe;
  pass_info_t       [                      LAST_STAGE:1] info_pipe;

  // Symbol angle
  logic                                                  angle_valid_s4;
  logic             [            CORDIC_ANGLE_WIDTH-1:0] angle_full_s4;
  angle_t           [TRACK_READ_STAGE+1:ANGLE_LATENCY+1] angle_pipe;

  // Frame bank and stage 9
  frame_ctx_t                                            frame_data_s9;
  frame_track_ctx_t                                      track_ctx_s9;
  frame_pilot_ctx_t                                      pilot_ctx_s9;
  angle_t                                                angle_s9;
  angle_t                                                delta_s9;
  logic             [                               1:0] label_s9;
  logic                                                  locked_s9;
  position_t                                             position_s9;
  position_t                                             position_next_s9;
  logic                                                  pilot_s9;
  logic             [             LABEL_INDEX_WIDTH-1:0] label_index_s9;
  logic                                                  match_s9;
  block_t                                                block_s9;
  logic                                                  block_end_s9;
  logic                                                  armed_s9;
  frame_flags_t                                          flags_s9;
  logic                                                  commit_s9;
  logic             [                               1:0] freq_blocks_log2_s9;
  logic                                                  freq_block_s9;
  logic                                                  freq_accumulate_s9;
  logic                                                  freq_clear_s9;
  logic                                                  freq_decide_s9;
  logic                                                  freq_due_s9;
  logic                                                  freq_exact_s9;
  logic             [                ROTATION_WIDTH-1:0] pilot_slip_s9;
  class_state_t                                          class_state_s9;
  logic                                                  class_frame_s9;
  logic                                                  class_window_s9;
  logic                                                  class_coast_s9;
  logic                                                  clear_s9;
  logic                                                  handoff_apply_s9;

  // Stages 10 to 14
  frame_flags_t                                          flags_s10;
  logic                                                  class_frame_s10;
  logic                                                  held_s10;
  position_t                                             ahead_s10;
  logic                                                  ahead_window_s10;
  logic                                                  ahead_payload_s10;
  logic                                                  hold_s10;
  logic                                                  clear_s14;
  logic             [                             14:10] clear_pipe;
  logic                                                  search_s10;
  logic                                                  armed_s10;
  logic             [                               1:0] label_s10;
  logic                                                  freq_accumulate_s10;
  logic                                                  freq_clear_s10;
  logic                                                  freq_decide_s10;
  logic                                                  freq_found_s10;
  logic                                                  freq_aligned_s10;
  logic                                                  freq_quadrant_s10;
  logic                                                  freq_due_s10;
  logic                                                  freq_exact_s10;
  frame_track_ctx_t                                      base_next_s11;
  frame_track_ctx_t                                      base_next_s12;
  frame_track_ctx_t                                      base_next_s13;
  logic                                                  lose_s11;
  logic                                                  freq_handed_off_s11;
  logic                                                  lose_s12;
  logic                                                  lose_s13;
  logic                                                  detect_s13;
  frame_track_ctx_t                                      track_write_data_s13;
  frame_pilot_ctx_t                                      pilot_write_data_s13;
  frame_pilot_ctx_t                                      pilot_bank_data_s13;
  frame_ctx_t                                            frame_write_data_s13;

  position_t                                             position_s10;

  match_count_t                                          match_count_s10;

  logic             [              FRAME_MISS_WIDTH-1:0] misses_s10;
  angle_t                                                angle_s10;
  logic                                                  locked_s10;
  logic                                                  match_s10;
  logic                                                  pilot_s10;
  logic                                                  block_end_s10;
  logic                                                  handed_off_s10;
  logic                                                  class_armed_s10;
  position_t                                             position_next_s10;
  block_t                                                block_s10;
  match_count_t                                          match_count_next_s10;
  logic                                                  block_found_s10;
  logic             [                   LIMIT_WIDTH-1:0] miss_limit_s10;
  logic             [                   LIMIT_WIDTH-1:0] misses_next_s10;
  logic                                                  lose_s10;
  frame_track_ctx_t                                      base_next_s10;
  logic             [                ROTATION_WIDTH-1:0] rotation_s13;
  logic                                                  slip_event_s13;
  logic                                                  correction_event_s13;

  // Union bank
  union_ctx_t                                            union_data_s10;
  union_ctx_t                                            union_ctx_s10;
  logic                                                  window_write_s14;
  union_window_t                                         window_data_s14;
  logic                                                  freq_write_s14;
  union_freq_t                                           freq_data_s14;
  freq_kept_t                                            freq_kept_s10;
  freq_kept_t       [                             14:11] freq_kept_pipe;
  union_freq_t                                           freq_word_s14;
  logic                                                  union_write_s14;
  union_ctx_t                                            union_write_data_s14;

  // Classifier
  class_state_t                                          class_state_s10;
  class_state_t                                          class_next_s10;
  logic                                                  class_window_s10;
  logic                                                  class_first_s10;
  logic                                                  class_verdict_s10;
  logic                                                  class_store_s10;
  logic                                                  verdict_winner_s10;
  constellation_e                                        verdict_constellation_s10;
  logic                                                  announced_s10;
  constellation_e                                        announced_constellation_s10;
  logic                                                  class_write_s14;
  class_word_t                                           class_data_s14;
  logic             [                             14:11] verdict_pipe;
  logic                                                  class_sums_write_s14;

  // Update writes
  logic                                                  step_write_s12;
  logic             [              PHASE_STEP_WIDTH-1:0] step_s12;
  logic             [                             12:10] handoff_apply_pipe;
  update_value_t                                         update_value_s12;

  // Corrector adaptation
  logic                                                  increment_write_s12;
  iq_increment_t                                         increment_s12;
  logic                                                  spoil_write_s13;
  logic                                                  spoiled_s13;
  logic                                                  iq_write_s14;
  union_ctx_t                                            iq_data_s14;

  // Capture the frame pass
  assign frame_s0 = timing_frame_pass_s0.valid & timing_frame_pass_s0.strobe
      & ~timing_frame_pass_s0.drain;

  assign info_s0 = '{
          channel: timing_frame_pass_s0.channel,
          sample_count: timing_frame_pass_s0.sample_count,
          symbol_count: timing_frame_pass_s0.symbol_count,
          loop_hold: timing_frame_pass_s0.loop_hold,
          commit_pending: timing_frame_pass_s0.commit_pending,
          mode: timing_frame_pass_s0.configuration.constellation_mode,
          hierarchical: timing_frame_pass_s0.configuration.hierarchical,
          miss_limit: timing_frame_pass_s0.configuration.frame_miss_limit,
          freq_blocks_log2: timing_frame_pass_s0.configuration.freq_blocks_log2,
          iq_enable: timing_frame_pass_s0.configuration.iq_enable,
          iq_hold: timing_frame_pass_s0.configuration.iq_hold,
          iq_rate: timing_frame_pass_s0.configuration.iq_rate
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pipe <= '0;
    end else begin
      frame_pipe <= {frame_pipe[LAST_STAGE-1:1], frame_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (frame_s0) begin
      info_pipe[1] <= info_s0;
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (frame_pipe[stage-1]) begin
        info_pipe[stage] <= info_pipe[stage-1];
      end
    end
  end

  // Measure the symbol angle
  jd_cordic_vector #(
      .INPUT_WIDTH(SIGNAL_WIDTH),
      .ITERATIONS (ANGLE_ITERATIONS)
  ) u_angle (
      .clk                 (clk),
      .rst_n               (rst_n),
      .user_cordic_valid_s0(frame_s0),
      .user_cordic_x_s0    (timing_frame_pass_s0.symbol.i),
      .user_cordic_y_s0    (timing_frame_pass_s0.symbol.q),
      .cordic_user_valid   (angle_valid_s4),
      .cordic_user_angle   (angle_full_s4)
  );

  always_ff @(posedge clk) begin
    if (angle_valid_s4) begin
      angle_pipe[ANGLE_LATENCY+1] <= angle_t'(angle_full_s4 >> (CORDIC_ANGLE_WIDTH - FRAME_ANGLE_WIDTH));
    end
  end

  for (genvar stage = ANGLE_LATENCY + 2; stage <= TRACK_READ_STAGE + 1; stage++) begin : g_angle
    always_ff @(posedge clk) begin
      if (frame_pipe[stage-1]) begin
        angle_pipe[stage] <= angle_pipe[stage-1];
      end
    end
  end

  // Read the track and pilot fields at stage 8
  jd_ctx_bank #(
      .WIDTH($bits(frame_ctx_t))
  ) u_frame_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (frame_pipe[TRACK_READ_STAGE]),
      .owner_bank_read_channel (info_pipe[TRACK_READ_STAGE].channel),
      .bank_owner_read_data    (frame_data_s9),
      .owner_bank_write        (frame_pipe[13]),
      .owner_bank_write_channel(info_pipe[13].channel),
      .owner_bank_write_data   (frame_write_data_s13),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  assign track_ctx_s9 = frame_data_s9.track;
  assign pilot_ctx_s9 = frame_data_s9.pilot;
  assign angle_s9 = angle_pipe[9];

  // Decide the differential label to the nearest quarter turn
  assign delta_s9 = angle_s9 - track_ctx_s9.angle;
  assign label_s9 = 2'((delta_s9 + angle_t'(QUARTER_TURN / 2)) >> (FRAME_ANGLE_WIDTH - 2));

  // Advance the frame position
  assign locked_s9 = track_ctx_s9.locked;
  assign position_s9 = track_ctx_s9.position;
  assign position_next_s9 = (position_s9 == position_t'(FRAME_LENGTH - 1)) ? '0
      : position_s9 + position_t'(1);
  assign pilot_s9 = (position_s9 < position_t'(PILOT_LENGTH));
  assign label_index_s9 = LABEL_INDEX_WIDTH'(position_s9);

  // Compare the label with the pilot's differential label
  assign match_s9 = pilot_s9 & (position_s9 != '0)
      & (label_s9 == PILOT_DIFFERENCE_TABLE[label_index_s9]);
  assign block_end_s9 = (position_s9 == position_t'(PILOT_LENGTH - 1));

  // Count blocks since lock, the first pilot starting the next one
  assign block_s9 = ((position_s9 == '0) && (track_ctx_s9.blocks != '1))
      ? track_ctx_s9.blocks + block_t'(1) : track_ctx_s9.blocks;

  // Arm detection once the window holds only labels of this search
  assign armed_s9 = ~locked_s9 & (position_s9 >= position_t'(PILOT_DIFF_LENGTH));

  // Read the class state
  assign class_state_s9 = '{
          constellation: track_ctx_s9.class_constellation,
          known: track_ctx_s9.class_known
      };

  // Classify every blind frame that started after the handoff
  assign class_frame_s9 = frame_pipe[9] & locked_s9 & track_ctx_s9.armed
      & (info_pipe[9].mode == MODE_BLIND);
  assign class_window_s9 = class_frame_s9 & (position_s9 >= position_t'(CLASS_WINDOW_FIRST))
      & (position_s9 < position_t'(CLASS_VERDICT_POSITION));

  // Coast the loop from the first window symbol until the verdict applies
  assign class_coast_s9 = class_frame_s9 & (position_s9 >= position_t'(CLASS_WINDOW_FIRST))
      & (position_s9 < position_t'(CLASS_APPLY_POSITION));

  // Clear a held verdict outside blind mode, so that it cannot outlive its blind frames
  assign clear_s9 = frame_pipe[9] & locked_s9 & track_ctx_s9.armed
      & (info_pipe[9].mode != MODE_BLIND)
      & (position_s9 == position_t'(CLASS_VERDICT_POSITION));

  // Apply the first handoff at position 47 of its frame through the update slot, and each
  // re-estimate of an armed frame at 166, so that none moves a loop coasting through the window
  assign handoff_apply_s9 = frame_pipe[9] & locked_s9
      & ((track_ctx_s9.handed_off & ~track_ctx_s9.armed
          & (position_s9 == position_t'(HANDOFF_APPLY_WRITER)))
      | (track_ctx_s9.armed & (position_s9 == position_t'(REESTIMATE_APPLY_WRITER))));

  // Build the flags of a locked pass
  always_comb begin
    flags_s9 = '0;
    if (frame_pipe[9] && locked_s9) begin
      flags_s9.frame_lock = 1'b1;
      flags_s9.frame_start = (position_s9 == '0);
      flags_s9.pilot = pilot_s9;
      flags_s9.first_payload = (position_s9 == position_t'(PILOT_LENGTH));
      flags_s9.pilot_label = pilot_s9 ? PILOT_LABEL_TABLE[label_index_s9] : 2'd0;
      flags_s9.frame_position = position_s9;
      flags_s9.slip = flags_s9.first_payload ? pilot_slip_s9 : '0;

      // Apply a known constellation everywhere but in the window
      if (info_pipe[9].mode == MODE_BLIND) begin
        flags_s9.class_window = class_coast_s9;
        flags_s9.class_applied = class_state_s9.known & ~class_coast_s9;
        flags_s9.class_constellation = class_state_s9.constellation;
      end else if (mode_announced(info_pipe[9].mode)) begin
        flags_s9.class_applied = 1'b1;
        flags_s9.class_constellation = mode_constellation(info_pipe[9].mode);
      end
    end
  end

  // Request the commit at once without frame lock, or at the frame start
  assign commit_s9 = frame_pipe[9] & info_pipe[9].commit_pending
      & (~locked_s9 | flags_s9.frame_start);

  // Sum pilots 1 to 34 of every block from block 1 on. Pilot 35 is left out, so that the I/Q
  // image of the pilots cancels over the span.
  assign freq_blocks_log2_s9 = info_pipe[9].freq_blocks_log2;
  assign freq_block_s9 = (block_s9 != '0);
  assign freq_accumulate_s9 = frame_pipe[9] & locked_s9 & pilot_s9 & freq_block_s9 & ~block_end_s9;
  assign freq_clear_s9 = (position_s9 == '0)
      & ((block_s9 == block_t'(1)) | track_ctx_s9.handed_off);

  // Decide the handoff at the first payload symbol, which is always frame locked. The block
  // count saturates at 15, above the largest B, so lowering B later still hands off.
  assign freq_decide_s9 = frame_pipe[9] & locked_s9 & freq_block_s9
      & (position_s9 == position_t'(PILOT_LENGTH));
  assign freq_due_s9 = ((FRAME_BLOCK_WIDTH + 1)'(block_s9)
      >= ((FRAME_BLOCK_WIDTH + 1)'(1) << freq_blocks_log2_s9));

  // Mark the block B itself, the only block whose first handoff waits for a quadrant step
  assign freq_exact_s9 = ((FRAME_BLOCK_WIDTH + 1)'(block_s9)
      == ((FRAME_BLOCK_WIDTH + 1)'(1) << freq_blocks_log2_s9));

  // Register the flags and the commit request at stage 10
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s10                <= '0;
      class_frame_s10          <= 1'b0;
      frame_ingress_commit_s10 <= '0;
    end else begin
      flags_s10                      <= flags_s9;
      class_frame_s10                <= class_frame_s9;
      frame_ingress_commit_s10.valid <= commit_s9;
      if (commit_s9) begin
        frame_ingress_commit_s10.channel <= info_pipe[9].channel;
        frame_ingress_commit_s10.apply_count <= info_pipe[9].sample_count
            + sample_count_t'(COMMIT_LEAD_SAMPLES);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_s10          <= 1'b0;
      armed_s10           <= 1'b0;
      freq_accumulate_s10 <= 1'b0;
      freq_decide_s10     <= 1'b0;
    end else begin
      search_s10          <= frame_pipe[9] & ~locked_s9;
      armed_s10           <= frame_pipe[9] & armed_s9;
      freq_accumulate_s10 <= freq_accumulate_s9;
      freq_decide_s10     <= freq_decide_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_pipe[9]) begin
      label_s10         <= label_s9;
      freq_clear_s10    <= freq_clear_s9;
      freq_found_s10    <= (track_ctx_s9.misses == '0);
      freq_aligned_s10  <= pilot_ctx_s9.coherent.spoil.pilots_aligned;
      freq_quadrant_s10 <= pilot_ctx_s9.coherent.spoil.pilots_quadrant;
      freq_due_s10      <= freq_due_s9;
      freq_exact_s10    <= freq_exact_s9;
      position_s10      <= position_s9;
      match_count_s10   <= track_ctx_s9.match_count;
      misses_s10        <= track_ctx_s9.misses;
      angle_s10         <= angle_s9;
      locked_s10        <= locked_s9;
      match_s10         <= match_s9;
      pilot_s10         <= pilot_s9;
      block_end_s10     <= block_end_s9;
      position_next_s10 <= position_next_s9;
      block_s10         <= block_s9;
      handed_off_s10    <= track_ctx_s9.handed_off;
      class_armed_s10   <= track_ctx_s9.armed;
    end
  end

  // Carry the class state and the mode of the pass
  always_ff @(posedge clk) begin
    if (frame_pipe[9]) begin
      class_state_s10 <= class_state_s9;
      announced_s10 <= mode_announced(info_pipe[9].mode);
      announced_constellation_s10 <= mode_constellation(info_pipe[9].mode);
      class_first_s10 <= (position_s9 == position_t'(CLASS_WINDOW_FIRST));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_window_s10  <= 1'b0;
      class_verdict_s10 <= 1'b0;
      class_store_s10   <= 1'b0;
    end else begin
      class_window_s10  <= class_window_s9;
      class_verdict_s10 <= class_frame_s9 & (position_s9 == position_t'(CLASS_VERDICT_POSITION));
      class_store_s10   <= class_frame_s9 & (position_s9 == position_t'(CLASS_STORE_POSITION));
    end
  end

  // Store a winning verdict or the announced constellation
  assign verdict_winner_s10 = union_ctx_s10.classifier.verdict.winner;
  assign verdict_constellation_s10 = union_ctx_s10.classifier.verdict.constellation;

  always_comb begin
    class_next_s10 = class_state_s10;
    if (announced_s10) begin
      class_next_s10.constellation = announced_constellation_s10;
      class_next_s10.known = 1'b1;
    end else if (class_store_s10 && verdict_winner_s10) begin
      class_next_s10.constellation = verdict_constellation_s10;
      class_next_s10.known = 1'b1;
    end
  end

  // Count differential matches over the pilot block
  assign match_count_next_s10 = (position_s10 == '0) ? '0
      : match_count_s10 + match_count_t'(match_s10);
  assign block_found_s10 = (match_count_next_s10 >= match_count_t'(FRAME_CONFIRM_THRESHOLD));

  // Drop lock after the configured run of missed blocks
  assign miss_limit_s10 = (info_pipe[10].miss_limit == '0) ? LIMIT_WIDTH'(1)
      : LIMIT_WIDTH'(info_pipe[10].miss_limit);
  assign misses_next_s10 = LIMIT_WIDTH'(misses_s10) + LIMIT_WIDTH'(1);
  assign lose_s10 = locked_s10 & block_end_s10 & ~block_found_s10
      & (misses_next_s10 >= miss_limit_s10);

  always_comb begin
    base_next_s10 = '0;
    base_next_s10.angle = angle_s10;
    if (!locked_s10) begin
      base_next_s10.position = (position_s10 >= position_t'(PILOT_DIFF_LENGTH))
          ? position_s10 : position_s10 + position_t'(1);
    end else if (!lose_s10) begin
      base_next_s10.locked = 1'b1;
      base_next_s10.position = position_next_s10;
      base_next_s10.blocks = block_s10;
      base_next_s10.match_count = pilot_s10 ? match_count_next_s10 : match_count_s10;
      base_next_s10.misses = misses_s10;
      base_next_s10.handed_off = handed_off_s10;
      base_next_s10.armed = (position_s10 == '0) ? handed_off_s10 : class_armed_s10;
      if (block_end_s10) begin
        base_next_s10.misses = block_found_s10 ? '0 : FRAME_MISS_WIDTH'(misses_next_s10);
      end
    end
    base_next_s10.class_constellation = class_next_s10.constellation;
    base_next_s10.class_known = class_next_s10.known;
  end

  // Carry the next context to the write at stage 13
  always_ff @(posedge clk) begin
    if (frame_pipe[10]) begin
      base_next_s11 <= base_next_s10;
      lose_s11      <= lose_s10;
    end
    if (frame_pipe[11]) begin
      base_next_s12            <= base_next_s11;
      base_next_s12.handed_off <= base_next_s11.handed_off | freq_handed_off_s11;
      lose_s12                 <= lose_s11;
    end
    if (frame_pipe[12]) begin
      base_next_s13 <= base_next_s12;
      lose_s13      <= lose_s12;
    end
  end

  // Take lock at pilot 35 when the window detects the block
  always_comb begin
    track_write_data_s13 = base_next_s13;
    if (detect_s13) begin
      track_write_data_s13 = '0;
      track_write_data_s13.angle = base_next_s13.angle;
      track_write_data_s13.locked = 1'b1;
      track_write_data_s13.position = position_t'(PILOT_LENGTH);
      track_write_data_s13.class_constellation = base_next_s13.class_constellation;
      track_write_data_s13.class_known = base_next_s13.class_known;
    end
  end

  // Write the whole word on every frame pass
  // The pilot fields go back unchanged outside the pilot block. A write of the
  // track fields alone would set the shared valid bit over pilot fields left
  // from before a clear.
  always_comb begin
    pilot_bank_data_s13 = pilot_write_data_s13;
    if (spoil_write_s13) begin
      pilot_bank_data_s13.coherent.spoil.iq_spoiled = spoiled_s13;
    end
  end

  assign frame_write_data_s13 = '{track: track_write_data_s13, pilot: pilot_bank_data_s13};

  // Shared union, read at stage 9 and written at stage 14
  jd_ctx_bank #(
      .WIDTH($bits(union_ctx_t))
  ) u_union_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (frame_pipe[9]),
      .owner_bank_read_channel (info_pipe[9].channel),
      .bank_owner_read_data    (union_data_s10),
      .owner_bank_write        (union_write_s14),
      .owner_bank_write_channel(info_pipe[14].channel),
      .owner_bank_write_data   (union_write_data_s14),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  assign union_ctx_s10 = union_data_s10;

  // Coast a held payload from the verdict's union word, read in its data cycle
  assign held_s10 = class_frame_s10 & union_ctx_s10.classifier.verdict.held
      & (position_s10 > position_t'(CLASS_STORE_POSITION));

  always_comb begin
    frame_symbol_flags_s10 = flags_s10;
    frame_symbol_flags_s10.coast = held_s10;
  end

  // Decide the timing hold of the symbol two ahead. Pass 164 decides 166 before its own
  // verdict is known, so the timing coasts one symbol longer than the phase loop.
  assign ahead_s10 = position_s10 + position_t'(2);
  assign ahead_window_s10 = (ahead_s10 >= position_t'(CLASS_WINDOW_FIRST))
      & (ahead_s10 <= position_t'(CLASS_APPLY_POSITION));
  assign ahead_payload_s10 = (ahead_s10 > position_t'(CLASS_APPLY_POSITION))
      & (ahead_s10 < position_t'(FRAME_LENGTH));

  assign hold_s10 = class_frame_s10
      & (ahead_window_s10 | (ahead_payload_s10 & union_ctx_s10.classifier.verdict.held));

  assign frame_timing_hold_s10 = '{
          valid: frame_pipe[10],
          channel: info_pipe[10].channel,
          parity: info_pipe[10].symbol_count[0],
          hold: hold_s10
      };

  jd_frame_sync_window u_window (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .track_window_search_s10(search_s10),
      .track_window_armed_s10 (armed_s10),
      .track_window_label_s10 (label_s10),
      .bank_window_data_s10   (union_ctx_s10.window),
      .window_track_detect_s13(detect_s13),
      .window_bank_write_s14  (window_write_s14),
      .window_bank_data_s14   (window_data_s14)
  );

  // The estimator is placed here because the union bank has one owner, and the
  // union holds the window before lock and the lag-one sums after it.
  jd_freq_est u_freq_est (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .derotator_freq_pass_s10   (derotator_frame_pass_s10),
      .frame_freq_flags_s10      (flags_s10),
      .frame_freq_accumulate_s10 (freq_accumulate_s10),
      .frame_freq_clear_s10      (freq_clear_s10),
      .frame_freq_decide_s10     (freq_decide_s10),
      .frame_freq_handed_off_s10 (handed_off_s10),
      .frame_freq_found_s10      (freq_found_s10),
      .frame_freq_aligned_s10    (freq_aligned_s10),
      .frame_freq_quadrant_s10   (freq_quadrant_s10),
      .frame_freq_due_s10        (freq_due_s10),
      .frame_freq_exact_s10      (freq_exact_s10),
      .frame_freq_blocks_s10     (block_s10),
      .detector_freq_locked_s12  (detector_frame_iq_s12.locked),
      .detector_freq_settled_s14 (detector_frame_settled_s14),
      .bank_freq_data_s10        (union_ctx_s10.freq),
      .freq_bank_write_s14       (freq_write_s14),
      .freq_bank_data_s14        (freq_data_s14),
      .freq_frame_handed_off_s11 (freq_handed_off_s11),
      .freq_derotator_handoff_s26(freq_derotator_handoff_s26)
  );

  // Carry the bits that an estimator write puts back
  assign freq_kept_s10 = '{
          high: union_ctx_s10.freq.kept_high,
          middle: union_ctx_s10.freq.kept_middle[IQ_FIELD_LSB-FREQ_KEPT_MIDDLE_LSB-1:0],
          low: union_ctx_s10.freq.kept_low
      };

  always_ff @(posedge clk) begin
    if (frame_pipe[10]) begin
      freq_kept_pipe[11] <= freq_kept_s10;
    end
    if (frame_pipe[11]) begin
      freq_kept_pipe[12] <= freq_kept_pipe[11];
    end
    if (frame_pipe[12]) begin
      freq_kept_pipe[13] <= freq_kept_pipe[12];
    end
    if (frame_pipe[13]) begin
      freq_kept_pipe[14] <= freq_kept_pipe[13];
    end
  end

  // Put back the verdict bits and the bits below the field. The field follows with the
  // corrector's write, so a write-back of the same pass merges with the estimator's write.
  always_comb begin
    freq_word_s14 = freq_data_s14;
    freq_word_s14.kept_high = freq_kept_pipe[14].high;
    freq_word_s14.kept_middle = FREQ_KEPT_MIDDLE_BITS'(freq_kept_pipe[14].middle);
    freq_word_s14.kept_low = freq_kept_pipe[14].low;
  end

  // The classifier owns the union from position 36 of every frame after the handoff
  jd_classifier u_classifier (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .derotator_class_pass_s10(derotator_frame_pass_s10),
      .frame_class_window_s10  (class_window_s10),
      .frame_class_first_s10   (class_first_s10),
      .frame_class_verdict_s10 (class_verdict_s10),
      .frame_class_kept_s10    (class_state_s10.constellation),
      .frame_class_known_s10   (class_state_s10.known),
      .bank_class_data_s10     (union_ctx_s10.classifier),
      .class_bank_write_s14    (class_write_s14),
      .class_bank_data_s14     (class_data_s14),
      .class_regs_event_s14    (frame_regs_class_event_s14)
  );

  // Adapt the I/Q corrector from the sign pairs of the payload
  jd_frame_sync_iq u_iq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_iq_frame_s9       (frame_pipe[9]),
      .track_iq_locked_s9      (locked_s9),
      .track_iq_armed_s9       (track_ctx_s9.armed),
      .track_iq_class_known_s9 (track_ctx_s9.class_known),
      .track_iq_position_s9    (position_s9),
      .track_iq_spoiled_s9     (pilot_ctx_s9.coherent.spoil.iq_spoiled),
      .track_iq_loop_hold_s9   (info_pipe[9].loop_hold),
      .track_iq_mode_s9        (info_pipe[9].mode),
      .track_iq_hierarchical_s9(info_pipe[9].hierarchical),
      .track_iq_enable_s9      (info_pipe[9].iq_enable),
      .track_iq_hold_s9        (info_pipe[9].iq_hold),
      .track_iq_rate_s9        (info_pipe[9].iq_rate),
      .bank_iq_data_s10        (union_ctx_s10),
      .track_iq_block_found_s10(block_found_s10),
      .detector_iq_signs_s12   (detector_frame_iq_s12),
      .pilot_iq_step_zero_s12  (step_s12 == '0),
      .iq_update_increment_s12 (increment_write_s12),
      .iq_update_value_s12     (increment_s12),
      .iq_track_spoil_write_s13(spoil_write_s13),
      .iq_track_spoiled_s13    (spoiled_s13),
      .iq_bank_write_s14       (iq_write_s14),
      .iq_bank_data_s14        (iq_data_s14)
  );

  // Carry the clear and the verdict pass to the union write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pipe   <= '0;
      verdict_pipe <= '0;
    end else begin
      clear_pipe   <= {clear_pipe[13:10], clear_s9};
      verdict_pipe <= {verdict_pipe[13:11], class_verdict_s10};
    end
  end

  assign clear_s14 = clear_pipe[14];
  assign class_sums_write_s14 = class_write_s14 & ~verdict_pipe[14];

  // Write whichever member this pass owns
  assign union_write_s14 = window_write_s14 | freq_write_s14 | class_write_s14 | clear_s14
      | iq_write_s14;

  // The window and the classifier's sums fill the word. Every other layout leaves bits 70 to
  // 96 to the corrector's field, which the pass writes as the adaptation gives it. The
  // estimator's word takes precedence over the write-back, whose field it then carries.
  always_comb begin
    if (window_write_s14) begin
      union_write_data_s14 = union_ctx_t'(window_data_s14);
    end else if (class_sums_write_s14) begin
      union_write_data_s14 = union_ctx_t'(class_data_s14);
    end else begin
      if (clear_s14) begin
        union_write_data_s14 = '0;
      end else if (freq_write_s14) begin
        union_write_data_s14 = union_ctx_t'(freq_word_s14);
      end else if (class_write_s14) begin
        union_write_data_s14 = union_ctx_t'(class_data_s14);
      end else begin
        union_write_data_s14 = iq_data_s14;
      end
      union_write_data_s14.iq.field = iq_data_s14.iq.field;
    end
  end

  jd_frame_sync_pilot u_pilot (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .track_pilot_frame_s9            (frame_pipe[9]),
      .track_pilot_context_s9          (pilot_ctx_s9),
      .track_pilot_locked_s9           (locked_s9),
      .track_pilot_position_s9         (position_s9),
      .track_pilot_block_s9            (block_s9),
      .track_pilot_mode_s9             (info_pipe[9].mode),
      .track_pilot_constellation_s9    (flags_s9.class_constellation),
      .track_pilot_class_known_s9      (track_ctx_s9.class_known),
      .track_pilot_freq_blocks_log2_s9 (freq_blocks_log2_s9),
      .track_pilot_hierarchical_s9     (info_pipe[9].hierarchical),
      .track_pilot_loop_hold_s9        (info_pipe[9].loop_hold),
      .track_pilot_held_s10            (union_ctx_s10.classifier.verdict.held),
      .track_pilot_found_s10           (block_found_s10),
      .derotator_pilot_symbol_s10      (derotator_frame_pass_s10.symbol),
      .pilot_track_slip_s9             (pilot_slip_s9),
      .pilot_track_rotation_s13        (rotation_s13),
      .pilot_track_slip_event_s13      (slip_event_s13),
      .pilot_track_correction_event_s13(correction_event_s13),
      .pilot_track_step_write_s12      (step_write_s12),
      .pilot_track_step_s12            (step_s12),
      .pilot_track_context_s13         (pilot_write_data_s13)
  );

  // Carry the handoff apply to the update write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_apply_pipe <= '0;
    end else begin
      handoff_apply_pipe <= {handoff_apply_pipe[11:10], handoff_apply_s9};
    end
  end

  // Pick the one update of the pass. A step and an increment both come from position 32,
  // and an increment requires a zero step.
  always_comb begin
    update_value_s12 = '{kind: UPDATE_PHASE_STEP, payload: UPDATE_PAYLOAD_WIDTH'(step_s12)};
    if (increment_write_s12) begin
      update_value_s12 = '{kind: UPDATE_INCREMENT, payload: increment_s12.i};
    end else if (handoff_apply_pipe[12]) begin
      update_value_s12 = '{kind: UPDATE_HANDOFF, payload: '0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_derotator_update_s13 <= '0;
    end else begin
      frame_derotator_update_s13.valid <= step_write_s12 | increment_write_s12
          | handoff_apply_pipe[12];
      if (frame_pipe[12]) begin
        frame_derotator_update_s13.channel <= info_pipe[12].channel;
        frame_derotator_update_s13.apply_count <= info_pipe[12].symbol_count
            + symbol_count_t'(UPDATE_LEAD_SYMBOLS);
        frame_derotator_update_s13.value <= update_value_s12;
        frame_derotator_update_s13.increment_q <= increment_write_s12 ? increment_s12.q : '0;
      end
    end
  end

  // Report the outcome of every frame pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_regs_status_s14 <= '0;
    end else begin
      frame_regs_status_s14.valid <= frame_pipe[13];
      if (frame_pipe[13]) begin
        frame_regs_status_s14.channel       <= info_pipe[13].channel;
        frame_regs_status_s14.frame_lock    <= track_write_data_s13.locked;
        frame_regs_status_s14.rotation      <= rotation_s13;
        frame_regs_status_s14.lock_acquired <= detect_s13;
        frame_regs_status_s14.lock_lost     <= lose_s13;
        frame_regs_status_s14.slip          <= slip_event_s13;
        frame_regs_status_s14.correction    <= correction_event_s13;
      end
    end
  end

endmodule
