// I/Q corrector adaptation
module jd_frame_sync_iq
  import jd_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        track_iq_frame_s9,
    input  logic                                        track_iq_locked_s9,
    input  logic                                        track_iq_armed_s9,
    input  logic                                        track_iq_class_known_s9,
    input  logic                [FRAME_COUNT_WIDTH-1:0] track_iq_position_s9,
    input  logic                                        track_iq_spoiled_s9,
    input  logic                                        track_iq_loop_hold_s9,
    input  constellation_mode_e                         track_iq_mode_s9,
    input  logic                                        track_iq_hierarchical_s9,
    input  logic                                        track_iq_enable_s9,
    input  logic                                        track_iq_hold_s9,
    input  logic                [    IQ_RATE_WIDTH-1:0] track_iq_rate_s9,
    input  union_ctx_t                                  bank_iq_data_s10,
    input  logic                                        track_iq_block_found_s10,
    input  iq_signs_t                                   detector_iq_signs_s12,
    input  logic                                        pilot_iq_step_zero_s12,
    output logic                                        iq_update_increment_s12,
    output iq_increment_t                               iq_update_value_s12,
    output logic                                        iq_track_spoil_write_s13,
    output logic                                        iq_track_spoiled_s13,
    output logic                                        iq_bank_write_s14,
    output union_ctx_t                                  iq_bank_data_s14
);

  localparam int unsigned SHIFT_WIDTH = $clog2(IQ_RATE_BASE_SHIFT + (1 << IQ_RATE_WIDTH));
  localparam int unsigned WIDE_WIDTH = IQ_SUM_WIDTH + 1;

  typedef logic [FRAME_COUNT_WIDTH-1:0] position_t;
  typedef logic signed [IQ_SUM_WIDTH-1:0] sum_t;
  typedef logic signed [WIDE_WIDTH-1:0] wide_t;

  localparam position_t DECISION_POSITION = position_t'(PILOT_RESOLVE_LENGTH);
  localparam position_t SPOIL_FIRST = position_t'(PILOT_RESOLVE_LENGTH + 1);
  localparam position_t VERDICT_POSITION = position_t'(CLASS_VERDICT_POSITION);
  localparam position_t CARRY_FIRST = position_t'(CLASS_STORE_POSITION);
  localparam position_t ADD_FIRST = position_t'(CLASS_APPLY_POSITION);

  // What a locked pass does with the field and the spoil flag
  typedef struct packed {
    logic spoil_first;
    logic spoil;
    logic verdict;
    logic add;
    logic decision;
  } kind_t;

  // Verdict bits that a write-back puts back as the pass read them
  typedef struct packed {
    logic           held;
    logic           winner;
    constellation_e constellation;
  } verdict_bits_t;

  kind_t kind_s9;
  logic spoil_s9;
  logic carry_s9;
  logic held_check_s9;
  logic fail_s9;
  logic lock_gated_s9;

  logic active_s10;
  kind_t kind_s10;
  logic carry_s10;
  logic held_check_s10;
  logic fail_s10;
  logic lock_gated_s10;
  logic spoiled_s10;
  logic [IQ_RATE_WIDTH-1:0] rate_s10;
  iq_field_t field_s10;
  verdict_bits_t verdict_s10;
  logic held_s10;
  logic write_back_s10;
  logic decide_s10;

  logic active_s11;
  kind_t kind_s11;
  logic fail_s11;
  logic lock_gated_s11;
  logic spoiled_s11;
  iq_field_t field_s11;
  verdict_bits_t verdict_s11;
  logic write_back_s11;
  logic decide_s11;
  iq_increment_t increment_s11;

  logic active_s12;
  kind_t kind_s12;
  logic fail_read_s12;
  logic lock_gated_s12;
  logic spoiled_s12;
  iq_field_t field_s12;
  verdict_bits_t verdict_s12;
  logic write_back_s12;
  logic decide_s12;
  iq_increment_t increment_s12;
  logic fail_s12;

  logic active_s13;
  kind_t kind_s13;
  logic fail_s13;
  logic spoiled_s13;
  iq_field_t field_s13;
  verdict_bits_t verdict_s13;
  logic write_back_s13;
  iq_pair_t pair_re_s13;
  iq_pair_t pair_im_s13;
  iq_field_t field_next_s13;
  union_ctx_t word_next_s13;
  logic unused_signs;

  // Shift a sum by the adaptation gain and clamp it to the increment range
  function automatic iq_increment_word_t increment(sum_t sum, logic [IQ_RATE_WIDTH-1:0] rate);
    sum_t shifted;
    iq_increment_word_t result;
    shifted = sum >>> (SHIFT_WIDTH'(IQ_RATE_BASE_SHIFT) + SHIFT_WIDTH'(rate));
    if (shifted > sum_t'(IQ_INCREMENT_LIMIT)) begin
      result = iq_increment_word_t'(IQ_INCREMENT_LIMIT);
    end else if (shifted < -sum_t'(IQ_INCREMENT_LIMIT)) begin
      result = -iq_increment_word_t'(IQ_INCREMENT_LIMIT);
    end else begin
      result = iq_increment_word_t'(shifted);
    end
    return result;
  endfunction

  function automatic sum_t add_saturate(sum_t sum, iq_pair_t pair);
    wide_t wide;
    sum_t  result;
    wide = wide_t'(sum) + wide_t'(pair);
    if (wide > wide_t'(IQ_SUM_LIMIT)) begin
      result = sum_t'(IQ_SUM_LIMIT);
    end else if (wide < -wide_t'(IQ_SUM_LIMIT)) begin
      result = -sum_t'(IQ_SUM_LIMIT);
    end else begin
      result = sum_t'(wide);
    end
    return result;
  endfunction

  // The pass and channel of the sign pair are those of the frame pass
  assign unused_signs = ^{detector_iq_signs_s12.valid, detector_iq_signs_s12.channel};

  // Classify the pass by its frame position
  assign spoil_s9 = (track_iq_position_s9 >= SPOIL_FIRST)
      && (track_iq_position_s9 < VERDICT_POSITION);

  assign kind_s9 = '{
          spoil_first: track_iq_position_s9 == SPOIL_FIRST,
          spoil: spoil_s9,
          verdict: track_iq_armed_s9 && (track_iq_position_s9 == VERDICT_POSITION),
          add: track_iq_position_s9 >= ADD_FIRST,
          decision: track_iq_position_s9 == DECISION_POSITION
      };
  assign carry_s9 = (track_iq_position_s9 >= CARRY_FIRST)
      || (track_iq_position_s9 < DECISION_POSITION);
  assign held_check_s9 = track_iq_position_s9 >= CARRY_FIRST;

  // Fail on the controls and the class state, and later on the lock state where decisions need it
  assign fail_s9 = ~track_iq_enable_s9 | track_iq_hold_s9 | track_iq_loop_hold_s9
      | ((track_iq_mode_s9 == MODE_BLIND) & ~track_iq_class_known_s9);
  assign lock_gated_s9 = mode_acquisition_set(track_iq_mode_s9, track_iq_hierarchical_s9);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s10 <= 1'b0;
    end else begin
      active_s10 <= track_iq_frame_s9 & track_iq_locked_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (track_iq_frame_s9) begin
      kind_s10       <= kind_s9;
      carry_s10      <= carry_s9;
      held_check_s10 <= held_check_s9;
      fail_s10       <= fail_s9;
      lock_gated_s10 <= lock_gated_s9;
      spoiled_s10    <= track_iq_spoiled_s9;
      rate_s10       <= track_iq_rate_s9;
    end
  end

  // Read the field and the verdict bits of the union word
  assign field_s10 = bank_iq_data_s10.iq.field;
  assign verdict_s10 = '{
          held: bank_iq_data_s10.classifier.verdict.held,
          winner: bank_iq_data_s10.classifier.verdict.winner,
          constellation: bank_iq_data_s10.classifier.verdict.constellation
      };
  assign held_s10 = verdict_s10.held & held_check_s10;

  assign write_back_s10 = active_s10 & (carry_s10 | kind_s10.decision) & field_s10.live;
  assign decide_s10 = active_s10 & kind_s10.decision & field_s10.live & track_iq_block_found_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s11 <= 1'b0;
      active_s12 <= 1'b0;
      active_s13 <= 1'b0;
    end else begin
      active_s11 <= active_s10;
      active_s12 <= active_s11;
      active_s13 <= active_s12;
    end
  end

  // Form both increments while the pass waits for its sign pair
  always_ff @(posedge clk) begin
    if (active_s10) begin
      kind_s11        <= kind_s10;
      fail_s11        <= fail_s10 | held_s10;
      lock_gated_s11  <= lock_gated_s10;
      spoiled_s11     <= spoiled_s10;
      field_s11       <= field_s10;
      verdict_s11     <= verdict_s10;
      write_back_s11  <= write_back_s10;
      decide_s11      <= decide_s10;
      increment_s11.i <= increment(field_s10.sum_re, rate_s10);
      increment_s11.q <= increment(field_s10.sum_im, rate_s10);
    end
  end

  always_ff @(posedge clk) begin
    if (active_s11) begin
      kind_s12       <= kind_s11;
      fail_read_s12  <= fail_s11;
      lock_gated_s12 <= lock_gated_s11;
      spoiled_s12    <= spoiled_s11;
      field_s12      <= field_s11;
      verdict_s12    <= verdict_s11;
      write_back_s12 <= write_back_s11;
      decide_s12     <= decide_s11;
      increment_s12  <= increment_s11;
    end
  end

  // Complete the failure with the lock state and decide at position 32
  assign fail_s12 = fail_read_s12 | (lock_gated_s12 & ~detector_iq_signs_s12.locked);

  assign iq_update_increment_s12 = active_s12 & decide_s12 & ~fail_s12 & pilot_iq_step_zero_s12;
  assign iq_update_value_s12 = increment_s12;

  always_ff @(posedge clk) begin
    if (active_s12) begin
      kind_s13       <= kind_s12;
      fail_s13       <= fail_s12;
      spoiled_s13    <= spoiled_s12;
      field_s13      <= field_s12;
      verdict_s13    <= verdict_s12;
      write_back_s13 <= write_back_s12;
      pair_re_s13    <= detector_iq_signs_s12.pair_re;
      pair_im_s13    <= detector_iq_signs_s12.pair_im;
    end
  end

  // Spoil the frame's field from position 33 to 163
  assign iq_track_spoil_write_s13 = active_s13 & kind_s13.spoil;
  assign iq_track_spoiled_s13 = (spoiled_s13 & ~kind_s13.spoil_first) | fail_s13;

  // Start the field at the verdict, then carry it until the decision consumes it
  always_comb begin
    field_next_s13 = field_s13;
    if (kind_s13.verdict) begin
      field_next_s13 = '{live: ~spoiled_s13 & ~fail_s13, sum_re: '0, sum_im: '0};
    end else if (write_back_s13) begin
      field_next_s13.live = ~fail_s13 & ~kind_s13.decision;
      if (kind_s13.add) begin
        field_next_s13.sum_re = add_saturate(field_s13.sum_re, pair_re_s13);
        field_next_s13.sum_im = add_saturate(field_s13.sum_im, pair_im_s13);
      end
    end
  end

  // Rebuild the verdict word around the field. Every word that holds live set has the
  // verdict layout, written by the verdict pass, the clear at 164 or a write-back.
  always_comb begin
    word_next_s13 = '0;
    word_next_s13.classifier.verdict.held = verdict_s13.held;
    word_next_s13.classifier.verdict.winner = verdict_s13.winner;
    word_next_s13.classifier.verdict.constellation = verdict_s13.constellation;
    word_next_s13.iq.field = field_next_s13;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_bank_write_s14 <= 1'b0;
    end else begin
      iq_bank_write_s14 <= active_s13 & write_back_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (active_s13) begin
      iq_bank_data_s14 <= word_next_s13;
    end
  end

endmodule
