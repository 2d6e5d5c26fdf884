// Register block checker
module jd_regs_checker
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic           [AXIL_ADDR_WIDTH-1:0]      host_dmd_awaddr,
    input logic                                      host_dmd_awvalid,
    input logic                                      dmd_host_awready,
    input logic           [AXIL_DATA_WIDTH-1:0]      host_dmd_wdata,
    input logic           [AXIL_STRB_WIDTH-1:0]      host_dmd_wstrb,
    input logic                                      host_dmd_wvalid,
    input logic                                      dmd_host_wready,
    input logic           [                1:0]      dmd_host_bresp,
    input logic                                      dmd_host_bvalid,
    input logic                                      host_dmd_bready,
    input logic           [AXIL_ADDR_WIDTH-1:0]      host_dmd_araddr,
    input logic                                      host_dmd_arvalid,
    input logic                                      dmd_host_arready,
    input logic           [AXIL_DATA_WIDTH-1:0]      dmd_host_rdata,
    input logic           [                1:0]      dmd_host_rresp,
    input logic                                      dmd_host_rvalid,
    input logic                                      host_dmd_rready,
    input logic           [       CHANNELS-1:0]      enable,
    input logic           [       CHANNELS-1:0]      commit_pending,
    input chan_config_t   [       CHANNELS-1:0]      config_shadow,
    input chan_config_t   [       CHANNELS-1:0]      config_active,
    input logic           [       CHANNELS-1:0]      restart_busy,
    input logic           [       CHANNELS-1:0]      drain_busy,
    input logic                                      ingress_regs_commit_apply_valid,
    input channel_t                                  ingress_regs_commit_apply_channel,
    input logic                                      ingress_regs_drain_done_valid,
    input channel_t                                  ingress_regs_drain_done_channel,
    input channel_clear_t                            ingress_ctx_clear,
    // Only the channel and the event bits of a verdict are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input class_event_t                              class_event_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [       CHANNELS-1:0][5:0] event_flags
);



  // Responses held until taken
  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_bvalid && !host_dmd_bready |=> dmd_host_bvalid && $stable(
      dmd_host_bresp
  ));

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_rvalid && !host_dmd_rready |=> dmd_host_rvalid && $stable(
      dmd_host_rdata
  ) && $stable(
      dmd_host_rresp
  ));

  // Requests held by the host
  write_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_awvalid && !dmd_host_awready |=> host_dmd_awvalid && $stable(
      host_dmd_awaddr
  ));

  write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_wvalid && !dmd_host_wready |=> host_dmd_wvalid && $stable(
      host_dmd_wdata
  ) && $stable(
      host_dmd_wstrb
  ));

  read_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_arvalid && !dmd_host_arready |=> host_dmd_arvalid && $stable(
      host_dmd_araddr
  ));

  // Completions only for commands in progress
  apply_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_commit_apply_valid |-> commit_pending[ingress_regs_commit_apply_channel]);

  // Copy a disabled channel's commit at the end of the first cycle with ENABLE 0
  for (genvar c = 0; c < CHANNELS; c++) begin : g_disabled_commit
    disabled_commit_copied :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_pending[c] && !enable[c] |=> config_active[c] == $past(
        config_shadow[c]
    ))
    else $error("channel %0d kept a commit pending while disabled", c);
  end

  drain_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_drain_done_valid |-> drain_busy[ingress_regs_drain_done_channel]);

  clear_when_restarting :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> restart_busy[ingress_ctx_clear.channel]);

  // Keep every verdict in EVENT, whatever the host clears in the same cycle
  class_change_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      class_event_s1.valid && class_event_s1.change
      |=> event_flags[$past(
      class_event_s1.channel
  )][EVENT_CONSTELLATION_CHANGE]);

  class_ambiguity_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      class_event_s1.valid && class_event_s1.ambiguous
      |=> event_flags[$past(
      class_event_s1.channel
  )][EVENT_AMBIGUITY]);

  // Traffic seen
  write_and_read_together :
  cover property (@(posedge clk) disable iff (!rst_n) dmd_host_bvalid && dmd_host_rvalid);

endmodule

bind jd_regs jd_regs_checker #(
    .CHANNELS(CHANNELS)
) u_checker (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .host_dmd_awaddr                  (host_dmd_awaddr),
    .host_dmd_awvalid                 (host_dmd_awvalid),
    .dmd_host_awready                 (dmd_host_awready),
    .host_dmd_wdata                   (host_dmd_wdata),
    .host_dmd_wstrb                   (host_dmd_wstrb),
    .host_dmd_wvalid                  (host_dmd_wvalid),
    .dmd_host_wready                  (dmd_host_wready),
    .dmd_host_bresp                   (dmd_host_bresp),
    .dmd_host_bvalid                  (dmd_host_bvalid),
    .host_dmd_bready                  (host_dmd_bready),
    .host_dmd_araddr                  (host_dmd_araddr),
    .host_dmd_arvalid                 (host_dmd_arvalid),
    .dmd_host_arready                 (dmd_host_arready),
    .dmd_host_rdata                   (dmd_host_rdata),
    .dmd_host_rresp                   (dmd_host_rresp),
    .dmd_host_rvalid                  (dmd_host_rvalid),
    .host_dmd_rready                  (host_dmd_rready),
    .enable                           (enable),
    .commit_pending                   (commit_pending),
    .config_shadow                    (config_shadow),
    .config_active                    (config_active),
    .restart_busy                     (restart_busy),
    .drain_busy                       (drain_busy),
    .ingress_regs_commit_apply_valid  (ingress_regs_commit_apply_valid),
    .ingress_regs_commit_apply_channel(ingress_regs_commit_apply_channel),
    .ingress_regs_drain_done_valid    (ingress_regs_drain_done_valid),
    .ingress_regs_drain_done_channel  (ingress_regs_drain_done_channel),
    .ingress_ctx_clear                (ingress_ctx_clear),
    .class_event_s1                   (class_event_s1),
    .event_flags                      (event_flags)
);
