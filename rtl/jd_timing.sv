// Timing recovery
module jd_timing
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic               clk,
    input  logic               rst_n,
    input  gained_pass_t       agc_timing_pass_s0,
    output symbol_pass_t       timing_derotator_pass_s12,
    output timing_status_t     timing_regs_status_s12,
    input  timing_hold_write_t frame_timing_hold,
    input  channel_clear_t     ingress_ctx_clear
);

  localparam int unsigned STAGES = TIMING_LATENCY;
  localparam int unsigned EVENT_STAGE = 3;
  localparam int unsigned GARDNER_STAGE = 11;

  typedef struct packed {
    logic           drain;
    channel_t       channel;
    sample_count_t  sample_count;
    logic           loop_hold;
    logic           commit_pending;
    symbol_config_t configuration;
  } pass_info_t;

  logic                [          STAGES:0] valid_s;
  logic                [          STAGES:0] active_s;
  pass_info_t          [          STAGES:0] info_s;
  logic                [STAGES:EVENT_STAGE] strobe_s;
  logic                [STAGES:EVENT_STAGE] mid_s;
  symbol_count_t       [STAGES:EVENT_STAGE] symbol_count_s;

  logic                                     nco_bank_read_s0;
  channel_t                                 nco_bank_read_channel_s0;
  timing_nco_ctx_t                          nco_bank_read_data_s1;
  logic                                     nco_bank_write_s5;
  channel_t                                 nco_bank_write_channel_s5;
  timing_nco_ctx_t                          nco_bank_write_data_s5;
  logic                                     queue_read_s2;
  channel_t                                 queue_read_channel_s2;
  symbol_count_t                            queue_read_count_s2;
  timing_error_t                            queue_read_error_s3;
  history_t            [               3:0] farrow_points_s2;
  history_word_t       [               3:0] farrow_points_i_s2;
  history_word_t       [               3:0] farrow_points_q_s2;
  logic                [FRACTION_WIDTH-1:0] farrow_fraction_s3;
  complex_t                                 interpolant_s12;
  logic                                     gardner_bank_read_s11;
  channel_t                                 gardner_bank_read_channel_s11;
  timing_gardner_ctx_t                      gardner_bank_read_data_s12;
  logic                                     gardner_bank_write_s13;
  channel_t                                 gardner_bank_write_channel_s13;
  timing_gardner_ctx_t                      gardner_bank_write_data_s13;
  logic                                     queue_write_s15;
  channel_t                                 queue_write_channel_s15;
  symbol_count_t                            queue_write_count_s15;
  timing_error_t                            queue_write_error_s15;
  timing_error_t                            gardner_error_s15;
  logic                                     hold_s15;
  history_level_t                           level_s0;
  history_level_t                           level_s11;

  // Carry the pass fields down the stages
  assign valid_s[0] = agc_timing_pass_s0.valid;
  assign active_s[0] = agc_timing_pass_s0.valid && !agc_timing_pass_s0.drain;
  assign info_s[0] = '{
          drain: agc_timing_pass_s0.drain,
          channel: agc_timing_pass_s0.channel,
          sample_count: agc_timing_pass_s0.sample_count,
          loop_hold: agc_timing_pass_s0.loop_hold,
          commit_pending: agc_timing_pass_s0.commit_pending,
          configuration: symbol_config(agc_timing_pass_s0.configuration)
      };

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[stage]  <= 1'b0;
        active_s[stage] <= 1'b0;
      end else begin
        valid_s[stage]  <= valid_s[stage-1];
        active_s[stage] <= active_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s[stage-1]) begin
        info_s[stage] <= info_s[stage-1];
      end
    end
  end

  for (genvar stage = EVENT_STAGE + 1; stage <= STAGES; stage++) begin : g_event_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        strobe_s[stage] <= 1'b0;
        mid_s[stage] <= 1'b0;
      end else begin
        strobe_s[stage] <= strobe_s[stage-1];
        mid_s[stage] <= mid_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (active_s[stage-1]) begin
        symbol_count_s[stage] <= symbol_count_s[stage-1];
      end
    end
  end

  // Take the history level of each pass where it rounds and where it scales back
  assign level_s0  = history_level(agc_timing_pass_s0.configuration.gain_target);
  assign level_s11 = history_level(info_s[GARDNER_STAGE].configuration.gain_target);

  // NCO, instants and loop update
  jd_timing_nco u_nco (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .timing_nco_active_s0     (active_s[0]),
      .timing_nco_channel_s0    (agc_timing_pass_s0.channel),
      .timing_nco_sample_s0     (agc_timing_pass_s0.sample),
      .timing_nco_level_s0      (level_s0),
      .timing_nco_alpha_s0      (agc_timing_pass_s0.configuration.timing_alpha),
      .timing_nco_beta_s0       (agc_timing_pass_s0.configuration.timing_beta),
      .nco_bank_read_s0         (nco_bank_read_s0),
      .nco_bank_read_channel_s0 (nco_bank_read_channel_s0),
      .bank_nco_read_data_s1    (nco_bank_read_data_s1),
      .nco_bank_write_s5        (nco_bank_write_s5),
      .nco_bank_write_channel_s5(nco_bank_write_channel_s5),
      .nco_bank_write_data_s5   (nco_bank_write_data_s5),
      .nco_queue_read_s2        (queue_read_s2),
      .nco_queue_channel_s2     (queue_read_channel_s2),
      .nco_queue_count_s2       (queue_read_count_s2),
      .queue_nco_error_s3       (queue_read_error_s3),
      .nco_farrow_points_s2     (farrow_points_s2),
      .nco_farrow_fraction_s3   (farrow_fraction_s3),
      .nco_event_strobe_s3      (strobe_s[EVENT_STAGE]),
      .nco_event_mid_s3         (mid_s[EVENT_STAGE]),
      .nco_event_symbol_count_s3(symbol_count_s[EVENT_STAGE])
  );

  jd_ctx_bank #(
      .WIDTH       ($bits(timing_nco_ctx_t)),
      .NUM_CHANNELS(CHANNELS)
  ) u_nco_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (nco_bank_read_s0),
      .owner_bank_read_channel (nco_bank_read_channel_s0),
      .bank_owner_read_data    (nco_bank_read_data_s1),
      .owner_bank_write        (nco_bank_write_s5),
      .owner_bank_write_channel(nco_bank_write_channel_s5),
      .owner_bank_write_data   (nco_bank_write_data_s5),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Error queue between the detector and the loop update
  jd_ctx_queue #(
      .WIDTH       (TIMING_ERROR_WIDTH),
      .NUM_CHANNELS(CHANNELS),
      .SLOTS       (ERROR_SLOTS),
      .COUNT_WIDTH (SYMBOL_COUNT_WIDTH)
  ) u_error_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .consumer_queue_read   (queue_read_s2),
      .consumer_queue_channel(queue_read_channel_s2),
      .consumer_queue_count  (queue_read_count_s2),
      .queue_consumer_error  (queue_read_error_s3),
      .producer_queue_write  (queue_write_s15),
      .producer_queue_channel(queue_write_channel_s15),
      .producer_queue_count  (queue_write_count_s15),
      .producer_queue_error  (queue_write_error_s15),
      .ingress_ctx_clear     (ingress_ctx_clear)
  );

  // Interpolate I and Q
  for (genvar point = 0; point < 4; point++) begin : g_point
    assign farrow_points_i_s2[point] = farrow_points_s2[point].i;
    assign farrow_points_q_s2[point] = farrow_points_s2[point].q;
  end

  jd_farrow u_farrow_i (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .nco_farrow_valid_s2           (active_s[2]),
      .nco_farrow_points_s2          (farrow_points_i_s2),
      .nco_farrow_fraction_s3        (farrow_fraction_s3),
      .timing_farrow_level_s11       (level_s11),
      .farrow_gardner_interpolant_s12(interpolant_s12.i)
  );

  jd_farrow u_farrow_q (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .nco_farrow_valid_s2           (active_s[2]),
      .nco_farrow_points_s2          (farrow_points_q_s2),
      .nco_farrow_fraction_s3        (farrow_fraction_s3),
      .timing_farrow_level_s11       (level_s11),
      .farrow_gardner_interpolant_s12(interpolant_s12.q)
  );

  // Gardner detector
  jd_gardner u_gardner (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .timing_gardner_active_s11      (active_s[GARDNER_STAGE]),
      .timing_gardner_channel_s11     (info_s[GARDNER_STAGE].channel),
      .timing_gardner_strobe_s11      (strobe_s[GARDNER_STAGE]),
      .timing_gardner_mid_s11         (mid_s[GARDNER_STAGE]),
      .timing_gardner_symbol_count_s11(symbol_count_s[GARDNER_STAGE]),
      .timing_gardner_target_s11      (info_s[GARDNER_STAGE].configuration.gain_target),
      .farrow_gardner_interpolant_s12 (interpolant_s12),
      .gardner_bank_read_s11          (gardner_bank_read_s11),
      .gardner_bank_read_channel_s11  (gardner_bank_read_channel_s11),
      .bank_gardner_read_data_s12     (gardner_bank_read_data_s12),
      .gardner_bank_write_s13         (gardner_bank_write_s13),
      .gardner_bank_write_channel_s13 (gardner_bank_write_channel_s13),
      .gardner_bank_write_data_s13    (gardner_bank_write_data_s13),
      .gardner_queue_write_s15        (queue_write_s15),
      .gardner_queue_channel_s15      (queue_write_channel_s15),
      .gardner_queue_count_s15        (queue_write_count_s15),
      .gardner_queue_error_s15        (gardner_error_s15)
  );

  jd_ctx_bank #(
      .WIDTH       ($bits(timing_gardner_ctx_t)),
      .NUM_CHANNELS(CHANNELS)
  ) u_gardner_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (gardner_bank_read_s11),
      .owner_bank_read_channel (gardner_bank_read_channel_s11),
      .bank_owner_read_data    (gardner_bank_read_data_s12),
      .owner_bank_write        (gardner_bank_write_s13),
      .owner_bank_write_channel(gardner_bank_write_channel_s13),
      .owner_bank_write_data   (gardner_bank_write_data_s13),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Zero the error of a symbol that the frame sync held two symbols earlier
  jd_timing_hold #(
      .CHANNELS(CHANNELS)
  ) u_hold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_timing_hold       (frame_timing_hold),
      .ingress_ctx_clear       (ingress_ctx_clear),
      .gardner_hold_channel_s15(queue_write_channel_s15),
      .gardner_hold_parity_s15 (queue_write_count_s15[0]),
      .hold_gardner_hold_s15   (hold_s15)
  );

  assign queue_write_error_s15 = hold_s15 ? '0 : gardner_error_s15;

  // Hand the symbol to the derotator
  assign timing_derotator_pass_s12 = '{
          valid: valid_s[STAGES],
          drain: info_s[STAGES].drain,
          strobe: strobe_s[STAGES],
          channel: info_s[STAGES].channel,
          sample_count: info_s[STAGES].sample_count,
          symbol_count: active_s[STAGES] ? symbol_count_s[STAGES] : '0,
          loop_hold: info_s[STAGES].loop_hold,
          commit_pending: info_s[STAGES].commit_pending,
          configuration: info_s[STAGES].configuration,
          symbol: strobe_s[STAGES] ? interpolant_s12 : '0
      };

  assign timing_regs_status_s12 = '{
          valid: active_s[STAGES],
          channel: info_s[STAGES].channel,
          strobe: strobe_s[STAGES]
      };

endmodule
