// Derotator and phase loop
module jd_derotator
  import jd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  symbol_pass_t        timing_derotator_pass_s0,
    output rotated_pass_t       derotator_symbol_pass_s10,
    output freq_integrator_t    derotator_detector_freq_s10,
    output derotator_status_t   derotator_registers_status_s10,
    input  phase_error_write_t  detector_derotator_error,
    input  update_write_t       frame_derotator_update,
    input  freq_handoff_write_t freq_derotator_handoff,
    input  channel_clear_t      ingress_ctx_clear
);

  localparam int unsigned LAST_STAGE = DEROTATOR_LATENCY;
  localparam int unsigned WRITE_STAGE = 4;
  localparam int unsigned ROTATE_STAGE = 3;
  localparam int unsigned HANDOFF_FRAC_BITS = HANDOFF_SHIFT;
  localparam int unsigned HANDOFF_SUM_WIDTH = FREQ_WIDTH + 1;

  typedef logic signed [HANDOFF_SUM_WIDTH-1:0] handoff_sum_t;

  localparam handoff_sum_t HANDOFF_MAX = handoff_sum_t'((1 << (HANDOFF_WIDTH - 1)) - 1);
  localparam handoff_sum_t HANDOFF_MIN = -HANDOFF_MAX - 1;
  localparam handoff_sum_t HANDOFF_ROUNDING = handoff_sum_t'(1) <<< (HANDOFF_FRAC_BITS - 1);

  typedef struct packed {
    logic           drain;
    logic           strobe;
    channel_t       channel;
    sample_count_t  sample_count;
    symbol_count_t  symbol_count;
    logic           loop_hold;
    logic           commit_pending;
    symbol_config_t configuration;
  } pass_info_t;

  logic update_s0;
  pass_info_t info_s0;

  logic [LAST_STAGE:1] valid;
  logic [LAST_STAGE:1] update;
  pass_info_t info[LAST_STAGE:1];
  complex_t symbol[ROTATE_STAGE:1];
  freq_integrator_t freq[LAST_STAGE:WRITE_STAGE+1];

  derotator_ctx_t bank_context_s1;
  loop_error_t queue_loop_error_s1;
  logic update_slot_due_s1;
  update_value_t update_slot_value_s1;
  update_store_t store_value_s0;
  update_store_t store_value_s1;
  freq_handoff_t slot_loop_handoff_s1;
  logic [PHASE_STEP_WIDTH-1:0] slot_loop_step_s1;
  logic slot_correct_due_s1;
  iq_increment_t slot_correct_increment_s1;

  phase_t loop_cordic_phase_s3;
  phase_t loop_derotator_phase_s4;
  freq_integrator_t loop_derotator_freq_s4;
  derotator_ctx_t bank_write_context_s4;
  logic [1:0] cordic_correct_quadrant_s3;
  // The corrector follows the first ten of the fourteen turns
  /* verilator lint_off UNUSEDSIGNAL */
  logic [jd_cordic_rotate_table_pkg::CORDIC_ITERATIONS-1:0] cordic_correct_direction;
  /* verilator lint_on UNUSEDSIGNAL */
  iq_coeff_t correct_derotator_coeff_s4;
  logic signed [IQ_CORDIC_WIDTH-1:0] correct_cordic_image_x_s9;
  logic signed [IQ_CORDIC_WIDTH-1:0] correct_cordic_image_y_s9;
  iq_coeff_t correct_derotator_coeff_s10;
  logic correct_derotator_clamp_s10;
  complex_t cordic_derotator_symbol_s10;

  handoff_sum_t handoff_rounded;
  freq_handoff_t handoff_clamped;
  logic handoff_write;
  channel_t handoff_channel;
  freq_handoff_t handoff_value;
  logic [UPDATE_SLOT_COUNT_WIDTH-1:0] update_apply_count;
  logic [UPDATE_SLOT_COUNT_WIDTH-1:0] update_count_s0;
  logic increment_write;
  update_store_t increment_value;
  update_store_t update_store[NUM_CHANNELS];

  rotated_pass_t pass_s10;

  // Touch loop state on symbol passes only
  assign update_s0 = timing_derotator_pass_s0.valid && timing_derotator_pass_s0.strobe
      && !timing_derotator_pass_s0.drain;

  assign info_s0 = '{
          drain: timing_derotator_pass_s0.drain,
          strobe: timing_derotator_pass_s0.strobe,
          channel: timing_derotator_pass_s0.channel,
          sample_count: timing_derotator_pass_s0.sample_count,
          symbol_count: timing_derotator_pass_s0.symbol_count,
          loop_hold: timing_derotator_pass_s0.loop_hold,
          commit_pending: timing_derotator_pass_s0.commit_pending,
          configuration: timing_derotator_pass_s0.configuration
      };

  // Store phase, frequency and coefficient per channel
  jd_ctx_bank #(
      .WIDTH       ($bits(derotator_ctx_t)),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (update_s0),
      .owner_bank_read_channel (timing_derotator_pass_s0.channel),
      .bank_owner_read_data    (bank_context_s1),
      .owner_bank_write        (update[WRITE_STAGE]),
      .owner_bank_write_channel(info[WRITE_STAGE].channel),
      .owner_bank_write_data   (bank_write_context_s4),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Queue the errors of the phase detector
  jd_ctx_queue #(
      .WIDTH       (LOOP_ERROR_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (ERROR_SLOTS),
      .COUNT_WIDTH (SYMBOL_COUNT_WIDTH)
  ) u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .consumer_queue_read   (update_s0),
      .consumer_queue_channel(timing_derotator_pass_s0.channel),
      .consumer_queue_count  (timing_derotator_pass_s0.symbol_count),
      .queue_consumer_error  (queue_loop_error_s1),
      .producer_queue_write  (detector_derotator_error.valid),
      .producer_queue_channel(detector_derotator_error.channel),
      .producer_queue_count  (detector_derotator_error.symbol_count),
      .producer_queue_error  (detector_derotator_error.error),
      .ingress_ctx_clear     (ingress_ctx_clear)
  );

  // Round and clamp the handoff to the store word, then register it
  assign handoff_rounded = (handoff_sum_t'(freq_derotator_handoff.freq) + HANDOFF_ROUNDING)
      >>> HANDOFF_FRAC_BITS;

  always_comb begin
    handoff_clamped = freq_handoff_t'(handoff_rounded);
    if (handoff_rounded > HANDOFF_MAX) begin
      handoff_clamped = freq_handoff_t'(HANDOFF_MAX);
    end else if (handoff_rounded < HANDOFF_MIN) begin
      handoff_clamped = freq_handoff_t'(HANDOFF_MIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_write <= 1'b0;
    end else begin
      handoff_write <= freq_derotator_handoff.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (freq_derotator_handoff.valid) begin
      handoff_channel <= freq_derotator_handoff.channel;
      handoff_value   <= handoff_clamped;
    end
  end

  // Hold the phase step, handoff apply or coefficient increment until its symbol
  assign update_apply_count = frame_derotator_update.apply_count[UPDATE_SLOT_COUNT_WIDTH-1:0];
  assign update_count_s0 = timing_derotator_pass_s0.symbol_count[UPDATE_SLOT_COUNT_WIDTH-1:0];

  jd_ctx_slot #(
      .WIDTH       ($bits(update_value_t)),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COUNT_WIDTH (UPDATE_SLOT_COUNT_WIDTH)
  ) u_update_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .producer_slot_write      (frame_derotator_update.valid),
      .producer_slot_channel    (frame_derotator_update.channel),
      .producer_slot_value      (frame_derotator_update.value),
      .producer_slot_apply_count(update_apply_count),
      .consumer_slot_read       (update_s0),
      .consumer_slot_channel    (timing_derotator_pass_s0.channel),
      .consumer_slot_count      (update_count_s0),
      .slot_consumer_due        (update_slot_due_s1),
      .slot_consumer_value      (update_slot_value_s1),
      .ingress_ctx_clear        (ingress_ctx_clear)
  );

  // Store the handoff and the imaginary increment per channel
  assign increment_write = frame_derotator_update.valid
      && (frame_derotator_update.value.kind == UPDATE_INCREMENT);
  assign increment_value = update_store_t'(frame_derotator_update.increment_q);

  always_ff @(posedge clk) begin
    if (handoff_write) begin
      update_store[handoff_channel] <= update_store_t'(handoff_value);
    end
    if (increment_write) begin
      update_store[frame_derotator_update.channel] <= increment_value;
    end
  end

  // Read the store at s0, a write of the same cycle is not seen
  assign store_value_s0 = update_store[timing_derotator_pass_s0.channel];

  always_ff @(posedge clk) begin
    if (update_s0) begin
      store_value_s1 <= store_value_s0;
    end
  end

  // Carry the pass along the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid  <= '0;
      update <= '0;
    end else begin
      valid  <= {valid[LAST_STAGE-1:1], timing_derotator_pass_s0.valid};
      update <= {update[LAST_STAGE-1:1], update_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (timing_derotator_pass_s0.valid) begin
      info[1] <= info_s0;
    end
    if (update_s0) begin
      symbol[1] <= timing_derotator_pass_s0.symbol;
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid[stage-1]) begin
        info[stage] <= info[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= ROTATE_STAGE; stage++) begin : g_symbol
    always_ff @(posedge clk) begin
      if (update[stage-1]) begin
        symbol[stage] <= symbol[stage-1];
      end
    end
  end

  for (genvar stage = WRITE_STAGE + 1; stage <= LAST_STAGE; stage++) begin : g_freq
    always_ff @(posedge clk) begin
      if (update[stage-1]) begin
        if (stage == WRITE_STAGE + 1) begin
          freq[stage] <= loop_derotator_freq_s4;
        end else begin
          freq[stage] <= freq[stage-1];
        end
      end
    end
  end

  // Decode the due update
  assign slot_loop_step_s1 = (update_slot_due_s1 && update_slot_value_s1.kind == UPDATE_PHASE_STEP)
      ? update_slot_value_s1.payload[PHASE_STEP_WIDTH-1:0] : '0;
  assign slot_loop_handoff_s1 = (update_slot_due_s1 && update_slot_value_s1.kind == UPDATE_HANDOFF)
      ? freq_handoff_t'(store_value_s1) : '0;
  assign slot_correct_due_s1 = update_slot_due_s1
      && (update_slot_value_s1.kind == UPDATE_INCREMENT);

  assign slot_correct_increment_s1 = '{
          q: iq_increment_word_t'(store_value_s1[IQ_INCREMENT_WIDTH-1:0]),
          i: iq_increment_word_t'(update_slot_value_s1.payload)
      };

  // Update the loop
  jd_phase_loop u_loop (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .derotator_loop_update_s1(update[1]),
      .derotator_loop_hold_s1  (info[1].loop_hold),
      .derotator_loop_alpha_s1 (info[1].configuration.phase_alpha),
      .derotator_loop_beta_s1  (info[1].configuration.phase_beta),
      .bank_loop_phase_s1      (bank_context_s1.phase),
      .bank_loop_freq_s1       (bank_context_s1.freq),
      .queue_loop_error_s1     (queue_loop_error_s1),
      .slot_loop_handoff_s1    (slot_loop_handoff_s1),
      .slot_loop_step_s1       (slot_loop_step_s1),
      .loop_cordic_phase_s3    (loop_cordic_phase_s3),
      .loop_derotator_phase_s4 (loop_derotator_phase_s4),
      .loop_derotator_freq_s4  (loop_derotator_freq_s4)
  );

  // Form the conjugate image of the symbol
  jd_iq_correct u_correct (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .derotator_correct_update_s1(update[1]),
      .derotator_correct_enable_s1(info[1].configuration.iq_enable),
      .bank_correct_coeff_s1      (bank_context_s1.coeff),
      .slot_correct_due_s1        (slot_correct_due_s1),
      .slot_correct_increment_s1  (slot_correct_increment_s1),
      .derotator_correct_symbol_s2(symbol[2]),
      .cordic_correct_quadrant_s3 (cordic_correct_quadrant_s3),
      .cordic_correct_direction   (cordic_correct_direction[IQ_CORDIC_STEPS-1:0]),
      .correct_derotator_coeff_s4 (correct_derotator_coeff_s4),
      .correct_cordic_image_x_s9  (correct_cordic_image_x_s9),
      .correct_cordic_image_y_s9  (correct_cordic_image_y_s9),
      .correct_derotator_coeff_s10(correct_derotator_coeff_s10),
      .correct_derotator_clamp_s10(correct_derotator_clamp_s10)
  );

  // Write phase, frequency and coefficient back together
  assign bank_write_context_s4 = '{
          phase: loop_derotator_phase_s4,
          freq: loop_derotator_freq_s4,
          coeff: correct_derotator_coeff_s4
      };

  // Rotate by the new phase and take the image off
  jd_cordic_rotate u_cordic (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .loop_cordic_valid_s3       (update[ROTATE_STAGE]),
      .loop_cordic_phase_s3       (loop_cordic_phase_s3),
      .loop_cordic_symbol_s3      (symbol[ROTATE_STAGE]),
      .cordic_correct_quadrant_s3 (cordic_correct_quadrant_s3),
      .cordic_correct_direction   (cordic_correct_direction),
      .correct_cordic_image_x_s9  (correct_cordic_image_x_s9),
      .correct_cordic_image_y_s9  (correct_cordic_image_y_s9),
      .cordic_derotator_symbol_s10(cordic_derotator_symbol_s10)
  );

  // Leave with a zero symbol when the pass carries none
  always_comb begin
    pass_s10 = '{
        valid: valid[LAST_STAGE],
        drain: info[LAST_STAGE].drain,
        strobe: info[LAST_STAGE].strobe,
        channel: info[LAST_STAGE].channel,
        sample_count: info[LAST_STAGE].sample_count,
        symbol_count: info[LAST_STAGE].symbol_count,
        loop_hold: info[LAST_STAGE].loop_hold,
        commit_pending: info[LAST_STAGE].commit_pending,
        configuration: rotated_config(info[LAST_STAGE].configuration),
        symbol: update[LAST_STAGE] ? cordic_derotator_symbol_s10 : '0
    };
  end

  assign derotator_symbol_pass_s10 = pass_s10;

  assign derotator_detector_freq_s10 = update[LAST_STAGE] ? freq[LAST_STAGE] : '0;

  // Report the coefficient of every symbol pass
  assign derotator_registers_status_s10 = '{
          valid: update[LAST_STAGE],
          channel: info[LAST_STAGE].channel,
          coeff: update[LAST_STAGE] ? correct_derotator_coeff_s10 : '0,
          clamp: update[LAST_STAGE] && correct_derotator_clamp_s10
      };

endmodule
