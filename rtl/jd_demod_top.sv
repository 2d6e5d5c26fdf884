// Demodulator top level
module jd_demod_top
  import jd_pkg::*;
#(
    // Keep the parameter name of the port map, although it hides the package constant.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Sample stream from the channelizer
    input  logic     [IN_TDATA_WIDTH-1:0] chz_dmd_tdata,
    input  channel_t                      chz_dmd_tdest,
    input  logic                          chz_dmd_tvalid,
    output logic                          dmd_chz_tready,

    // Symbol stream to the decoder
    output logic     [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata,
    output logic     [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser,
    output channel_t                       dmd_dec_tdest,
    output logic                           dmd_dec_tvalid,
    input  logic                           dec_dmd_tready,

    // Control from the host
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_awaddr,
    input  logic [                2:0] host_dmd_awprot,
    input  logic                       host_dmd_awvalid,
    output logic                       dmd_host_awready,
    input  logic [AXIL_DATA_WIDTH-1:0] host_dmd_wdata,
    input  logic [AXIL_STRB_WIDTH-1:0] host_dmd_wstrb,
    input  logic                       host_dmd_wvalid,
    output logic                       dmd_host_wready,
    output logic [                1:0] dmd_host_bresp,
    output logic                       dmd_host_bvalid,
    input  logic                       host_dmd_bready,
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_araddr,
    input  logic [                2:0] host_dmd_arprot,
    input  logic                       host_dmd_arvalid,
    output logic                       dmd_host_arready,
    output logic [AXIL_DATA_WIDTH-1:0] dmd_host_rdata,
    output logic [                1:0] dmd_host_rresp,
    output logic                       dmd_host_rvalid,
    input  logic                       host_dmd_rready,
    output logic                       dmd_host_irq
);

  // Reset
  logic rst_sync_n;

  // The context banks sweep their clear words within the register block's
  // initialization, so the store is ready with the registers
  localparam logic ContextReady = 1'b1;

  // Registers and ingress
  logic                [NUM_CHANNELS-1:0] regs_ingress_enable;
  logic                [NUM_CHANNELS-1:0] regs_ingress_loop_hold;
  logic                [NUM_CHANNELS-1:0] regs_ingress_commit_pending;
  logic                [NUM_CHANNELS-1:0] regs_ingress_restart_busy;
  logic                [NUM_CHANNELS-1:0] regs_ingress_drain_busy;
  logic                                   regs_ingress_ready;
  logic                                   ingress_ready;
  config_read_t                           ingress_regs_config_read;
  chan_config_t                           regs_ingress_config;
  logic                [NUM_CHANNELS-1:0] ingress_regs_busy;
  logic                                   ingress_regs_drain_done_valid;
  channel_t                               ingress_regs_drain_done_channel;
  logic                                   ingress_regs_sample_accepted;
  logic                                   ingress_regs_sample_discarded;
  issue_pass_t                            ingress_agc_pass;
  channel_clear_t                         ingress_ctx_clear;

  // Sample section
  gained_pass_t                           agc_timing_pass;
  agc_status_t                            agc_regs_status;
  symbol_pass_t                           timing_symbol_pass;
  timing_status_t                         timing_regs_status;

  // Symbol section
  rotated_pass_t                          derotator_symbol_pass;
  freq_integrator_t                       derotator_detector_freq;
  derotator_status_t                      derotator_regs_status;
  frame_flags_t                           frame_symbol_flags;
  timing_hold_write_t                     frame_timing_hold;
  commit_request_t                        frame_ingress_commit;
  update_write_t                          frame_derotator_update;
  freq_handoff_write_t                    freq_derotator_handoff;
  frame_status_t                          frame_regs_status;
  class_event_t                           frame_regs_class_event;
  phase_error_write_t                     detector_derotator_error;
  iq_signs_t                              detector_frame_iq;
  logic                                   detector_frame_settled;
  phase_status_t                          phase_regs_status;
  lock_event_t                            phase_regs_lock;
  logic                                   detector_snr_phase_lock;
  power_measure_t                         snr_agc_power;
  snr_status_t                            snr_regs_status;

  // Output section
  output_pass_t                           snr_hold_pass;
  held_pass_t                             hold_demapper_pass;
  output_status_t                         output_regs_status;
  egress_entry_t                          demapper_egress_entry;
  logic                                   egress_ingress_retire_valid;
  channel_t                               egress_ingress_retire_channel;
  logic                [             1:0] egress_ingress_credit_return;
  logic                                   egress_regs_retire_valid;
  channel_t                               egress_regs_retire_channel;
  logic                                   egress_regs_retire_phase_lock;
  logic                                   egress_regs_beat_sent;

  jd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Open the input once the context and the register RAMs are ready
  assign ingress_ready = ContextReady && regs_ingress_ready;

  // Issue
  jd_ingress #(
      .CHANNELS(NUM_CHANNELS)
  ) u_ingress (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .chz_dmd_tdata                  (chz_dmd_tdata),
      .chz_dmd_tdest                  (chz_dmd_tdest),
      .chz_dmd_tvalid                 (chz_dmd_tvalid),
      .dmd_chz_tready                 (dmd_chz_tready),
      .ctx_ingress_ready              (ingress_ready),
      .regs_ingress_enable            (regs_ingress_enable),
      .regs_ingress_loop_hold         (regs_ingress_loop_hold),
      .regs_ingress_commit_pending    (regs_ingress_commit_pending),
      .regs_ingress_restart_busy      (regs_ingress_restart_busy),
      .regs_ingress_drain_busy        (regs_ingress_drain_busy),
      .ingress_regs_config_read       (ingress_regs_config_read),
      .regs_ingress_config            (regs_ingress_config),
      .ingress_regs_busy              (ingress_regs_busy),
      .ingress_regs_drain_done_valid  (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel(ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted   (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded  (ingress_regs_sample_discarded),
      .frame_ingress_commit_request   (frame_ingress_commit),
      .egress_ingress_retire_valid    (egress_ingress_retire_valid),
      .egress_ingress_retire_channel  (egress_ingress_retire_channel),
      .egress_ingress_credit_return   (egress_ingress_credit_return),
      .ingress_agc_pass               (ingress_agc_pass),
      .ingress_ctx_clear              (ingress_ctx_clear)
  );

  // Sample section
  jd_agc #(
      .CHANNELS(NUM_CHANNELS)
  ) u_agc (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ingress_agc_pass_s0(ingress_agc_pass),
      .agc_timing_pass_s6 (agc_timing_pass),
      .agc_regs_status_s6 (agc_regs_status),
      .snr_agc_power_p0   (snr_agc_power),
      .ingress_ctx_clear  (ingress_ctx_clear)
  );

  jd_timing #(
      .CHANNELS(NUM_CHANNELS)
  ) u_timing (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .agc_timing_pass_s0       (agc_timing_pass),
      .timing_derotator_pass_s12(timing_symbol_pass),
      .timing_regs_status_s12   (timing_regs_status),
      .frame_timing_hold        (frame_timing_hold),
      .ingress_ctx_clear        (ingress_ctx_clear)
  );

  // Symbol section
  jd_derotator u_derotator (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .timing_derotator_pass_s0      (timing_symbol_pass),
      .derotator_symbol_pass_s10     (derotator_symbol_pass),
      .derotator_detector_freq_s10   (derotator_detector_freq),
      .derotator_registers_status_s10(derotator_regs_status),
      .detector_derotator_error      (detector_derotator_error),
      .frame_derotator_update        (frame_derotator_update),
      .freq_derotator_handoff        (freq_derotator_handoff),
      .ingress_ctx_clear             (ingress_ctx_clear)
  );

  jd_frame_sync u_frame_sync (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .timing_frame_pass_s0      (timing_symbol_pass),
      .derotator_frame_pass_s10  (derotator_symbol_pass),
      .detector_frame_iq_s12     (detector_frame_iq),
      .detector_frame_settled_s14(detector_frame_settled),
      .ingress_ctx_clear         (ingress_ctx_clear),
      .frame_symbol_flags_s10    (frame_symbol_flags),
      .frame_timing_hold_s10     (frame_timing_hold),
      .frame_ingress_commit_s10  (frame_ingress_commit),
      .frame_derotator_update_s13(frame_derotator_update),
      .freq_derotator_handoff_s26(freq_derotator_handoff),
      .frame_regs_status_s14     (frame_regs_status),
      .frame_regs_class_event_s14(frame_regs_class_event)
  );

  jd_phase_detector u_phase_detector (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .derotator_detector_pass_s0   (derotator_symbol_pass),
      .derotator_detector_freq_s0   (derotator_detector_freq),
      .frame_detector_flags_s0      (frame_symbol_flags),
      .detector_frame_iq_s2         (detector_frame_iq),
      .detector_frame_settled_s4    (detector_frame_settled),
      .detector_derotator_error_s4  (detector_derotator_error),
      .detector_registers_status_s4 (phase_regs_status),
      .detector_output_phase_lock_s4(detector_snr_phase_lock),
      .detector_registers_lock_s5   (phase_regs_lock),
      .ingress_ctx_clear            (ingress_ctx_clear)
  );

  jd_snr u_snr (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .derotator_snr_pass_s10     (derotator_symbol_pass),
      .frame_snr_flags_s10        (frame_symbol_flags),
      .detector_snr_phase_lock_s14(detector_snr_phase_lock),
      .ingress_ctx_clear          (ingress_ctx_clear),
      .snr_agc_power_s13          (snr_agc_power),
      .snr_hold_pass_s24          (snr_hold_pass),
      .snr_regs_status_s24        (snr_regs_status)
  );

  // Output section
  jd_hold_buffer u_hold_buffer (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .snr_hold_pass_s24     (snr_hold_pass),
      .ingress_ctx_clear     (ingress_ctx_clear),
      .hold_demapper_pass_s29(hold_demapper_pass),
      .hold_regs_status_s26  (output_regs_status)
  );

  jd_demapper u_demapper (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .hold_demapper_pass_s29(hold_demapper_pass),
      .demapper_egress_entry (demapper_egress_entry)
  );

  jd_egress u_egress (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .demapper_egress_entry        (demapper_egress_entry),
      .dmd_dec_tdata                (dmd_dec_tdata),
      .dmd_dec_tuser                (dmd_dec_tuser),
      .dmd_dec_tdest                (dmd_dec_tdest),
      .dmd_dec_tvalid               (dmd_dec_tvalid),
      .dec_dmd_tready               (dec_dmd_tready),
      .egress_ingress_retire_valid  (egress_ingress_retire_valid),
      .egress_ingress_retire_channel(egress_ingress_retire_channel),
      .egress_ingress_credit_return (egress_ingress_credit_return),
      .egress_regs_retire_valid     (egress_regs_retire_valid),
      .egress_regs_retire_channel   (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock(egress_regs_retire_phase_lock),
      .egress_regs_beat_sent        (egress_regs_beat_sent)
  );

  // Registers and statistics
  jd_regs #(
      .CHANNELS(NUM_CHANNELS)
  ) u_regs (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .ctx_regs_ready                 (ContextReady),
      .host_dmd_awaddr                (host_dmd_awaddr),
      .host_dmd_awprot                (host_dmd_awprot),
      .host_dmd_awvalid               (host_dmd_awvalid),
      .dmd_host_awready               (dmd_host_awready),
      .host_dmd_wdata                 (host_dmd_wdata),
      .host_dmd_wstrb                 (host_dmd_wstrb),
      .host_dmd_wvalid                (host_dmd_wvalid),
      .dmd_host_wready                (dmd_host_wready),
      .dmd_host_bresp                 (dmd_host_bresp),
      .dmd_host_bvalid                (dmd_host_bvalid),
      .host_dmd_bready                (host_dmd_bready),
      .host_dmd_araddr                (host_dmd_araddr),
      .host_dmd_arprot                (host_dmd_arprot),
      .host_dmd_arvalid               (host_dmd_arvalid),
      .dmd_host_arready               (dmd_host_arready),
      .dmd_host_rdata                 (dmd_host_rdata),
      .dmd_host_rresp                 (dmd_host_rresp),
      .dmd_host_rvalid                (dmd_host_rvalid),
      .host_dmd_rready                (host_dmd_rready),
      .dmd_host_irq                   (dmd_host_irq),
      .regs_ingress_enable            (regs_ingress_enable),
      .regs_ingress_loop_hold         (regs_ingress_loop_hold),
      .regs_ingress_commit_pending    (regs_ingress_commit_pending),
      .regs_ingress_restart_busy      (regs_ingress_restart_busy),
      .regs_ingress_drain_busy        (regs_ingress_drain_busy),
      .regs_ingress_ready             (regs_ingress_ready),
      .ingress_regs_config_read       (ingress_regs_config_read),
      .regs_ingress_config            (regs_ingress_config),
      .ingress_regs_busy              (ingress_regs_busy),
      .ingress_regs_drain_done_valid  (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel(ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted   (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded  (ingress_regs_sample_discarded),
      .ingress_ctx_clear              (ingress_ctx_clear),
      .agc_regs_status                (agc_regs_status),
      .timing_regs_status             (timing_regs_status),
      .phase_regs_status              (phase_regs_status),
      .frame_regs_status              (frame_regs_status),
      .snr_regs_status                (snr_regs_status),
      .output_regs_status             (output_regs_status),
      .frame_regs_class_event         (frame_regs_class_event),
      .phase_regs_lock                (phase_regs_lock),
      .derotator_regs_status          (derotator_regs_status),
      .egress_regs_retire_valid       (egress_regs_retire_valid),
      .egress_regs_retire_channel     (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock  (egress_regs_retire_phase_lock),
      .egress_regs_beat_sent          (egress_regs_beat_sent)
  );

endmodule
