// Register block testbench
module tb_regs;
  import jd_pkg::*;
  import tb_axil_host_pkg::*;

  // Register map from the software header
  import "DPI-C" function int jd_map_global_count();
  import "DPI-C" function int jd_map_channel_count();
  import "DPI-C" function int jd_map_global(
    input int index,
    input int which
  );
  import "DPI-C" function int jd_map_channel(
    input int index,
    input int which
  );
  import "DPI-C" function int jd_map_channel_address(
    input int channel,
    input int offset
  );
  import "DPI-C" function int jd_map_constant(input int which);

  `include "tb_regs_timing.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_sync_n;
  logic ctx_ready = 1'b1;
  int unsigned cycle = 0;
  int errors = 0;
  int error_limit = 40;
  longint watchdog_cycles = 3_000_000;

  `include "tb_axil_wires.svh"

  // Ingress side
  logic [NUM_CHANNELS-1:0] regs_ingress_enable;
  logic [NUM_CHANNELS-1:0] regs_ingress_loop_hold;
  logic [NUM_CHANNELS-1:0] regs_ingress_commit_pending;
  logic [NUM_CHANNELS-1:0] regs_ingress_restart_busy;
  logic [NUM_CHANNELS-1:0] regs_ingress_drain_busy;
  logic regs_ingress_ready;
  config_read_t ingress_regs_config_read;
  chan_config_t regs_ingress_config;
  logic [NUM_CHANNELS-1:0] ingress_regs_busy;
  logic ingress_regs_drain_done_valid;
  channel_t ingress_regs_drain_done_channel;
  logic ingress_regs_sample_accepted;
  logic ingress_regs_sample_discarded;
  channel_clear_t ingress_ctx_clear;

  // Unit reports
  agc_status_t agc_regs_status;
  timing_status_t timing_regs_status;
  phase_status_t phase_regs_status;
  frame_status_t frame_regs_status;
  snr_status_t snr_regs_status;
  output_status_t output_regs_status;
  class_event_t frame_regs_class_event;
  lock_event_t phase_regs_lock;
  derotator_status_t derotator_regs_status;
  logic egress_regs_retire_valid;
  channel_t egress_regs_retire_channel;
  logic egress_regs_retire_phase_lock;
  logic egress_regs_beat_sent;

  always #1 clk = ~clk;

  // Publish the cycle number at the falling edge, so that every process woken by a rising
  // edge reads the number of the cycle that this edge ends, in both simulators
  int unsigned rising_edges = 0;
  always @(posedge clk) rising_edges <= rising_edges + 1;
  always @(negedge clk) cycle <= rising_edges;

  tb_axil_if u_host (.clk(clk));

  `include "tb_axil_connect.svh"

  // Reset synchronizer and block
  jd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  jd_regs u_dut (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .ctx_regs_ready                 (ctx_ready),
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

  // Report a mismatch, and only count it past the limit
  function automatic void fail(input string text);
    errors++;
    if (errors <= error_limit) $display("ERROR: cycle %0d: %s", cycle, text);
    if (errors == error_limit) $display("ERROR: %0d errors, further ones are counted only", errors);
  endfunction

  function automatic void check(input bit condition, input string text);
    if (!condition) fail(text);
  endfunction

  `include "tb_regs_model.svh"
  `include "tb_regs_stimulus.svh"
  `include "tb_regs_tests.svh"
  `include "tb_regs_coverage.svh"

  initial begin
    // Fall at time zero, so that asynchronous resets act before the first clock edge
    rst_n = 1'b0;
    $display("tb_regs: start");
    u_host.configure($urandom, 2);
    u_host.ready_delay_max = 2;
    u_host.random_prot = 1;
    idle_units();
    run_tests();
    repeat (8) @(posedge clk);
    u_host.summary();
    $display(
        "tb_regs: %0d host reads and %0d configuration words compared, %0d passes, %0d updates, %0d engine copies",
        reads_compared, config_reads_compared, passes_scheduled, updates_applied, engine_copies);

    // Fail a run that compared too little to mean anything
    check(reads_compared >= 2500 && config_reads_compared >= 800,
          "fewer host reads or configuration words compared than the tests make");
    check(updates_applied >= 262_000 && engine_copies >= 20,
          "fewer status updates or engine copies than the tests make");
    if (errors == 0 && u_host.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors + u_host.errors);
      $error("tb_regs: %0d errors", errors + u_host.errors);
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    wait (cycle >= watchdog_cycles);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $error("tb_regs: watchdog");
    $finish;
  end

endmodule
