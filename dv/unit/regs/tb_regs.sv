// Register block testbench
module tb_regs;
  import jd_pkg::*;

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

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_RW1C = 2;
  localparam int ACCESS_CTRL = 3;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Expected register map of the interface
  typedef struct {
    int unsigned address;
    int access;
    logic [31:0] reset;
    logic [31:0] writable;
  } map_entry_t;

  map_entry_t global_expected[$] = '{
      '{32'h000, ACCESS_RO, 32'h4A44_0100, 32'h0},
      '{32'h004, ACCESS_RO, 32'h008F_0340, 32'h0},
      '{32'h010, ACCESS_RO, 32'h0, 32'h0},
      '{32'h014, ACCESS_RW, 32'h0, 32'h1},
      '{32'h018, ACCESS_RO, 32'h0, 32'h0},
      '{32'h01C, ACCESS_RO, 32'h0, 32'h0},
      '{32'h020, ACCESS_RO, 32'h0, 32'h0},
      '{32'h024, ACCESS_RO, 32'h0, 32'h0},
      '{32'h028, ACCESS_RO, 32'h0, 32'h0}
  };
  map_entry_t channel_expected[$] = '{
      '{32'h00, ACCESS_CTRL, 32'h0, 32'h3},
      '{32'h04, ACCESS_RW, 32'h0000_0621, 32'h0001_3F77},
      '{32'h08, ACCESS_RW, 32'h0000_2E26, 32'h0000_FFFF},
      '{32'h0C, ACCESS_RW, 32'h0000_3027, 32'h0000_FFFF},
      '{32'h10, ACCESS_RW, 32'h0200_1000, 32'h07FF_FFFF},
      '{32'h14, ACCESS_RO, 32'h0, 32'h0},
      '{32'h18, ACCESS_RO, 32'h0, 32'h0},
      '{32'h1C, ACCESS_RO, 32'h0, 32'h0},
      '{32'h20, ACCESS_RO, 32'h0, 32'h0},
      '{32'h24, ACCESS_RO, 32'h0, 32'h0},
      '{32'h28, ACCESS_RO, 32'h0, 32'h0},
      '{32'h2C, ACCESS_RO, 32'h0, 32'h0},
      '{32'h30, ACCESS_RO, 32'h0, 32'h0},
      '{32'h34, ACCESS_RO, 32'h0, 32'h0},
      '{32'h38, ACCESS_RW1C, 32'h0, 32'h3F},
      '{32'h3C, ACCESS_RW, 32'h0, 32'h3F}
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_sync_n;
  int unsigned cycle = 0;
  int errors = 0;

  // AXI4-Lite
  logic [13:0] host_dmd_awaddr;
  logic [2:0] host_dmd_awprot;
  logic host_dmd_awvalid;
  logic dmd_host_awready;
  logic [31:0] host_dmd_wdata;
  logic [3:0] host_dmd_wstrb;
  logic host_dmd_wvalid;
  logic dmd_host_wready;
  logic [1:0] dmd_host_bresp;
  logic dmd_host_bvalid;
  logic host_dmd_bready;
  logic [13:0] host_dmd_araddr;
  logic [2:0] host_dmd_arprot;
  logic host_dmd_arvalid;
  logic dmd_host_arready;
  logic [31:0] dmd_host_rdata;
  logic [1:0] dmd_host_rresp;
  logic dmd_host_rvalid;
  logic host_dmd_rready;
  logic dmd_host_irq;

  // Unit side
  logic [NUM_CHANNELS-1:0] regs_ingress_enable;
  logic [NUM_CHANNELS-1:0] regs_ingress_loop_hold;
  logic [NUM_CHANNELS-1:0] regs_ingress_commit_pending;
  logic [NUM_CHANNELS-1:0] regs_ingress_restart_busy;
  logic [NUM_CHANNELS-1:0] regs_ingress_drain_busy;
  chan_config_t [NUM_CHANNELS-1:0] regs_ingress_config_active;
  chan_config_t [NUM_CHANNELS-1:0] regs_ingress_config_shadow;
  logic ingress_regs_commit_apply_valid;
  channel_t ingress_regs_commit_apply_channel;
  logic ingress_regs_drain_done_valid;
  channel_t ingress_regs_drain_done_channel;
  logic ingress_regs_sample_accepted;
  logic ingress_regs_sample_discarded;
  channel_clear_t ingress_ctx_clear;
  agc_status_t agc_regs_status;
  timing_status_t timing_regs_status;
  phase_status_t phase_regs_status;
  frame_status_t frame_regs_status;
  snr_status_t snr_regs_status;
  output_status_t output_regs_status;
  class_event_t frame_regs_class_event;
  lock_event_t phase_regs_lock;
  logic egress_regs_retire_valid;
  channel_t egress_regs_retire_channel;
  logic egress_regs_retire_phase_lock;
  logic egress_regs_beat_sent;

  tb_axil_if u_host (.clk(clk));

  assign host_dmd_awaddr  = u_host.awaddr;
  assign host_dmd_awprot  = u_host.awprot;
  assign host_dmd_awvalid = u_host.awvalid;
  assign u_host.awready   = dmd_host_awready;
  assign host_dmd_wdata   = u_host.wdata;
  assign host_dmd_wstrb   = u_host.wstrb;
  assign host_dmd_wvalid  = u_host.wvalid;
  assign u_host.wready    = dmd_host_wready;
  assign u_host.bresp     = dmd_host_bresp;
  assign u_host.bvalid    = dmd_host_bvalid;
  assign host_dmd_bready  = u_host.bready;
  assign host_dmd_araddr  = u_host.araddr;
  assign host_dmd_arprot  = u_host.arprot;
  assign host_dmd_arvalid = u_host.arvalid;
  assign u_host.arready   = dmd_host_arready;
  assign u_host.rdata     = dmd_host_rdata;
  assign u_host.rresp     = dmd_host_rresp;
  assign u_host.rvalid    = dmd_host_rvalid;
  assign host_dmd_rready  = u_host.rready;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Trace the controls of the disable cases, labelled by the cycle that ends
  localparam int DISABLE_CHANNELS[3] = '{44, 45, 46};
  bit [2:0] trace_enable[int unsigned];
  bit [2:0] trace_commit[int unsigned];
  chan_config_t [2:0] trace_active[int unsigned];

  always @(posedge clk) begin
    foreach (DISABLE_CHANNELS[k]) begin
      trace_enable[cycle][k] = regs_ingress_enable[DISABLE_CHANNELS[k]];
      trace_commit[cycle][k] = regs_ingress_commit_pending[DISABLE_CHANNELS[k]];
      trace_active[cycle][k] = regs_ingress_config_active[DISABLE_CHANNELS[k]];
    end
  end

  jd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  jd_regs u_dut (
      .clk                              (clk),
      .rst_n                            (rst_sync_n),
      .ctx_regs_ready                   (1'b1),
      .host_dmd_awaddr                  (host_dmd_awaddr),
      .host_dmd_awprot                  (host_dmd_awprot),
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
      .host_dmd_arprot                  (host_dmd_arprot),
      .host_dmd_arvalid                 (host_dmd_arvalid),
      .dmd_host_arready                 (dmd_host_arready),
      .dmd_host_rdata                   (dmd_host_rdata),
      .dmd_host_rresp                   (dmd_host_rresp),
      .dmd_host_rvalid                  (dmd_host_rvalid),
      .host_dmd_rready                  (host_dmd_rready),
      .dmd_host_irq                     (dmd_host_irq),
      .regs_ingress_enable              (regs_ingress_enable),
      .regs_ingress_loop_hold           (regs_ingress_loop_hold),
      .regs_ingress_commit_pending      (regs_ingress_commit_pending),
      .regs_ingress_restart_busy        (regs_ingress_restart_busy),
      .regs_ingress_drain_busy          (regs_ingress_drain_busy),
      .regs_ingress_config_active       (regs_ingress_config_active),
      .regs_ingress_config_shadow       (regs_ingress_config_shadow),
      .ingress_regs_commit_apply_valid  (ingress_regs_commit_apply_valid),
      .ingress_regs_commit_apply_channel(ingress_regs_commit_apply_channel),
      .ingress_regs_drain_done_valid    (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel  (ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted     (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded    (ingress_regs_sample_discarded),
      .ingress_ctx_clear                (ingress_ctx_clear),
      .agc_regs_status                  (agc_regs_status),
      .timing_regs_status               (timing_regs_status),
      .phase_regs_status                (phase_regs_status),
      .frame_regs_status                (frame_regs_status),
      .snr_regs_status                  (snr_regs_status),
      .output_regs_status               (output_regs_status),
      .frame_regs_class_event           (frame_regs_class_event),
      .phase_regs_lock                  (phase_regs_lock),
      .egress_regs_retire_valid         (egress_regs_retire_valid),
      .egress_regs_retire_channel       (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock    (egress_regs_retire_phase_lock),
      .egress_regs_beat_sent            (egress_regs_beat_sent)
  );

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Idle every stimulus
  task automatic idle_units();
    ingress_regs_commit_apply_valid <= 1'b0;
    ingress_regs_commit_apply_channel <= '0;
    ingress_regs_drain_done_valid <= 1'b0;
    ingress_regs_drain_done_channel <= '0;
    ingress_regs_sample_accepted <= 1'b0;
    ingress_regs_sample_discarded <= 1'b0;
    ingress_ctx_clear <= '0;
    agc_regs_status <= '0;
    timing_regs_status <= '0;
    phase_regs_status <= '0;
    frame_regs_status <= '0;
    snr_regs_status <= '0;
    output_regs_status <= '0;
    frame_regs_class_event <= '0;
    phase_regs_lock <= '0;
    egress_regs_retire_valid <= 1'b0;
    egress_regs_retire_channel <= '0;
    egress_regs_retire_phase_lock <= 1'b0;
    egress_regs_beat_sent <= 1'b0;
  endtask

  task automatic idle_host();
    u_host.awaddr  <= '0;
    u_host.awprot  <= '0;
    u_host.awvalid <= 1'b0;
    u_host.wdata   <= '0;
    u_host.wstrb   <= '0;
    u_host.wvalid  <= 1'b0;
    u_host.bready  <= 1'b0;
    u_host.araddr  <= '0;
    u_host.arprot  <= '0;
    u_host.arvalid <= 1'b0;
    u_host.rready  <= 1'b0;
  endtask

  // Write and return the first cycle with BVALID
  task automatic axi_write(input int unsigned address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] response,
                           output int unsigned write_cycle);
    u_host.write(14'(address), data, response, strobe);
    write_cycle = int'(u_host.write_response_cycle);
  endtask

  task automatic axi_read(input int unsigned address, output logic [31:0] data,
                          output logic [1:0] response);
    u_host.read(14'(address), data, response);
  endtask

  task automatic write_ok(input int unsigned address, input logic [31:0] data);
    logic [1:0] response;
    int unsigned write_cycle;
    axi_write(address, data, 4'hF, response, write_cycle);
    check(response == OKAY, $sformatf("write 0x%04h response %0d", address, response));
  endtask

  task automatic read_expect(input int unsigned address, input logic [31:0] expected,
                             input logic [1:0] expected_response = OKAY);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    check(response == expected_response, $sformatf(
          "read 0x%04h response %0d, expected %0d", address, response, expected_response));
    check(data === expected, $sformatf(
          "read 0x%04h gives 0x%08h, expected 0x%08h", address, data, expected));
  endtask

  function automatic int unsigned channel_address(input int channel, input int unsigned offset);
    return 32'h1000 + 32'h40 * channel + offset;
  endfunction

  // Drive one unit report for a cycle
  task automatic frame_report(input int channel, input bit lock, input bit acquired, input bit lost,
                              input bit slip, input logic [2:0] rotation);
    frame_regs_status <= '{
        valid: 1'b1,
        channel: channel_t'(channel),
        frame_lock: lock,
        rotation: rotation,
        lock_acquired: acquired,
        lock_lost: lost,
        slip: slip
    };
    @(posedge clk);
    frame_regs_status <= '0;
    repeat (2) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    idle_host();
    idle_units();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Compare the header with the expected map
  task automatic test_header();
    $display("[%0d] header against the specification", cycle);
    check(jd_map_global_count() == global_expected.size(), "global register count");
    check(jd_map_channel_count() == channel_expected.size(), "channel register count");
    foreach (global_expected[i]) begin
      check(jd_map_global(i, 0) == int'(global_expected[i].address), $sformatf(
            "global %0d address", i));
      check(jd_map_global(i, 1) == global_expected[i].access, $sformatf("global %0d access", i));
      check(jd_map_global(i, 2) == int'(global_expected[i].reset), $sformatf("global %0d reset", i
            ));
      check(jd_map_global(i, 3) == int'(global_expected[i].writable), $sformatf("global %0d bits", i
            ));
    end
    foreach (channel_expected[i]) begin
      check(jd_map_channel(i, 0) == int'(channel_expected[i].address), $sformatf(
            "channel %0d offset", i));
      check(jd_map_channel(i, 1) == channel_expected[i].access, $sformatf("channel %0d access", i));
      check(jd_map_channel(i, 2) == int'(channel_expected[i].reset), $sformatf(
            "channel %0d reset", i));
      check(jd_map_channel(i, 3) == int'(channel_expected[i].writable), $sformatf(
            "channel %0d bits", i));
    end
    check(jd_map_channel_address(63, 'h3C) == 'h1FFC, "last channel address");
    check(jd_map_constant(0) == NUM_CHANNELS, "channel count");
    check(jd_map_constant(3) == 'h100 && jd_map_constant(4) == 'h200 && jd_map_constant(5) == 'h400,
          "CTRL command bits");
  endtask

  // Read every reset value through the header map
  task automatic test_reset_values();
    int channels[$] = '{0, 1, 31, 32, 62, 63};
    $display("[%0d] reset values", cycle);
    for (int i = 0; i < jd_map_global_count(); i++) begin
      read_expect(jd_map_global(i, 0), jd_map_global(i, 2));
    end
    foreach (channels[k]) begin
      for (int i = 0; i < jd_map_channel_count(); i++) begin
        read_expect(jd_map_channel_address(channels[k], jd_map_channel(i, 0)), jd_map_channel(i, 2
                    ));
      end
    end
    check(regs_ingress_config_active[9] == CONFIG_RESET, "active configuration reset");
  endtask

  // Write ones and zeros to every register of the map
  // Check the first, a middle and the last channel
  localparam int ACCESS_CHANNELS[3] = '{0, 21, 63};

  task automatic test_access_types();
    foreach (ACCESS_CHANNELS[k]) test_access_types_of(ACCESS_CHANNELS[k]);
  endtask

  task automatic test_access_types_of(input int channel);
    $display("[%0d] access types, channel %0d", cycle, channel);
    for (int i = 0; i < jd_map_global_count(); i++) begin
      int unsigned address = jd_map_global(i, 0);
      logic [31:0] reset = jd_map_global(i, 2);
      logic [31:0] writable = jd_map_global(i, 3);
      write_ok(address, 32'hFFFF_FFFF);
      read_expect(address, jd_map_global(i, 1) == ACCESS_RO ? reset : writable);
      write_ok(address, 32'h0);
      read_expect(address, jd_map_global(i, 1) == ACCESS_RO ? reset : 32'h0);
    end
    for (int i = 0; i < jd_map_channel_count(); i++) begin
      int unsigned address = jd_map_channel_address(channel, jd_map_channel(i, 0));
      logic [31:0] reset = jd_map_channel(i, 2);
      logic [31:0] writable = jd_map_channel(i, 3);
      int access = jd_map_channel(i, 1);
      if (access == ACCESS_CTRL || access == ACCESS_RW1C) continue;
      write_ok(address, 32'hFFFF_FFFF);
      read_expect(address, access == ACCESS_RO ? reset : writable);
      write_ok(address, 32'h0);
      read_expect(address, access == ACCESS_RO ? reset : 32'h0);
      write_ok(address, reset);
    end

    // Merge byte strobes
    begin
      logic [1:0] response;
      int unsigned write_cycle;
      axi_write(channel_address(channel, 'h10), 32'hFFFF_FFFF, 4'b0010, response, write_cycle);
      read_expect(channel_address(channel, 'h10), 32'h0200_FF00);
      axi_write(channel_address(channel, 'h10), 32'h0200_1000, 4'b0010, response, write_cycle);
      read_expect(channel_address(channel, 'h10), 32'h0200_1000);
    end

    // Set ENABLE and LOOP_HOLD only
    write_ok(channel_address(channel, 'h00), 32'h3);
    read_expect(channel_address(channel, 'h00), 32'h3);
    read_expect(channel_address(channel, 'h20), 32'h1);
    write_ok(channel_address(channel, 'h00), 32'h0);
    read_expect(channel_address(channel, 'h00), 32'h600);
    check(regs_ingress_drain_busy[channel] && regs_ingress_restart_busy[channel],
          "disable sets DRAIN and RESTART");
    @(negedge clk);
    ingress_regs_drain_done_valid <= 1'b1;
    ingress_regs_drain_done_channel <= channel_t'(channel);
    ingress_ctx_clear <= '{valid: 1'b1, channel: channel_t'(channel)};
    @(negedge clk);
    idle_units();
    read_expect(channel_address(channel, 'h00), 32'h0);
  endtask

  // Check that unmapped addresses give SLVERR and change nothing
  task automatic test_unmapped();
    int unsigned addresses[$] = '{
        'h008,
        'h00C,
        'h02C,
        'h030,
        'h100,
        'hFFC,
        'h040,
        'h3FC,
        'h2000,
        'h2004,
        'h3FFC,
        'h2FC0
    };
    $display("[%0d] unmapped addresses", cycle);
    foreach (addresses[i]) begin
      logic [1:0] response;
      int unsigned write_cycle;
      read_expect(addresses[i], 32'h0, SLVERR);
      axi_write(addresses[i], 32'hFFFF_FFFF, 4'hF, response, write_cycle);
      check(response == SLVERR, $sformatf("write 0x%04h not refused", addresses[i]));
      read_expect(addresses[i], 32'h0, SLVERR);
    end
    read_expect(channel_address(0, 'h18), 32'h0);
    read_expect(channel_address(0, 'h20), 32'h0);
    read_expect(channel_address(0, 'h04), 32'h621);
    read_expect(channel_address(63, 'h3C), 32'h0);
    read_expect(channel_address(63, 'h38), 32'h0);
  endtask

  // Check the commit rules
  task automatic test_commit();
    logic [1:0] response;
    int unsigned write_cycle;
    chan_config_t expected;
    $display("[%0d] commit at the frame start", cycle);

    // Hold the commit while the channel has frame lock
    write_ok(channel_address(5, 'h00), 32'h1);
    frame_report(5, 1'b1, 1'b1, 1'b0, 1'b0, 3'd0);
    write_ok(channel_address(5, 'h04), 32'h0000_0623);
    write_ok(channel_address(5, 'h00), 32'h101);
    read_expect(channel_address(5, 'h00), 32'h101);
    read_expect(channel_address(5, 'h20), 32'h103);
    write_ok(channel_address(5, 'h04), 32'h0000_0624);
    write_ok(channel_address(5, 'h00), 32'h1);
    read_expect(channel_address(5, 'h00), 32'h101);
    check(regs_ingress_config_active[5] == CONFIG_RESET, "commit applied before the frame start");

    // Apply the later shadow once
    expected = CONFIG_RESET;
    expected.constellation_mode = MODE_64QAM;
    @(negedge clk);
    ingress_regs_commit_apply_valid   <= 1'b1;
    ingress_regs_commit_apply_channel <= 6'd5;
    @(negedge clk);
    idle_units();
    check(regs_ingress_config_active[5] == expected, "frame-start commit copies the later shadow");
    check(!regs_ingress_commit_pending[5], "commit still pending after the apply");
    read_expect(channel_address(5, 'h00), 32'h1);

    // Let a COMMIT written at the edge of an apply stay pending
    write_ok(channel_address(5, 'h04), 32'h0000_0622);
    write_ok(channel_address(5, 'h00), 32'h101);
    u_host.awaddr  <= 14'(channel_address(5, 'h00));
    u_host.awvalid <= 1'b1;
    u_host.wdata   <= 32'h101;
    u_host.wstrb   <= 4'hF;
    u_host.wvalid  <= 1'b1;
    do @(negedge clk); while (!u_dut.write_perform);
    u_host.awvalid <= 1'b0;
    u_host.wvalid <= 1'b0;
    ingress_regs_commit_apply_valid <= 1'b1;
    ingress_regs_commit_apply_channel <= 6'd5;
    @(negedge clk);
    idle_units();
    u_host.bready <= 1'b1;
    repeat (2) @(negedge clk);
    u_host.bready <= 1'b0;
    expected = CONFIG_RESET;
    expected.constellation_mode = MODE_8PSK;
    check(regs_ingress_config_active[5] == expected,
          "apply at the COMMIT edge copied the wrong shadow");
    check(regs_ingress_commit_pending[5], "COMMIT written at the apply edge was lost");
    @(negedge clk);
    ingress_regs_commit_apply_valid   <= 1'b1;
    ingress_regs_commit_apply_channel <= 6'd5;
    @(negedge clk);
    idle_units();
    check(!regs_ingress_commit_pending[5], "second request not applied");

    // Without frame lock the commit still waits for its applying sample
    $display("[%0d] commit without frame lock and while disabled", cycle);
    write_ok(channel_address(6, 'h00), 32'h1);
    write_ok(channel_address(6, 'h08), 32'h0000_4141);
    axi_write(channel_address(6, 'h00), 32'h101, 4'hF, response, write_cycle);
    repeat (4) @(negedge clk);
    check(regs_ingress_config_active[6] == CONFIG_RESET,
          "commit without frame lock applied without its sample");
    check(regs_ingress_commit_pending[6], "commit without frame lock dropped");
    ingress_regs_commit_apply_valid   <= 1'b1;
    ingress_regs_commit_apply_channel <= 6'd6;
    @(negedge clk);
    idle_units();
    expected = CONFIG_RESET;
    expected.phase_alpha = 8'h41;
    expected.phase_beta = 8'h41;
    check(regs_ingress_config_active[6] == expected, "commit without frame lock not applied");
    check(!regs_ingress_commit_pending[6], "commit without frame lock still pending");

    // A disabled channel applies at once even with frame lock
    frame_report(7, 1'b1, 1'b1, 1'b0, 1'b0, 3'd2);
    write_ok(channel_address(7, 'h10), 32'h0300_2000);
    write_ok(channel_address(7, 'h00), 32'h100);
    @(negedge clk);
    expected = CONFIG_RESET;
    expected.gain_initial = 16'h2000;
    expected.gain_block_code = 3'd3;
    check(regs_ingress_config_active[7] == expected, "commit of a disabled channel not applied");

    // Restart after commit applies at the clear
    $display("[%0d] restart after commit", cycle);
    write_ok(channel_address(8, 'h00), 32'h1);
    frame_report(8, 1'b1, 1'b1, 1'b0, 1'b0, 3'd1);
    write_ok(channel_address(8, 'h0C), 32'h0000_5555);
    write_ok(channel_address(8, 'h00), 32'h101);
    write_ok(channel_address(8, 'h00), 32'h201);
    read_expect(channel_address(8, 'h00), 32'h301);
    read_expect(channel_address(8, 'h20), 32'h323);
    check(regs_ingress_config_active[8] == CONFIG_RESET, "commit applied during the restart");
    @(negedge clk);
    ingress_ctx_clear <= '{valid: 1'b1, channel: 6'd8};
    @(negedge clk);
    idle_units();
    expected = CONFIG_RESET;
    expected.timing_alpha = 8'h55;
    expected.timing_beta = 8'h55;
    check(regs_ingress_config_active[8] == expected, "commit lost across the restart");
    read_expect(channel_address(8, 'h00), 32'h1);
    read_expect(channel_address(8, 'h20), 32'h1);
  endtask

  // Copy a pending commit when ENABLE reads 0. Case 0 clears ENABLE under a
  // pending commit, case 1 writes COMMIT to a disabled channel, and case 2
  // clears ENABLE and sets COMMIT in one write. Each copy must land at the end
  // of the write cycle, the first in which ENABLE reads 0 and COMMIT reads 1.
  task automatic test_commit_while_disabled();
    logic [1:0] response;
    int unsigned write_cycle;
    chan_config_t old_config;
    chan_config_t expected;
    chan_config_t active_in_write;
    chan_config_t active_after_write;
    $display("[%0d] commit copied in the first cycle with ENABLE 0 and COMMIT 1", cycle);
    foreach (DISABLE_CHANNELS[k]) begin
      int channel = DISABLE_CHANNELS[k];

      // Leave the channel enabled or disabled with the shadow written
      write_ok(channel_address(channel, 'h00), k == 1 ? 32'h0 : 32'h1);
      frame_report(channel, 1'b1, 1'b1, 1'b0, 1'b0, 3'd0);
      write_ok(channel_address(channel, 'h08), 32'(16'h6060 + 16'(k)));
      old_config = regs_ingress_config_active[channel];
      expected = old_config;
      expected.phase_alpha = 8'(8'h60 + k);
      expected.phase_beta = 8'h60;
      if (k == 0) begin
        write_ok(channel_address(channel, 'h00), 32'h101);
        repeat (4) @(negedge clk);
        check(
            regs_ingress_commit_pending[channel] && regs_ingress_config_active[channel] == old_config,
            "commit of an enabled channel copied without its sample");
      end

      // Write the command and find the copy in the trace
      axi_write(channel_address(channel, 'h00), k == 0 ? 32'h0 : 32'h100, 4'hF, response,
                write_cycle);
      repeat (2) @(posedge clk);
      check(response == OKAY, "disable write refused");
      active_in_write = trace_active[write_cycle][k];
      active_after_write = trace_active[write_cycle+1][k];
      check(
          !trace_enable[write_cycle][k] && trace_commit[write_cycle][k]
                && active_in_write == old_config,
          $sformatf(
          "case %0d: ENABLE %0d, COMMIT %0d or the copy early in write cycle %0d",
          k,
          trace_enable[write_cycle][k],
          trace_commit[write_cycle][k],
          write_cycle
          ));
      check(
          k == 1 || (trace_enable[write_cycle-1][k] && (k == 2 || trace_commit[write_cycle-1][k])),
          $sformatf("case %0d: the cycle before the write cycle does not hold the old state", k));
      check(!trace_commit[write_cycle+1][k] && active_after_write == expected, $sformatf(
            "case %0d: commit not copied at the end of write cycle %0d", k, write_cycle));

      // Complete the drain and restart of a disable
      if (k != 1) begin
        @(negedge clk);
        ingress_regs_drain_done_valid   <= 1'b1;
        ingress_regs_drain_done_channel <= channel_t'(channel);
        @(negedge clk);
        idle_units();
        ingress_ctx_clear <= '{valid: 1'b1, channel: channel_t'(channel)};
        @(negedge clk);
        idle_units();
      end
      read_expect(channel_address(channel, 'h00), 32'h0);
    end
  endtask

  // Write COMMIT in every cycle of a window around a change of frame lock. The
  // registers must leave the copy to the applying sample whatever the mirror
  // says, so the commit stays pending until the ingress apply.
  task automatic test_commit_lock_window();
    logic [1:0] response;
    int unsigned write_cycle;
    int unsigned report_cycle;
    chan_config_t expected;
    $display("[%0d] commit around frame-lock changes", cycle);
    write_ok(channel_address(21, 'h00), 32'h1);
    for (int lock = 0; lock < 2; lock++) begin
      for (int delay = 0; delay < 10; delay++) begin
        frame_report(21, 1'(lock), 1'(lock), 1'(!lock), 1'b0, 3'd0);
        write_ok(channel_address(21, 'h0C), 32'(16'h1000 + 16'(lock * 16 + delay)));
        fork
          axi_write(channel_address(21, 'h00), 32'h101, 4'hF, response, write_cycle);
          begin
            repeat (delay) @(posedge clk);
            report_cycle = cycle;
            frame_report(21, 1'(!lock), 1'(!lock), 1'(lock), 1'b0, 3'd0);
          end
        join
        repeat (3) @(negedge clk);
        check(regs_ingress_config_active[21] == config_before_window(lock, delay), $sformatf(
              "commit at cycle %0d with frame lock %0d changing at %0d copied without its sample",
              write_cycle,
              lock,
              report_cycle
              ));
        check(
            regs_ingress_commit_pending[21], $sformatf(
            "commit at cycle %0d with frame lock changing at %0d dropped", write_cycle, report_cycle
            ));
        ingress_regs_commit_apply_valid   <= 1'b1;
        ingress_regs_commit_apply_channel <= 6'd21;
        @(negedge clk);
        idle_units();
        expected = CONFIG_RESET;
        expected.timing_alpha = 8'(lock * 16 + delay);
        expected.timing_beta = 8'h10;
        check(regs_ingress_config_active[21] == expected, $sformatf(
              "commit at cycle %0d with frame lock changing at %0d not applied by its sample",
              write_cycle,
              report_cycle
              ));
        check(!regs_ingress_commit_pending[21], "commit still pending after its sample");
      end
    end
    write_ok(channel_address(21, 'h00), 32'h0);
  endtask

  // Active configuration left by the previous step of the window
  function automatic chan_config_t config_before_window(input int lock, input int delay);
    chan_config_t value;
    value = CONFIG_RESET;
    if (lock == 0 && delay == 0) return value;
    value.timing_beta  = 8'h10;
    value.timing_alpha = (delay == 0) ? 8'(9) : 8'(lock * 16 + delay - 1);
    return value;
  endfunction

  // Check the W1S and W1C bits
  task automatic test_commands_and_events();
    logic [1:0] response;
    int unsigned write_cycle;
    $display("[%0d] W1S and W1C bits", cycle);
    write_ok(channel_address(11, 'h00), 32'h601);
    read_expect(channel_address(11, 'h00), 32'h601);
    write_ok(channel_address(11, 'h00), 32'h1);
    read_expect(channel_address(11, 'h00), 32'h601);
    @(negedge clk);
    ingress_regs_drain_done_valid   <= 1'b1;
    ingress_regs_drain_done_channel <= 6'd11;
    @(negedge clk);
    idle_units();
    read_expect(channel_address(11, 'h00), 32'h201);
    @(negedge clk);
    ingress_ctx_clear <= '{valid: 1'b1, channel: 6'd11};
    @(negedge clk);
    idle_units();
    read_expect(channel_address(11, 'h00), 32'h1);

    // Raise every event and clear them one at a time
    frame_report(12, 1'b1, 1'b1, 1'b1, 1'b1, 3'd0);
    phase_regs_lock <= '{valid: 1'b1, channel: 6'd12, acquired: 1'b0, lost: 1'b1};
    frame_regs_class_event <= '{
        valid: 1'b1,
        channel: 6'd12,
        change: 1'b1,
        ambiguous: 1'b1,
        constellation: CONST_16QAM
    };
    @(posedge clk);
    idle_units();
    repeat (2) @(posedge clk);
    read_expect(channel_address(12, 'h38), 32'h3F);
    for (int b = 0; b < 6; b++) begin
      write_ok(channel_address(12, 'h38), 32'(1) << b);
      read_expect(channel_address(12, 'h38), 32'h3F & ~((32'(2) << b) - 1));
    end

    // Keep an event raised in the cycle of its clear
    frame_report(12, 1'b1, 1'b0, 1'b0, 1'b1, 3'd0);
    @(negedge clk);
    u_host.awaddr <= 14'(channel_address(12, 'h38));
    u_host.awvalid <= 1'b1;
    u_host.wdata <= 32'h8;
    u_host.wstrb <= 4'hF;
    u_host.wvalid <= 1'b1;
    frame_regs_status <= '{
        valid: 1'b1,
        channel: 6'd12,
        frame_lock: 1'b1,
        rotation: 3'd0,
        lock_acquired: 1'b0,
        lock_lost: 1'b0,
        slip: 1'b1
    };
    @(negedge clk);
    check(u_dut.write_perform && u_dut.frame_status_s1.valid, "event and clear not aligned");
    u_host.awvalid <= 1'b0;
    u_host.wvalid <= 1'b0;
    frame_regs_status <= '0;
    u_host.bready <= 1'b1;
    repeat (2) @(negedge clk);
    u_host.bready <= 1'b0;
    read_expect(channel_address(12, 'h38), 32'h8);
    axi_write(channel_address(12, 'h38), 32'h8, 4'hF, response, write_cycle);
    read_expect(channel_address(12, 'h38), 32'h0);
    read_expect(channel_address(12, 'h34), 32'h0001_0003);
  endtask

  // Present a slip report at every cycle around the write cycle of a W1C write
  // of its EVENT bit. A report two cycles before the write cycle or later must
  // leave the bit set, and an earlier one must be cleared by the write.
  task automatic test_w1c_boundary();
    int channel = 47;
    logic [1:0] response;
    logic [31:0] data;
    int unsigned write_cycle;
    int unsigned report_cycle;
    bit offsets_seen[int];
    $display("[%0d] W1C write against a report at every offset", cycle);
    write_ok(channel_address(channel, 'h00), 32'h1);
    for (int trial = 0; trial < 60; trial++) begin
      int offset;
      bit expected;
      write_ok(channel_address(channel, 'h38), 32'h3F);
      read_expect(channel_address(channel, 'h38), 32'h0);
      fork
        axi_write(channel_address(channel, 'h38), 32'h8, 4'hF, response, write_cycle);
        begin
          repeat (trial % 9) @(posedge clk);
          report_cycle = cycle + 1;
          frame_report(channel, 1'b0, 1'b0, 1'b0, 1'b1, 3'd0);
        end
      join
      repeat (4) @(posedge clk);
      offset = int'(report_cycle) - int'(write_cycle);
      offsets_seen[offset] = 1;
      expected = offset >= -2;
      axi_read(channel_address(channel, 'h38), data, response);
      check(data[3] == expected, $sformatf(
            "report %0d cycles from the W1C write cycle leaves EVENT bit 3 at %0d, expected %0d",
            offset,
            data[3],
            expected
            ));
    end
    for (int offset = -4; offset <= 0; offset++) begin
      check(offsets_seen.exists(offset), $sformatf(
            "no report %0d cycles from the W1C write cycle", offset));
    end
    write_ok(channel_address(channel, 'h38), 32'h3F);
  endtask

  // Check the interrupt path
  task automatic test_interrupt();
    $display("[%0d] interrupt", cycle);
    write_ok(32'h014, 32'h1);
    write_ok(channel_address(40, 'h3C), 32'h2);
    frame_report(40, 1'b1, 1'b1, 1'b0, 1'b0, 3'd0);
    check(!dmd_host_irq, "interrupt from a masked event");
    read_expect(32'h010, 32'h0);
    frame_report(40, 1'b0, 1'b0, 1'b1, 1'b0, 3'd0);
    repeat (2) @(posedge clk);
    check(dmd_host_irq, "no interrupt from an unmasked event");
    read_expect(32'h010, 32'h1);
    read_expect(32'h018, 32'h0);
    read_expect(32'h01C, 32'h100);
    write_ok(32'h014, 32'h0);
    repeat (2) @(posedge clk);
    check(!dmd_host_irq, "interrupt with IRQ_ENABLE clear");
    write_ok(32'h014, 32'h1);
    write_ok(channel_address(40, 'h38), 32'h3);
    repeat (3) @(posedge clk);
    check(!dmd_host_irq, "interrupt after the event was cleared");
    read_expect(32'h01C, 32'h0);
  endtask

  // Check the status mirror, counters and S-curve sums
  task automatic test_status();
    int symbols = 37;
    int errors_sum = 0;
    $display("[%0d] status, counters and S-curve", cycle);
    write_ok(channel_address(50, 'h00), 32'h1);
    agc_regs_status <= '{valid: 1'b1, channel: 6'd50, gain: 16'h1234};
    snr_regs_status <= '{valid: 1'b1, channel: 6'd50, noise: 16'h0042, llr_scale: 16'h0BEE};
    output_regs_status <= '{
        valid: 1'b1,
        channel: 6'd50,
        constellation: CONST_8PSK,
        hold_filled: 1'b1
    };
    phase_regs_status <= '{
        valid: 1'b1,
        channel: 6'd50,
        loop_hold: 1'b0,
        error: phase_error_t'(5),
        freq: -32'sd1000
    };
    egress_regs_retire_valid <= 1'b1;
    egress_regs_retire_channel <= 6'd50;
    egress_regs_retire_phase_lock <= 1'b1;
    @(posedge clk);
    idle_units();
    frame_report(50, 1'b1, 1'b1, 1'b0, 1'b0, 3'd5);
    read_expect(channel_address(50, 'h20),
                32'h0000_0000 | 1 | 2 | 4 | (1 << 3) | (5 << 5) | (1 << 11));
    read_expect(channel_address(50, 'h24), 32'h0BEE_0042);
    read_expect(channel_address(50, 'h28), -32'sd1000);
    read_expect(channel_address(50, 'h2C), 32'h1234);
    read_expect(channel_address(50, 'h14), 32'h0);

    // Count symbols and global samples
    for (int i = 0; i < symbols; i++) begin
      timing_regs_status <= '{valid: 1'b1, channel: 6'd50, strobe: (i % 3) != 2};
      ingress_regs_sample_accepted <= 1'b1;
      ingress_regs_sample_discarded <= (i % 2) == 0;
      egress_regs_beat_sent <= (i % 4) == 0;
      @(posedge clk);
    end
    idle_units();
    repeat (3) @(posedge clk);
    read_expect(channel_address(50, 'h30), 32'(symbols - symbols / 3));
    read_expect(32'h020, 32'((symbols + 1) / 2));
    read_expect(32'h024, 32'(symbols));
    read_expect(32'h028, 32'((symbols + 3) / 4));

    // Accumulate errors under LOOP_HOLD, clear on the 0 to 1 write
    write_ok(channel_address(50, 'h00), 32'h3);
    for (int i = 0; i < 20; i++) begin
      int value = int'($urandom_range(
          0, (1 << PHASE_ERROR_WIDTH) - 1
      )) - (1 << (PHASE_ERROR_WIDTH - 1));
      phase_regs_status <= '{
          valid: 1'b1,
          channel: 6'd50,
          loop_hold: (i % 5) != 4,
          error: phase_error_t'(value),
          freq: '0
      };
      if ((i % 5) != 4) errors_sum += value;
      @(posedge clk);
    end
    idle_units();
    repeat (3) @(posedge clk);
    read_expect(channel_address(50, 'h14), 32'(errors_sum));
    read_expect(channel_address(50, 'h18), 32'd16);
    write_ok(channel_address(50, 'h00), 32'h3);
    read_expect(channel_address(50, 'h18), 32'd16);
    write_ok(channel_address(50, 'h00), 32'h1);
    write_ok(channel_address(50, 'h00), 32'h3);
    read_expect(channel_address(50, 'h14), 32'h0);
    read_expect(channel_address(50, 'h18), 32'h0);

    // Clear the mirror and keep the counters
    write_ok(channel_address(50, 'h00), 32'h201);
    @(negedge clk);
    ingress_ctx_clear <= '{valid: 1'b1, channel: 6'd50};
    @(negedge clk);
    idle_units();
    read_expect(channel_address(50, 'h20), 32'h1);
    read_expect(channel_address(50, 'h24), 32'h0);
    read_expect(channel_address(50, 'h28), 32'h0);
    read_expect(channel_address(50, 'h2C), 32'h0);
    read_expect(channel_address(50, 'h30), 32'(symbols - symbols / 3));
  endtask

  // Form one classifier verdict
  function automatic class_event_t verdict(input int channel, input bit change, input bit ambiguous,
                                           input constellation_e constellation);
    return
    '{
        valid: 1'b1,
        channel: channel_t'(channel),
        change: change,
        ambiguous: ambiguous,
        constellation: constellation
    }
    ;
  endfunction

  // Drive one verdict for a cycle. Do not drive the port again in the same time step,
  // because in Verilator the clear of one call then overrode the verdict of the next.
  task automatic drive_verdict(input int channel, input bit change, input bit ambiguous,
                               input constellation_e constellation);
    frame_regs_class_event <= verdict(channel, change, ambiguous, constellation);
    @(posedge clk);
    frame_regs_class_event <= '0;
  endtask

  // Start a write of EVENT and present a verdict so that both land at the same edge
  task automatic clear_with_verdict(input int channel, input logic [31:0] clear_bits,
                                    input bit change, input bit ambiguous);
    @(negedge clk);
    u_host.awaddr <= 14'(channel_address(channel, 'h38));
    u_host.awvalid <= 1'b1;
    u_host.wdata <= clear_bits;
    u_host.wstrb <= 4'hF;
    u_host.wvalid <= 1'b1;
    frame_regs_class_event <= '{
        valid: 1'b1,
        channel: channel_t'(channel),
        change: change,
        ambiguous: ambiguous,
        constellation: CONST_8PSK
    };
    @(negedge clk);
    check(u_dut.write_perform && u_dut.class_event_s1.valid, "verdict and clear not aligned");
    u_host.awvalid <= 1'b0;
    u_host.wvalid <= 1'b0;
    frame_regs_class_event <= '0;
    u_host.bready <= 1'b1;
    repeat (2) @(negedge clk);
    u_host.bready <= 1'b0;
  endtask

  // Check the classifier's counts, events and status
  task automatic test_classifier();
    int changes[NUM_CHANNELS];
    int ambiguous[NUM_CHANNELS];
    logic [5:0] events[NUM_CHANNELS];
    int channels[4] = '{16, 17, 18, 19};
    int channel;
    bit change;
    bit unclear;
    $display("[%0d] classifier verdicts, counts and status", cycle);
    foreach (changes[c]) begin
      changes[c]   = 0;
      ambiguous[c] = 0;
      events[c]    = '0;
    end

    // Count random verdicts of four channels, back to back and with gaps
    for (int i = 0; i < 400; i++) begin
      channel = channels[$urandom_range(3)];
      change  = 1'($urandom);
      unclear = !change && ($urandom_range(2) == 0);
      frame_regs_class_event <= verdict(
          channel, change, unclear, constellation_e'($urandom_range(3))
      );
      changes[channel] += change;
      ambiguous[channel] += unclear;
      if (change) events[channel][4] = 1'b1;
      if (unclear) events[channel][5] = 1'b1;
      @(posedge clk);
      if ($urandom_range(3) == 0) begin
        frame_regs_class_event <= '0;
        @(posedge clk);
      end
    end
    frame_regs_class_event <= '0;
    repeat (2) @(posedge clk);
    foreach (channels[k]) begin
      read_expect(channel_address(channels[k], 'h1C), {
                  16'(ambiguous[channels[k]]), 16'(changes[channels[k]])});
      read_expect(channel_address(channels[k], 'h38), 32'(events[channels[k]]));
      read_expect(channel_address(channels[k], 'h34), 32'h0);
    end

    // Let reports of different channels and units meet in one cycle
    $display("[%0d] verdicts beside other reports in the same cycle", cycle);
    frame_regs_class_event <= verdict(24, 1'b1, 1'b0, CONST_64QAM);
    @(posedge clk);
    frame_regs_class_event <= '{
        valid: 1'b1,
        channel: 6'd27,
        change: 1'b0,
        ambiguous: 1'b1,
        constellation: CONST_QPSK
    };
    frame_regs_status <= '{
        valid: 1'b1,
        channel: 6'd25,
        frame_lock: 1'b1,
        rotation: 3'd0,
        lock_acquired: 1'b0,
        lock_lost: 1'b0,
        slip: 1'b1
    };
    phase_regs_lock <= '{valid: 1'b1, channel: 6'd26, acquired: 1'b0, lost: 1'b1};
    @(posedge clk);
    frame_regs_class_event <= '{
        valid: 1'b1,
        channel: 6'd25,
        change: 1'b1,
        ambiguous: 1'b0,
        constellation: CONST_16QAM
    };
    frame_regs_status <= '{
        valid: 1'b1,
        channel: 6'd27,
        frame_lock: 1'b1,
        rotation: 3'd0,
        lock_acquired: 1'b1,
        lock_lost: 1'b0,
        slip: 1'b1
    };
    phase_regs_lock <= '{valid: 1'b1, channel: 6'd25, acquired: 1'b0, lost: 1'b1};
    @(posedge clk);
    idle_units();
    repeat (2) @(posedge clk);
    read_expect(channel_address(24, 'h38), 32'h10);
    read_expect(channel_address(25, 'h38), 32'h1C);
    read_expect(channel_address(26, 'h38), 32'h04);
    read_expect(channel_address(27, 'h38), 32'h29);
    read_expect(channel_address(24, 'h1C), 32'h0000_0001);
    read_expect(channel_address(25, 'h1C), 32'h0000_0001);
    read_expect(channel_address(27, 'h1C), 32'h0001_0000);
    read_expect(channel_address(25, 'h34), 32'h0000_0001);
    read_expect(channel_address(27, 'h34), 32'h0000_0001);

    // Keep a verdict raised in the cycle of its clear, and count it
    $display("[%0d] verdicts meeting a W1C write of EVENT", cycle);
    write_ok(channel_address(28, 'h38), 32'h3F);
    clear_with_verdict(28, 32'h10, 1'b1, 1'b0);
    read_expect(channel_address(28, 'h38), 32'h10);
    clear_with_verdict(28, 32'h20, 1'b0, 1'b1);
    read_expect(channel_address(28, 'h38), 32'h30);
    clear_with_verdict(28, 32'h10, 1'b0, 1'b1);
    read_expect(channel_address(28, 'h38), 32'h20);
    clear_with_verdict(28, 32'h3F, 1'b1, 1'b1);
    read_expect(channel_address(28, 'h38), 32'h30);
    read_expect(channel_address(28, 'h1C), 32'h0003_0002);
    write_ok(channel_address(28, 'h38), 32'h30);
    read_expect(channel_address(28, 'h38), 32'h0);

    // Show the verdict in STATUS, clear it at a restart and keep the counts
    $display("[%0d] classified constellation in STATUS", cycle);
    write_ok(channel_address(29, 'h00), 32'h1);
    read_expect(channel_address(29, 'h20), 32'h1);
    drive_verdict(29, 1'b0, 1'b1, CONST_QPSK);
    repeat (2) @(posedge clk);
    read_expect(channel_address(29, 'h20), 32'h1);
    drive_verdict(29, 1'b1, 1'b0, CONST_64QAM);
    repeat (2) @(posedge clk);
    read_expect(channel_address(29, 'h20), 32'h1 | (3 << 12) | (1 << 14));
    drive_verdict(29, 1'b0, 1'b1, CONST_8PSK);
    repeat (2) @(posedge clk);
    read_expect(channel_address(29, 'h20), 32'h1 | (1 << 12) | (1 << 14));
    drive_verdict(29, 1'b0, 1'b0, CONST_QPSK);
    repeat (2) @(posedge clk);
    read_expect(channel_address(29, 'h20), 32'h1 | (1 << 14));
    write_ok(channel_address(29, 'h00), 32'h201);
    @(negedge clk);
    ingress_ctx_clear <= '{valid: 1'b1, channel: 6'd29};
    @(negedge clk);
    idle_units();
    read_expect(channel_address(29, 'h20), 32'h1);
    read_expect(channel_address(29, 'h1C), 32'h0002_0001);
    read_expect(channel_address(29, 'h38), 32'h30);
    drive_verdict(29, 1'b0, 1'b1, CONST_QPSK);
    repeat (2) @(posedge clk);
    read_expect(channel_address(29, 'h20), 32'h1);

    // Raise the interrupt through EVENT_MASK bits 4 and 5
    $display("[%0d] classifier interrupts", cycle);
    write_ok(32'h014, 32'h1);
    write_ok(channel_address(33, 'h3C), 32'h20);
    drive_verdict(33, 1'b1, 1'b0, CONST_16QAM);
    repeat (4) @(posedge clk);
    check(!dmd_host_irq, "interrupt from a masked constellation change");
    drive_verdict(33, 1'b0, 1'b1, CONST_16QAM);
    repeat (4) @(posedge clk);
    check(dmd_host_irq, "no interrupt from an unmasked ambiguity");
    read_expect(32'h01C, 32'h2);
    write_ok(channel_address(33, 'h38), 32'h20);
    repeat (3) @(posedge clk);
    check(!dmd_host_irq, "interrupt after the ambiguity was cleared");
    write_ok(channel_address(33, 'h3C), 32'h10);
    repeat (4) @(posedge clk);
    check(dmd_host_irq, "no interrupt from an unmasked constellation change");
    write_ok(channel_address(33, 'h38), 32'h10);
    write_ok(channel_address(33, 'h3C), 32'h0);
    write_ok(32'h014, 32'h0);
    repeat (3) @(posedge clk);
    check(!dmd_host_irq, "interrupt left after the classifier test");

    // Saturate both counts
    $display("[%0d] classifier count saturation", cycle);
    frame_regs_class_event <= '{
        valid: 1'b1,
        channel: 6'd61,
        change: 1'b1,
        ambiguous: 1'b1,
        constellation: CONST_64QAM
    };
    repeat (65540) @(posedge clk);
    idle_units();
    repeat (3) @(posedge clk);
    read_expect(channel_address(61, 'h1C), 32'hFFFF_FFFF);
    read_expect(channel_address(61, 'h34), 32'h0);
    read_expect(channel_address(60, 'h1C), 32'h0);
  endtask

  // Saturate the lock counters
  task automatic test_saturation();
    $display("[%0d] counter saturation", cycle);
    for (int i = 0; i < 65540; i++) begin
      frame_regs_status <= '{
          valid: 1'b1,
          channel: 6'd60,
          frame_lock: 1'b0,
          rotation: 3'd0,
          lock_acquired: 1'b0,
          lock_lost: 1'b1,
          slip: 1'b1
      };
      @(posedge clk);
    end
    idle_units();
    repeat (3) @(posedge clk);
    read_expect(channel_address(60, 'h34), 32'hFFFF_FFFF);
  endtask

  // Reset with traffic and access every channel in the first cycle after it
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic [1:0] response;
    int unsigned write_cycle;
    $display("[%0d] reset in traffic", cycle);
    write_ok(channel_address(3, 'h3C), 32'h15);
    u_host.awaddr  <= 14'(channel_address(3, 'h04));
    u_host.awvalid <= 1'b1;
    u_host.wdata   <= 32'h0000_0622;
    u_host.wstrb   <= 4'hF;
    u_host.wvalid  <= 1'b1;
    u_host.araddr  <= 14'(channel_address(3, 'h3C));
    u_host.arvalid <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      check(!dmd_host_awready && !dmd_host_wready && !dmd_host_arready, "ready during reset");
      check(!dmd_host_bvalid && !dmd_host_rvalid && !dmd_host_irq, "response during reset");
    end
    idle_host();
    u_host.awaddr <= 14'(channel_address(3, 'h04));
    u_host.awvalid <= 1'b1;
    u_host.wdata <= 32'h0000_0622;
    u_host.wstrb <= 4'hF;
    u_host.wvalid <= 1'b1;
    u_host.araddr <= 14'(channel_address(3, 'h3C));
    u_host.arvalid <= 1'b1;
    u_host.bready <= 1'b1;
    u_host.rready <= 1'b1;
    rst_n <= 1'b1;
    while (!rst_sync_n) begin
      @(posedge clk);
    end
    check(!dmd_host_awready && !dmd_host_wready && !dmd_host_arready,
          "ready in the first cycle after reset");
    fork
      begin
        do @(posedge clk); while (!dmd_host_awready);
        u_host.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!dmd_host_wready);
        u_host.wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!dmd_host_arready);
        u_host.arvalid <= 1'b0;
        do @(posedge clk); while (!dmd_host_rvalid);
        check(dmd_host_rdata == 32'h0 && dmd_host_rresp == OKAY, "first read after reset");
      end
      begin
        do @(posedge clk); while (!dmd_host_bvalid);
        check(dmd_host_bresp == OKAY, "first write after reset");
      end
    join
    idle_host();
    @(posedge clk);
    read_expect(channel_address(3, 'h04), 32'h0000_0622);
    axi_read(channel_address(5, 'h00), data, response);
    check(data == 32'h0 && response == OKAY, "CTRL after reset");
    axi_write(channel_address(5, 'h00), 32'h1, 4'hF, response, write_cycle);
    read_expect(32'h024, 32'h0);
  endtask

  initial begin
    $display("tb_regs: start");
    u_host.configure($urandom, 2);
    u_host.ready_delay_max = 1;
    u_host.random_prot = 1;
    rst_n = 1'b0;
    reset_dut();
    test_header();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_commit();
    test_commit_lock_window();
    test_commit_while_disabled();
    test_commands_and_events();
    test_w1c_boundary();
    test_interrupt();
    test_status();
    test_classifier();
    test_saturation();
    test_reset_in_traffic();
    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $error("tb_regs: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    #2000000;
    $display("TEST FAILED: time-out");
    $error("tb_regs: time-out");
    $finish;
  end

endmodule
