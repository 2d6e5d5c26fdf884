// Pilot rotation and slip
module jd_frame_sync_pilot
  import jd_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        track_pilot_frame_s9,
    input  frame_pilot_ctx_t                            track_pilot_context_s9,
    input  logic                                        track_pilot_locked_s9,
    input  logic                [FRAME_COUNT_WIDTH-1:0] track_pilot_position_s9,
    input  logic                [FRAME_BLOCK_WIDTH-1:0] track_pilot_block_s9,
    input  constellation_mode_e                         track_pilot_mode_s9,
    input  constellation_e                              track_pilot_constellation_s9,
    input  logic                                        track_pilot_class_known_s9,
    input  logic                [                  1:0] track_pilot_freq_blocks_log2_s9,
    input  logic                                        track_pilot_hierarchical_s9,
    input  logic                                        track_pilot_loop_hold_s9,
    input  logic                                        track_pilot_held_s10,
    input  logic                                        track_pilot_found_s10,
    input  complex_t                                    derotator_pilot_symbol_s10,
    output logic                [   ROTATION_WIDTH-1:0] pilot_track_slip_s9,
    output logic                [   ROTATION_WIDTH-1:0] pilot_track_rotation_s13,
    output logic                                        pilot_track_slip_event_s13,
    output logic                                        pilot_track_correction_event_s13,
    output logic                                        pilot_track_step_write_s12,
    output logic                [ PHASE_STEP_WIDTH-1:0] pilot_track_step_s12,
    output frame_pilot_ctx_t                            pilot_track_context_s13
);

  localparam int unsigned TERM_SHIFT = 6;
  localparam int unsigned TERM_WIDTH = SIGNAL_WIDTH - TERM_SHIFT;
  localparam int unsigned MAGNITUDE_WIDTH = PILOT_SUM_WIDTH - 1;
  localparam int unsigned TAN_WIDTH = 8;
  localparam int unsigned TAN_SPLIT = TAN_WIDTH / 2;
  localparam int unsigned PRODUCT_WIDTH = MAGNITUDE_WIDTH + TAN_WIDTH;
  localparam int unsigned TAN_COUNT = 3;
  localparam int unsigned FINE_COUNT = 4;
  localparam int unsigned SECTOR_WIDTH = 5;
  localparam int unsigned MAX_SUM = (1 << (PILOT_SUM_WIDTH - 1)) - 1;
  localparam int unsigned SLIP_BLOCK_WIDTH = FRAME_BLOCK_WIDTH + 1;
  localparam int unsigned LABEL_INDEX_WIDTH = $clog2(PILOT_LENGTH);

  typedef logic signed [TERM_WIDTH-1:0] term_t;
  typedef logic signed [PILOT_SUM_WIDTH-1:0] pilot_sum_t;
  typedef logic [MAGNITUDE_WIDTH-1:0] magnitude_t;
  typedef logic [PRODUCT_WIDTH-1:0] product_t;
  typedef logic [SECTOR_WIDTH-1:0] sector_t;
  typedef logic [ROTATION_STEP_WIDTH-1:0] step_t;
  typedef logic [PHASE_STEP_WIDTH-1:0] fine_t;
  typedef logic [ROTATION_WIDTH-1:0] rotation_t;
  typedef logic [(1<<LABEL_INDEX_WIDTH)-1:0][1:0] quadrant_table_t;

  // Tangents of 11.25, 22.5 and 33.75 degrees times 256
  localparam logic [TAN_COUNT-1:0][TAN_WIDTH-1:0] TANGENTS = {8'd171, 8'd106, 8'd51};

  // Tangents of 5.625, 16.875, 28.125 and 39.375 degrees times 256, midway between those above
  localparam logic [FINE_COUNT-1:0][TAN_WIDTH-1:0] FINE_TANGENTS = {8'd210, 8'd137, 8'd78, 8'd25};

  // Quadrant index of each pilot, zero past the pilot block
  function automatic quadrant_table_t pilot_quadrants();
    quadrant_table_t table_value;
    table_value = '0;
    for (int k = 0; k < PILOT_LENGTH; k++) begin
      table_value[k] = {PILOT_LABELS[k][1], PILOT_LABELS[k][1] ^ PILOT_LABELS[k][0]};
    end
    return table_value;
  endfunction

  localparam quadrant_table_t PILOT_QUADRANTS = pilot_quadrants();

  frame_pilot_ctx_t pilot_ctx_s9;
  logic accumulate_s9;
  logic resolve_s9;
  logic store_s9;
  logic deferring_s9;
  magnitude_t magnitude_i_s9;
  magnitude_t magnitude_q_s9;

  logic frame_s10;
  logic accumulate_s10;
  logic resolve_s10;
  logic load_s10;
  logic [1:0] quadrant_s10;
  frame_pilot_ctx_t pilot_ctx_s10;
  logic vertical_s10;
  magnitude_t major_s10;
  magnitude_t minor_s10;
  logic negative_i_s10;
  logic negative_q_s10;
  constellation_mode_e mode_s10;
  logic unidentified_s10;
  logic slip_allowed_s10;
  logic step_enable_s10;
  term_t symbol_i_s10;
  term_t symbol_q_s10;
  term_t term_i_s10;
  term_t term_q_s10;
  pilot_sum_t sum_i_next_s10;
  pilot_sum_t sum_q_next_s10;
  product_t [TAN_COUNT-1:0] scaled_low_s10;
  product_t [TAN_COUNT-1:0] scaled_high_s10;
  product_t [FINE_COUNT-1:0] fine_low_s10;
  product_t [FINE_COUNT-1:0] fine_high_s10;

  logic frame_s11;
  logic resolve_s11;
  frame_pilot_ctx_t pilot_ctx_s11;
  logic vertical_s11;
  magnitude_t minor_s11;
  logic negative_i_s11;
  logic negative_q_s11;
  constellation_mode_e mode_s11;
  logic unidentified_s11;
  logic slip_allowed_s11;
  logic step_enable_s11;
  logic trusted_s11;
  product_t [TAN_COUNT-1:0] scaled_low_s11;
  product_t [TAN_COUNT-1:0] scaled_high_s11;
  product_t [FINE_COUNT-1:0] fine_low_s11;
  product_t [FINE_COUNT-1:0] fine_high_s11;
  logic [TAN_COUNT-1:0] crossings_s11;
  logic [FINE_COUNT-1:0] fine_crossings_s11;
  logic held_s11;

  logic frame_s12;
  logic resolve_s12;
  frame_pilot_ctx_t pilot_ctx_s12;
  logic vertical_s12;
  logic [TAN_COUNT-1:0] crossings_s12;
  logic [FINE_COUNT-1:0] fine_crossings_s12;
  logic held_s12;
  logic negative_i_s12;
  logic negative_q_s12;
  constellation_mode_e mode_s12;
  logic unidentified_s12;
  logic slip_allowed_s12;
  logic step_enable_s12;
  logic trusted_s12;
  logic act_s12;
  logic [1:0] crossing_count_s12;
  logic [2:0] octant_sector_s12;
  sector_t sector_s12;
  sector_t residual_s12;
  logic aligned_s12;
  logic quadrant_s12;
  step_t step_s12;
  logic negative_step_s12;
  step_t rounded_step_s12;
  rotation_t rotation_s12;
  logic symmetric_s12;
  logic slip_s12;
  logic correction_s12;
  logic [2:0] fine_count_s12;
  logic [3:0] fine_octant_s12;
  fine_t centered_s12;
  fine_t fine_step_s12;
  fine_t nearest_s12;
  fine_t excess_s12;
  logic near_s12;
  step_t fine_judged_s12;
  step_t judged_s12;
  fine_t written_s12;

  frame_pilot_ctx_t pilot_ctx_s13;

  // Negate with saturation at the most negative value
  function automatic term_t negate_term(term_t value);
    if (value == {1'b1, {(TERM_WIDTH - 1) {1'b0}}}) begin
      return {1'b0, {(TERM_WIDTH - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic pilot_sum_t add_saturate(pilot_sum_t sum, term_t term);
    logic signed [PILOT_SUM_WIDTH:0] wide;
    wide = (PILOT_SUM_WIDTH + 1)'(sum) + (PILOT_SUM_WIDTH + 1)'(term);
    if (wide > $signed((PILOT_SUM_WIDTH + 1)'(MAX_SUM))) begin
      return pilot_sum_t'(MAX_SUM);
    end
    if (wide < -$signed((PILOT_SUM_WIDTH + 1)'(MAX_SUM))) begin
      return -pilot_sum_t'(MAX_SUM);
    end
    return pilot_sum_t'(wide);
  endfunction

  function automatic magnitude_t magnitude(pilot_sum_t value);
    return magnitude_t'(value[PILOT_SUM_WIDTH-1] ? -value : value);
  endfunction

  // Multiply by bits first to last of a constant with shifts and adds
  function automatic product_t scale(magnitude_t value, logic [TAN_WIDTH-1:0] factor,
                                     int unsigned first, int unsigned last);
    product_t product;
    product = '0;
    for (int bit_index = first; bit_index <= last; bit_index++) begin
      if (factor[bit_index]) begin
        product += product_t'(value) << bit_index;
      end
    end
    return product;
  endfunction

  // Take the pilot fields of the frame bank word
  assign pilot_ctx_s9 = track_pilot_context_s9;

  assign accumulate_s9 = track_pilot_frame_s9 & track_pilot_locked_s9
      & (track_pilot_position_s9 < FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH));
  assign resolve_s9 = track_pilot_frame_s9 & track_pilot_locked_s9
      & (track_pilot_position_s9 == FRAME_COUNT_WIDTH'(PILOT_RESOLVE_LENGTH));

  // Keep the symmetry and report unit of the frame start. A commit applies
  // about 16 pilots later, so pilot 32 may already run with the new mode.
  assign store_s9 = accumulate_s9 & (track_pilot_position_s9 == '0);

  // Report the stored slip only after the first pilot block since lock
  assign pilot_track_slip_s9 = ((track_pilot_block_s9 != '0) && pilot_ctx_s9.slipped)
      ? pilot_ctx_s9.rotation : '0;

  // A channel that can defer its first handoff acquires through block B+2
  assign deferring_s9 = mode_acquisition_set(track_pilot_mode_s9, track_pilot_hierarchical_s9);

  assign magnitude_i_s9 = magnitude(pilot_ctx_s9.coherent.total.sum_i);
  assign magnitude_q_s9 = magnitude(pilot_ctx_s9.coherent.total.sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_s10      <= 1'b0;
      accumulate_s10 <= 1'b0;
      resolve_s10    <= 1'b0;
    end else begin
      frame_s10      <= track_pilot_frame_s9;
      accumulate_s10 <= accumulate_s9;
      resolve_s10    <= resolve_s9;
    end
  end

  // Order the sum's components by size
  always_ff @(posedge clk) begin
    if (track_pilot_frame_s9) begin
      load_s10 <= (track_pilot_position_s9 == '0);
      quadrant_s10 <= PILOT_QUADRANTS[LABEL_INDEX_WIDTH'(track_pilot_position_s9)];
      pilot_ctx_s10 <= pilot_ctx_s9;
      if (store_s9) begin
        pilot_ctx_s10.octant_symmetry <= (track_pilot_constellation_s9 == CONST_8PSK);
        pilot_ctx_s10.octant_unit <= (track_pilot_mode_s9 == MODE_8PSK)
            | (track_pilot_mode_s9 == MODE_BLIND);
      end
      vertical_s10 <= ~(magnitude_q_s9 <= magnitude_i_s9);
      major_s10 <= (magnitude_q_s9 <= magnitude_i_s9) ? magnitude_i_s9 : magnitude_q_s9;
      minor_s10 <= (magnitude_q_s9 <= magnitude_i_s9) ? magnitude_q_s9 : magnitude_i_s9;
      negative_i_s10 <= pilot_ctx_s9.coherent.total.sum_i[PILOT_SUM_WIDTH-1];
      negative_q_s10 <= pilot_ctx_s9.coherent.total.sum_q[PILOT_SUM_WIDTH-1];
      mode_s10 <= track_pilot_mode_s9;
      unidentified_s10 <= (track_pilot_mode_s9 == MODE_BLIND) & ~track_pilot_class_known_s9;
      slip_allowed_s10 <= SLIP_BLOCK_WIDTH'(track_pilot_block_s9)
          > (SLIP_BLOCK_WIDTH'(1) << track_pilot_freq_blocks_log2_s9) + SLIP_BLOCK_WIDTH'(1)
          + SLIP_BLOCK_WIDTH'(deferring_s9);
      step_enable_s10 <= ~track_pilot_loop_hold_s9;
    end
  end

  // Strip the pilot from the derotated symbol
  assign symbol_i_s10 = term_t'(derotator_pilot_symbol_s10.i >>> TERM_SHIFT);
  assign symbol_q_s10 = term_t'(derotator_pilot_symbol_s10.q >>> TERM_SHIFT);

  always_comb begin
    unique case (quadrant_s10)
      2'd0: begin
        term_i_s10 = symbol_i_s10;
        term_q_s10 = symbol_q_s10;
      end
      2'd1: begin
        term_i_s10 = symbol_q_s10;
        term_q_s10 = negate_term(symbol_i_s10);
      end
      2'd2: begin
        term_i_s10 = negate_term(symbol_i_s10);
        term_q_s10 = negate_term(symbol_q_s10);
      end
      default: begin
        term_i_s10 = negate_term(symbol_q_s10);
        term_q_s10 = symbol_i_s10;
      end
    endcase
  end

  // Load the sum at the first pilot, add after it
  always_comb begin
    if (load_s10) begin
      sum_i_next_s10 = pilot_sum_t'(term_i_s10);
      sum_q_next_s10 = pilot_sum_t'(term_q_s10);
    end else begin
      sum_i_next_s10 = add_saturate(pilot_ctx_s10.coherent.total.sum_i, term_i_s10);
      sum_q_next_s10 = add_saturate(pilot_ctx_s10.coherent.total.sum_q, term_q_s10);
    end
  end

  // Scale the larger component by each tangent, in two halves
  always_comb begin
    for (int k = 0; k < TAN_COUNT; k++) begin
      scaled_low_s10[k]  = scale(major_s10, TANGENTS[k], 0, TAN_SPLIT - 1);
      scaled_high_s10[k] = scale(major_s10, TANGENTS[k], TAN_SPLIT, TAN_WIDTH - 1);
    end
    for (int k = 0; k < FINE_COUNT; k++) begin
      fine_low_s10[k]  = scale(major_s10, FINE_TANGENTS[k], 0, TAN_SPLIT - 1);
      fine_high_s10[k] = scale(major_s10, FINE_TANGENTS[k], TAN_SPLIT, TAN_WIDTH - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_s11   <= 1'b0;
      resolve_s11 <= 1'b0;
    end else begin
      frame_s11   <= frame_s10;
      resolve_s11 <= resolve_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_s10) begin
      pilot_ctx_s11 <= pilot_ctx_s10;
      if (accumulate_s10) begin
        pilot_ctx_s11.coherent.total.sum_i <= sum_i_next_s10;
        pilot_ctx_s11.coherent.total.sum_q <= sum_q_next_s10;
      end
      vertical_s11     <= vertical_s10;
      minor_s11        <= minor_s10;
      scaled_low_s11   <= scaled_low_s10;
      scaled_high_s11  <= scaled_high_s10;
      fine_low_s11     <= fine_low_s10;
      fine_high_s11    <= fine_high_s10;
      held_s11         <= track_pilot_held_s10 & (mode_s10 == MODE_BLIND);
      negative_i_s11   <= negative_i_s10;
      negative_q_s11   <= negative_q_s10;
      mode_s11         <= mode_s10;
      unidentified_s11 <= unidentified_s10;
      slip_allowed_s11 <= slip_allowed_s10;
      step_enable_s11  <= step_enable_s10;
      trusted_s11      <= track_pilot_found_s10;
    end
  end

  // Compare the smaller component with each scaled boundary
  always_comb begin
    for (int k = 0; k < TAN_COUNT; k++) begin
      crossings_s11[k] = (product_t'(minor_s11) << TAN_WIDTH)
          >= scaled_low_s11[k] + scaled_high_s11[k];
    end
    for (int k = 0; k < FINE_COUNT; k++) begin
      fine_crossings_s11[k] = (product_t'(minor_s11) << TAN_WIDTH)
          >= fine_low_s11[k] + fine_high_s11[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_s12   <= 1'b0;
      resolve_s12 <= 1'b0;
    end else begin
      frame_s12   <= frame_s11;
      resolve_s12 <= resolve_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_s11) begin
      pilot_ctx_s12      <= pilot_ctx_s11;
      vertical_s12       <= vertical_s11;
      crossings_s12      <= crossings_s11;
      fine_crossings_s12 <= fine_crossings_s11;
      held_s12           <= held_s11;
      negative_i_s12     <= negative_i_s11;
      negative_q_s12     <= negative_q_s11;
      mode_s12           <= mode_s11;
      unidentified_s12   <= unidentified_s11;
      slip_allowed_s12   <= slip_allowed_s11;
      step_enable_s12    <= step_enable_s11;
      trusted_s12        <= trusted_s11;
    end
  end

  // Find the sector in 11.25-degree units, less the 45-degree pilot offset
  assign crossing_count_s12 = 2'(crossings_s12[0]) + 2'(crossings_s12[1]) + 2'(crossings_s12[2]);
  assign octant_sector_s12  = vertical_s12 ? 3'd7 - 3'(crossing_count_s12) : 3'(crossing_count_s12);

  always_comb begin
    unique case ({
      negative_i_s12, negative_q_s12
    })
      2'b00:   sector_s12 = sector_t'(octant_sector_s12);
      2'b10:   sector_s12 = sector_t'(15) - sector_t'(octant_sector_s12);
      2'b11:   sector_s12 = sector_t'(16) + sector_t'(octant_sector_s12);
      default: sector_s12 = sector_t'(31) - sector_t'(octant_sector_s12);
    endcase
  end

  assign residual_s12 = sector_s12 - sector_t'(4);

  // Mark a sum within 11.25 degrees of the right rotation, which needs no step
  assign aligned_s12  = (residual_s12 == '0) | (residual_s12 == sector_t'(31));

  // Round to the resolution of the mode
  always_comb begin
    unique case (mode_s12)
      MODE_8PSK: step_s12 = {3'((residual_s12 + sector_t'(2)) >> 2), 1'b0};
      MODE_BLIND, MODE_16QAM, MODE_64QAM: step_s12 = 4'((residual_s12 + sector_t'(1)) >> 1);
      default: step_s12 = {2'((residual_s12 + sector_t'(4)) >> 3), 2'b00};
    endcase
  end

  // Mark a sum within 11.25 degrees of a turn by 90, 180 or 270 degrees
  assign quadrant_s12 = (residual_s12 == sector_t'(7)) | (residual_s12 == sector_t'(8))
      | (residual_s12 == sector_t'(15)) | (residual_s12 == sector_t'(16))
      | (residual_s12 == sector_t'(23)) | (residual_s12 == sector_t'(24));

  // Find the sector rounded to the nearest 11.25 degrees for the step after a held payload
  assign fine_count_s12 = 3'(fine_crossings_s12[0]) + 3'(fine_crossings_s12[1])
      + 3'(fine_crossings_s12[2]) + 3'(fine_crossings_s12[3]);
  assign fine_octant_s12 = vertical_s12 ? 4'd8 - 4'(fine_count_s12) : 4'(fine_count_s12);

  always_comb begin
    unique case ({
      negative_i_s12, negative_q_s12
    })
      2'b00:   centered_s12 = fine_t'(fine_octant_s12);
      2'b10:   centered_s12 = fine_t'(16) - fine_t'(fine_octant_s12);
      2'b11:   centered_s12 = fine_t'(16) + fine_t'(fine_octant_s12);
      default: centered_s12 = fine_t'(0) - fine_t'(fine_octant_s12);
    endcase
  end

  assign fine_step_s12 = centered_s12 - fine_t'(4);

  // Judge the fine step against the nearest multiple of the symmetry, so that a drift of
  // up to 11.25 degrees from the coast neither hides a slip nor raises a correction
  assign nearest_s12 = pilot_ctx_s12.octant_symmetry
      ? {3'((fine_step_s12 + fine_t'(2)) >> 2), 2'b00}
      : {2'((fine_step_s12 + fine_t'(4)) >> 3), 3'b000};
  assign excess_s12 = fine_step_s12 - nearest_s12;
  assign near_s12 = (excess_s12 == '0) | (excess_s12 == fine_t'(1)) | (excess_s12 == '1);
  assign fine_judged_s12 = near_s12 ? step_t'(nearest_s12 >> 1)
      : step_t'((fine_step_s12 + fine_t'(1)) >> 1);

  assign judged_s12 = held_s12 ? fine_judged_s12 : step_s12;
  assign written_s12 = held_s12 ? fine_step_s12 : {step_s12, 1'b0};

  // Round to the stored report unit, a tie away from zero
  assign negative_step_s12 = judged_s12[ROTATION_STEP_WIDTH-1]
      & (judged_s12[ROTATION_STEP_WIDTH-2:0] != '0);

  always_comb begin
    if (pilot_ctx_s12.octant_unit) begin
      rounded_step_s12 = judged_s12 + step_t'(1) - step_t'(negative_step_s12);
      rotation_s12 = rotation_t'(rounded_step_s12 >> 1);
    end else begin
      rounded_step_s12 = judged_s12 + step_t'(2) - step_t'(negative_step_s12);
      rotation_s12 = rotation_t'(rounded_step_s12 >> 2);
    end
  end

  // Split a reported step into slip and correction by the stored symmetry. A blind channel
  // that has never identified its constellation has no symmetry, so its steps are corrections.
  assign symmetric_s12 = pilot_ctx_s12.octant_symmetry ? ~judged_s12[0]
      : (judged_s12[1:0] == 2'b00);
  assign slip_s12 = slip_allowed_s12 & (judged_s12 != '0) & symmetric_s12 & ~unidentified_s12;
  assign correction_s12 = slip_allowed_s12 & (judged_s12 != '0)
      & (~symmetric_s12 | unidentified_s12);

  // Act only on a block whose labels through pilot 32 reach the confirm threshold, the count
  // that the corrector's decision takes. Any other block resolves as a zero step.
  assign act_s12 = resolve_s12 & trusted_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_track_slip_event_s13       <= 1'b0;
      pilot_track_correction_event_s13 <= 1'b0;
    end else begin
      pilot_track_slip_event_s13       <= act_s12 & slip_s12;
      pilot_track_correction_event_s13 <= act_s12 & correction_s12;
    end
  end

  // Hand the written step to the update write, which the frame sync registers. The corrector
  // takes the step unmasked, and decides only on a found block, which is a trusted one.
  assign pilot_track_step_write_s12 = act_s12 & step_enable_s12 & (written_s12 != '0);
  assign pilot_track_step_s12 = written_s12;

  always_ff @(posedge clk) begin
    if (frame_s12) begin
      pilot_ctx_s13 <= pilot_ctx_s12;
      if (resolve_s12) begin
        pilot_ctx_s13.rotation <= act_s12 ? rotation_s12 : '0;
        pilot_ctx_s13.slipped  <= act_s12 & slip_s12;
      end

      // Leave both judgements in the idle sum for the estimator's pass at position 36
      if (resolve_s12) begin
        pilot_ctx_s13.coherent.spoil.pilots_aligned  <= act_s12 & aligned_s12;
        pilot_ctx_s13.coherent.spoil.pilots_quadrant <= act_s12 & quadrant_s12;
      end
    end
  end

  assign pilot_track_rotation_s13 = pilot_ctx_s13.rotation;
  assign pilot_track_context_s13  = pilot_ctx_s13;

endmodule
