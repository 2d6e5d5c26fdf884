// Register block checker
module jd_regs_checker
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic           [AXIL_ADDR_WIDTH-1:0] host_dmd_awaddr,
    input logic                                 host_dmd_awvalid,
    input logic                                 dmd_host_awready,
    input logic           [AXIL_DATA_WIDTH-1:0] host_dmd_wdata,
    input logic           [AXIL_STRB_WIDTH-1:0] host_dmd_wstrb,
    input logic                                 host_dmd_wvalid,
    input logic                                 dmd_host_wready,
    input logic           [                1:0] dmd_host_bresp,
    input logic                                 dmd_host_bvalid,
    input logic                                 host_dmd_bready,
    input logic           [AXIL_ADDR_WIDTH-1:0] host_dmd_araddr,
    input logic                                 host_dmd_arvalid,
    input logic                                 dmd_host_arready,
    input logic           [AXIL_DATA_WIDTH-1:0] dmd_host_rdata,
    input logic           [                1:0] dmd_host_rresp,
    input logic                                 dmd_host_rvalid,
    input logic                                 host_dmd_rready,
    input logic                                 sweep_active,
    input channel_t                             sweep_channel,
    input logic                                 sweep_done,
    input logic                                 ports_open,
    input logic           [       CHANNELS-1:0] enable,
    input logic           [       CHANNELS-1:0] commit_pending,
    input logic           [       CHANNELS-1:0] restart_busy,
    input logic           [       CHANNELS-1:0] drain_busy,
    input logic           [       CHANNELS-1:0] ctrl_written,
    input logic           [AXIL_DATA_WIDTH-1:0] ctrl_word,
    input logic           [       CHANNELS-1:0] copy_onehot,
    input logic                                 config_read_valid,
    input logic                                 ingress_regs_drain_done_valid,
    input channel_t                             ingress_regs_drain_done_channel,
    input channel_clear_t                       ingress_ctx_clear,
    input logic                                 status_events_valid,
    input channel_t                             status_events_channel,
    input event_bits_t                          status_events_raised,
    input event_bits_t    [       CHANNELS-1:0] event_flags,
    input logic                                 read_correction_s1,
    input logic                                 read_coefficient_s1,
    input logic                                 read_status_s1,
    // Only the upper bits of the read word's halves are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [AXIL_DATA_WIDTH-1:0] read_word_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CTRL_COMMIT = 8;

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

  // Sweep one channel a cycle, then open the ports. The sampled reset keeps the edge that
  // releases a synchronized reset out, because the flops do not count at that edge.
  sweep_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sweep_active && 32'(sweep_channel) < CHANNELS - 1
      |=> sweep_active && sweep_channel == $past(
      sweep_channel
  ) + 1'b1);

  sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active && 32'(sweep_channel) == CHANNELS - 1 |=> !sweep_active && sweep_done);

  sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |-> !sweep_active);

  ports_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_done |-> !ports_open && !dmd_host_awready && !dmd_host_wready && !dmd_host_arready);

  no_config_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) config_read_valid |-> sweep_done);

  no_clear_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_ctx_clear.valid |-> sweep_done);

  // Copy only a pending commit
  copy_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (copy_onehot & ~commit_pending) == '0);

  // Clear COMMIT at the edge that ends the copy's shadow read, a new request winning
  for (genvar c = 0; c < CHANNELS; c++) begin : g_commit
    commit_cleared_by_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_onehot[c] && !(ctrl_written[c] && ctrl_word[CTRL_COMMIT]) |=> !commit_pending[c]);

    commit_kept_by_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_written[c] && ctrl_word[CTRL_COMMIT] |=> commit_pending[c]);

    commit_cleared_only_by_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_pending[c] && !copy_onehot[c] |=> commit_pending[c]);
  end

  // Completions only for commands in progress
  drain_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_drain_done_valid |-> drain_busy[ingress_regs_drain_done_channel]);

  clear_when_restarting :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> restart_busy[ingress_ctx_clear.channel]);

  // Keep every raised event, whatever the host clears in the same cycle
  events_kept :
  assert property (@(posedge clk) disable iff (!rst_n) status_events_valid |=> (event_flags[$past(
      status_events_channel
  )] & $past(
      status_events_raised
  )) == $past(
      status_events_raised
  ));

  // Read CORRECTION_COUNT from the status row, its upper half zero
  correction_read_from_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_correction_s1 |-> read_status_s1 && read_word_s1[AXIL_DATA_WIDTH-1:HALF_COUNT_WIDTH] == '0);

  // Read IQ_COEFF from the status row, each half sign-extended from the coefficient width
  localparam int unsigned HALF_WIDTH = AXIL_DATA_WIDTH / 2;
  localparam int unsigned EXTENSION_WIDTH = HALF_WIDTH - IQ_COEFF_WIDTH + 1;

  logic [EXTENSION_WIDTH-1:0] real_extension;
  logic [EXTENSION_WIDTH-1:0] imaginary_extension;
  logic                       coefficient_extended;

  assign real_extension = read_word_s1[HALF_WIDTH-1-:EXTENSION_WIDTH];
  assign imaginary_extension = read_word_s1[AXIL_DATA_WIDTH-1-:EXTENSION_WIDTH];
  assign coefficient_extended = (&real_extension || ~|real_extension)
      && (&imaginary_extension || ~|imaginary_extension);

  coefficient_read_from_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_coefficient_s1 |-> read_status_s1 && !read_correction_s1 && coefficient_extended);

  // Traffic seen
  write_and_read_together :
  cover property (@(posedge clk) disable iff (!rst_n) dmd_host_bvalid && dmd_host_rvalid);

  commit_copied_while_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) |(copy_onehot & ~enable));

endmodule

bind jd_regs jd_regs_checker #(
    .CHANNELS(CHANNELS)
) u_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .host_dmd_awaddr                (host_dmd_awaddr),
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
    .host_dmd_arvalid               (host_dmd_arvalid),
    .dmd_host_arready               (dmd_host_arready),
    .dmd_host_rdata                 (dmd_host_rdata),
    .dmd_host_rresp                 (dmd_host_rresp),
    .dmd_host_rvalid                (dmd_host_rvalid),
    .host_dmd_rready                (host_dmd_rready),
    .sweep_active                   (sweep_active),
    .sweep_channel                  (sweep_channel),
    .sweep_done                     (sweep_done),
    .ports_open                     (ports_open),
    .enable                         (enable),
    .commit_pending                 (commit_pending),
    .restart_busy                   (restart_busy),
    .drain_busy                     (drain_busy),
    .ctrl_written                   (ctrl_written),
    .ctrl_word                      (ctrl_word),
    .copy_onehot                    (copy_onehot),
    .config_read_valid              (ingress_regs_config_read.valid),
    .ingress_regs_drain_done_valid  (ingress_regs_drain_done_valid),
    .ingress_regs_drain_done_channel(ingress_regs_drain_done_channel),
    .ingress_ctx_clear              (ingress_ctx_clear),
    .status_events_valid            (status_events_valid),
    .status_events_channel          (status_events_channel),
    .status_events_raised           (status_events_raised),
    .event_flags                    (event_flags),
    .read_correction_s1             (read_correction_s1),
    .read_coefficient_s1            (read_coefficient_s1),
    .read_status_s1                 (read_status_s1),
    .read_word_s1                   (read_word_s1)
);
