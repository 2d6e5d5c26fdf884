// Configuration RAM testbench
module tb_regs_config;
  import jd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SWEEP_CYCLES = 64;
  localparam logic [13:0] CHANNEL_BASE = 14'h1000;
  localparam logic [5:0] OFFSET_CTRL = 6'h00;
  localparam logic [5:0] OFFSET_CFG_MODE = 6'h04;
  localparam logic [5:0] OFFSET_CFG_PHASE_LOOP = 6'h08;
  localparam logic [5:0] OFFSET_CFG_TIMING_LOOP = 6'h0C;
  localparam logic [5:0] OFFSET_CFG_GAIN = 6'h10;
  localparam logic [31:0] CTRL_ENABLE = 32'h001;
  localparam logic [31:0] CTRL_COMMIT = 32'h100;
  localparam logic [31:0] CTRL_RESTART = 32'h200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  logic [13:0] host_dmd_awaddr = '0;
  logic host_dmd_awvalid = 1'b0;
  logic dmd_host_awready;
  logic [31:0] host_dmd_wdata = '0;
  logic [3:0] host_dmd_wstrb = '0;
  logic host_dmd_wvalid = 1'b0;
  logic dmd_host_wready;
  logic [1:0] dmd_host_bresp;
  logic dmd_host_bvalid;
  logic host_dmd_bready = 1'b1;
  logic [13:0] host_dmd_araddr = '0;
  logic host_dmd_arvalid = 1'b0;
  logic dmd_host_arready;
  logic [31:0] dmd_host_rdata;
  logic [1:0] dmd_host_rresp;
  logic dmd_host_rvalid;
  logic host_dmd_rready = 1'b1;
  logic dmd_host_irq;

  logic regs_ingress_ready;
  logic [NUM_CHANNELS-1:0] regs_ingress_enable;
  logic [NUM_CHANNELS-1:0] regs_ingress_loop_hold;
  logic [NUM_CHANNELS-1:0] regs_ingress_commit_pending;
  logic [NUM_CHANNELS-1:0] regs_ingress_restart_busy;
  logic [NUM_CHANNELS-1:0] regs_ingress_drain_busy;
  config_read_t ingress_regs_config_read = '0;
  chan_config_t regs_ingress_config;
  logic [NUM_CHANNELS-1:0] ingress_regs_busy = '0;
  channel_clear_t ingress_ctx_clear = '0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  jd_regs #(
      .CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .ctx_regs_ready                 (1'b1),
      .host_dmd_awaddr                (host_dmd_awaddr),
      .host_dmd_awprot                (3'd0),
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
      .host_dmd_arprot                (3'd0),
      .host_dmd_arvalid               (host_dmd_arvalid),
      .dmd_host_arready               (dmd_host_arready),
      .dmd_host_rdata                 (dmd_host_rdata),
      .dmd_host_rresp                 (dmd_host_rresp),
      .dmd_host_rvalid                (dmd_host_rvalid),
      .host_dmd_rready                (host_dmd_rready),
      .dmd_host_irq                   (dmd_host_irq),
      .regs_ingress_ready             (regs_ingress_ready),
      .regs_ingress_enable            (regs_ingress_enable),
      .regs_ingress_loop_hold         (regs_ingress_loop_hold),
      .regs_ingress_commit_pending    (regs_ingress_commit_pending),
      .regs_ingress_restart_busy      (regs_ingress_restart_busy),
      .regs_ingress_drain_busy        (regs_ingress_drain_busy),
      .ingress_regs_config_read       (ingress_regs_config_read),
      .regs_ingress_config            (regs_ingress_config),
      .ingress_regs_busy              (ingress_regs_busy),
      .ingress_regs_drain_done_valid  (1'b0),
      .ingress_regs_drain_done_channel('0),
      .ingress_regs_sample_accepted   (1'b0),
      .ingress_regs_sample_discarded  (1'b0),
      .ingress_ctx_clear              (ingress_ctx_clear),
      .agc_regs_status                ('0),
      .timing_regs_status             ('0),
      .phase_regs_status              ('0),
      .frame_regs_status              ('0),
      .snr_regs_status                ('0),
      .output_regs_status             ('0),
      .frame_regs_class_event         ('0),
      .phase_regs_lock                ('0),
      .derotator_regs_status          ('0),
      .egress_regs_retire_valid       (1'b0),
      .egress_regs_retire_channel     ('0),
      .egress_regs_retire_phase_lock  (1'b0),
      .egress_regs_beat_sent          (1'b0)
  );

  function automatic logic [13:0] channel_address(input int channel, input logic [5:0] offset);
    return CHANNEL_BASE + 14'(channel * 64) + 14'(offset);
  endfunction

  task automatic check(input string what, input logic [127:0] seen, input logic [127:0] expected);
    if (seen !== expected) begin
      $display("TEST FAILED: cycle %0d %s: saw 0x%0h, expected 0x%0h", cycle, what, seen, expected);
      errors++;
    end
  endtask

  // Drive host signals a little after the edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic host_write(input logic [13:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF);
    host_dmd_awaddr  = address;
    host_dmd_wdata   = data;
    host_dmd_wstrb   = strobe;
    host_dmd_awvalid = 1'b1;
    host_dmd_wvalid  = 1'b1;
    while (host_dmd_awvalid || host_dmd_wvalid) begin
      logic address_taken;
      logic data_taken;
      address_taken = dmd_host_awready;
      data_taken = dmd_host_wready;
      step();
      if (address_taken) host_dmd_awvalid = 1'b0;
      if (data_taken) host_dmd_wvalid = 1'b0;
    end
    while (!dmd_host_bvalid) step();
    check("write response", 128'(dmd_host_bresp), 128'(2'b00));
    step();
  endtask

  // Read a word and give the cycles from the AR handshake to the first RVALID cycle
  task automatic host_read(input logic [13:0] address, output logic [31:0] data,
                           output int unsigned latency);
    int unsigned handshake;
    host_dmd_araddr  = address;
    host_dmd_arvalid = 1'b1;
    while (!dmd_host_arready) step();
    handshake = cycle;
    step();
    host_dmd_arvalid = 1'b0;
    while (!dmd_host_rvalid) step();
    latency = cycle - handshake;
    data = dmd_host_rdata;
    step();
  endtask

  task automatic expect_read(input logic [13:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    int unsigned latency;
    host_read(address, data, latency);
    check(what, 128'(data), 128'(expected));
    check({what, " latency"}, 128'(latency), 64'd3);
  endtask

  // Present an issue read and return the word of the next cycle
  task automatic issue_read(input int channel, input logic copy, output chan_config_t word);
    ingress_regs_config_read = '{valid: 1'b1, channel: channel_t'(channel), copy: copy};
    step();
    ingress_regs_config_read = '0;
    word = regs_ingress_config;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) step();
  endtask

  // Count the cycles from the release of reset to the open ports
  task automatic check_sweep(input string what);
    int unsigned released;
    released = cycle;
    while (!dmd_host_awready) begin
      check({what, " ports closed"}, 128'({dmd_host_wready, dmd_host_arready, regs_ingress_ready}),
            64'd0);
      step();
    end
    check({what, " first open cycle"}, 128'(cycle - released), 128'(SWEEP_CYCLES));
    check({what, " ingress ready"}, 128'(regs_ingress_ready), 64'd1);
  endtask

  // Perform a write in the cycle in which a disabled channel's copy is released
  task automatic same_edge_write(input logic [13:0] address, input logic [31:0] data,
                                 input int channel);
    host_dmd_awaddr  = address;
    host_dmd_wdata   = data;
    host_dmd_wstrb   = 4'hF;
    host_dmd_awvalid = 1'b1;
    host_dmd_wvalid  = 1'b1;
    while (!(dmd_host_awready && dmd_host_wready)) step();
    step();
    host_dmd_awvalid = 1'b0;
    host_dmd_wvalid = 1'b0;
    ingress_regs_busy[channel] = 1'b0;
    #1;
    check("write performed with the copy", 128'({u_dut.write_perform, u_dut.copy_onehot[channel]}),
          64'b11);
    step();
    check("write response", 128'(dmd_host_bvalid), 64'd1);
  endtask

  chan_config_t word;
  chan_config_t expected_config;
  logic [31:0] data;
  int unsigned latency;

  initial begin
    // Release reset between edges, so cycle 0 of the sweep starts here
    wait_cycles(3);
    rst_n = 1'b1;
    $display("checking the sweep after reset");
    check_sweep("first sweep");

    $display("checking a reset within the sweep");
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(30);
    rst_n = 1'b0;
    wait_cycles(1);
    rst_n = 1'b1;
    check_sweep("restarted sweep");

    $display("checking the CFG reset values");
    expect_read(channel_address(5, OFFSET_CFG_MODE), 32'h0000_0621, "CFG_MODE reset");
    expect_read(channel_address(5, OFFSET_CFG_PHASE_LOOP), 32'h0000_2E26, "CFG_PHASE_LOOP reset");
    expect_read(channel_address(63, OFFSET_CFG_TIMING_LOOP), 32'h0000_3027,
                "CFG_TIMING_LOOP reset");
    expect_read(channel_address(0, OFFSET_CFG_GAIN), 32'h0200_1000, "CFG_GAIN reset");
    issue_read(17, 1'b0, word);
    check("active reset row", 128'(word), 128'(CONFIG_RESET));

    $display("checking masked CFG writes");
    host_write(channel_address(5, OFFSET_CFG_MODE), 32'hFFFF_FFFF, 4'b0001);
    expect_read(channel_address(5, OFFSET_CFG_MODE), 32'h0000_0677, "CFG_MODE byte 0");
    host_write(channel_address(5, OFFSET_CFG_GAIN), 32'hFFAB_CDEF, 4'b1010);
    expect_read(channel_address(5, OFFSET_CFG_GAIN), 32'h0700_CD00, "CFG_GAIN bytes 1 and 3");
    expect_read(channel_address(5, OFFSET_CFG_PHASE_LOOP), 32'h0000_2E26, "CFG_PHASE_LOOP kept");
    host_write(channel_address(5, OFFSET_CFG_MODE), 32'hFFFF_FFFF, 4'b0100);
    expect_read(channel_address(5, OFFSET_CFG_MODE), 32'h00F1_0677, "CFG_MODE byte 2");
    issue_read(5, 1'b0, word);
    check("active row before the commit", 128'(word), 128'(CONFIG_RESET));

    $display("checking the copy at issue");
    host_write(channel_address(5, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT);
    check("COMMIT set", 128'(regs_ingress_commit_pending[5]), 64'd1);
    expected_config = CONFIG_RESET;
    expected_config.constellation_mode = constellation_mode_e'(3'd7);
    expected_config.detector = detector_e'(3'd7);
    expected_config.gain_initial = 16'hCD00;
    expected_config.gain_block_code = 3'd7;
    expected_config.gain_freeze = 1'b1;
    expected_config.iq_enable = 1'b1;
    expected_config.iq_hold = 1'b1;
    expected_config.iq_rate = 2'd3;
    ingress_regs_config_read = '{valid: 1'b1, channel: channel_t'(5), copy: 1'b1};
    step();
    ingress_regs_config_read = '0;
    check("shadow word at issue", 128'(regs_ingress_config), 128'(expected_config));
    check("COMMIT cleared at the end of the read", 128'(regs_ingress_commit_pending[5]), 64'd0);
    step();
    issue_read(5, 1'b0, word);
    check("active row after the copy", 128'(word), 128'(expected_config));

    $display("checking the engine copy of a disabled channel");
    host_write(channel_address(9, OFFSET_CFG_PHASE_LOOP), 32'h0000_1234);
    ingress_regs_busy[9] = 1'b1;
    host_write(channel_address(9, OFFSET_CTRL), CTRL_COMMIT);
    wait_cycles(20);
    check("COMMIT held while busy", 128'(regs_ingress_commit_pending[9]), 64'd1);
    issue_read(9, 1'b0, word);
    check("active row while busy", 128'(word), 128'(CONFIG_RESET));
    ingress_regs_busy[9] = 1'b0;
    step();
    check("COMMIT cleared by the engine", 128'(regs_ingress_commit_pending[9]), 64'd0);
    step();
    expected_config = CONFIG_RESET;
    expected_config.phase_alpha = 8'h34;
    expected_config.phase_beta = 8'h12;
    issue_read(9, 1'b0, word);
    check("active row after the engine copy", 128'(word), 128'(expected_config));

    $display("checking the copy at the channel clear");
    host_write(channel_address(12, OFFSET_CTRL), CTRL_ENABLE);
    host_write(channel_address(12, OFFSET_CFG_TIMING_LOOP), 32'h0000_5678);
    host_write(channel_address(12, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT | CTRL_RESTART);
    wait_cycles(5);
    check("COMMIT held while enabled", 128'(regs_ingress_commit_pending[12]), 64'd1);
    ingress_ctx_clear = '{valid: 1'b1, channel: channel_t'(12)};
    step();
    ingress_ctx_clear = '0;
    check("COMMIT cleared at the clear", 128'(regs_ingress_commit_pending[12]), 64'd0);
    check("RESTART cleared at the clear", 128'(regs_ingress_restart_busy[12]), 64'd0);
    step();
    expected_config = CONFIG_RESET;
    expected_config.timing_alpha = 8'h78;
    expected_config.timing_beta = 8'h56;
    issue_read(12, 1'b0, word);
    check("active row after the clear copy", 128'(word), 128'(expected_config));

    $display("checking a CFG read delayed by engine copies");
    ingress_regs_busy = '1;
    for (int c = 20; c < 23; c++) begin
      host_write(channel_address(c, OFFSET_CTRL), CTRL_COMMIT);
    end
    host_dmd_araddr  = channel_address(20, OFFSET_CFG_MODE);
    host_dmd_arvalid = 1'b1;
    while (!dmd_host_arready) step();
    begin
      int unsigned handshake;
      handshake = cycle;
      step();
      host_dmd_arvalid  = 1'b0;
      ingress_regs_busy = '0;
      while (!dmd_host_rvalid) step();
      check("CFG read delayed by three copies", 128'(cycle - handshake), 64'd6);
      check("delayed CFG read", 128'(dmd_host_rdata), 64'h0000_0621);
      step();
    end
    for (int c = 20; c < 23; c++) begin
      check("COMMIT cleared by the engine", 128'(regs_ingress_commit_pending[c]), 64'd0);
    end

    $display("checking a CFG write and a COMMIT write at the edge of a copy");
    ingress_regs_busy[30] = 1'b1;
    ingress_regs_busy[31] = 1'b1;
    host_write(channel_address(30, OFFSET_CTRL), CTRL_COMMIT);
    host_write(channel_address(31, OFFSET_CTRL), CTRL_COMMIT);
    same_edge_write(channel_address(30, OFFSET_CFG_MODE), 32'h0000_0623, 30);
    check("COMMIT cleared by the copy", 128'(regs_ingress_commit_pending[30]), 64'd0);
    expect_read(channel_address(30, OFFSET_CFG_MODE), 32'h0000_0623,
                "CFG write kept in the shadow");
    issue_read(30, 1'b0, word);
    check("CFG write left out of the copy", 128'(word), 128'(CONFIG_RESET));
    ingress_regs_busy[31] = 1'b1;
    same_edge_write(channel_address(31, OFFSET_CTRL), CTRL_COMMIT, 31);
    ingress_regs_busy[31] = 1'b1;
    step();
    check("COMMIT written at the copy's edge stays set", 128'(regs_ingress_commit_pending[31]),
          64'd1);
    ingress_regs_busy[31] = 1'b0;
    step();
    check("second copy clears COMMIT", 128'(regs_ingress_commit_pending[31]), 64'd0);

    $display("checking a status read and a CTRL read");
    expect_read(channel_address(12, OFFSET_CTRL), CTRL_ENABLE, "CTRL after the restart");
    expect_read(channel_address(3, 6'h30), 32'h0, "SYMBOL_COUNT after the sweep");
    expect_read(14'h000, 32'h4A44_0300, "ID");

    $display("checking each corrector field through a copy");
    for (int field = 0; field < 3; field++) begin
      logic [31:0] mode;
      mode = 32'h0000_0621 | (field == 0 ? 32'h0010_0000 : field == 1 ? 32'h0020_0000
                              : 32'h0080_0000);
      host_write(channel_address(40, OFFSET_CFG_MODE), mode | 32'h000E_0000);
      expect_read(channel_address(40, OFFSET_CFG_MODE), mode, "CFG_MODE without bits 19 to 17");
      host_write(channel_address(40, OFFSET_CTRL), CTRL_COMMIT);
      wait_cycles(2);
      expected_config = CONFIG_RESET;
      expected_config.iq_enable = field == 0;
      expected_config.iq_hold = field == 1;
      expected_config.iq_rate = field == 2 ? 2'd2 : 2'd0;
      issue_read(40, 1'b0, word);
      check("active row after a corrector commit", 128'(word), 128'(expected_config));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
