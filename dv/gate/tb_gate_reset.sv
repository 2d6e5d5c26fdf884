// Netlist reset check
module tb_gate_reset;
  localparam time CLOCK_PERIOD = 2500;
  localparam int RESET_CYCLES = 16;
  localparam int SYNCHRONIZER_EDGES = 2;
  localparam int HOST_OPEN_CYCLE = 64;
  localparam int STREAM_OPEN_CYCLE = 65;
  localparam int CHECK_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 2000;

  // Registers read once the ports are open
  localparam logic [13:0] ID_ADDRESS = 14'h000;
  localparam logic [31:0] ID_VALUE = 32'h4A44_0300;
  localparam logic [13:0] CHANNEL_BASE = 14'h1000;
  localparam logic [13:0] CHANNEL_STRIDE = 14'h040;
  localparam logic [13:0] CFG_MODE_OFFSET = 14'h04;
  localparam logic [31:0] CFG_MODE_RESET = 32'h0000_0621;
  localparam int LAST_CHANNEL = 63;

  logic        clk;
  logic        rst_n;
  logic [31:0] chz_dmd_tdata;
  logic [ 5:0] chz_dmd_tdest;
  logic        chz_dmd_tvalid;
  logic        dmd_chz_tready;
  logic [47:0] dmd_dec_tdata;
  logic [ 8:0] dmd_dec_tuser;
  logic [ 5:0] dmd_dec_tdest;
  logic        dmd_dec_tvalid;
  logic        dec_dmd_tready;
  logic [13:0] host_dmd_awaddr;
  logic [ 2:0] host_dmd_awprot;
  logic        host_dmd_awvalid;
  logic        dmd_host_awready;
  logic [31:0] host_dmd_wdata;
  logic [ 3:0] host_dmd_wstrb;
  logic        host_dmd_wvalid;
  logic        dmd_host_wready;
  logic [ 1:0] dmd_host_bresp;
  logic        dmd_host_bvalid;
  logic        host_dmd_bready;
  logic [13:0] host_dmd_araddr;
  logic [ 2:0] host_dmd_arprot;
  logic        host_dmd_arvalid;
  logic        dmd_host_arready;
  logic [31:0] dmd_host_rdata;
  logic [ 1:0] dmd_host_rresp;
  logic        dmd_host_rvalid;
  logic        host_dmd_rready;
  logic        dmd_host_irq;

  jd_demod_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .chz_dmd_tdata   (chz_dmd_tdata),
      .chz_dmd_tdest   (chz_dmd_tdest),
      .chz_dmd_tvalid  (chz_dmd_tvalid),
      .dmd_chz_tready  (dmd_chz_tready),
      .dmd_dec_tdata   (dmd_dec_tdata),
      .dmd_dec_tuser   (dmd_dec_tuser),
      .dmd_dec_tdest   (dmd_dec_tdest),
      .dmd_dec_tvalid  (dmd_dec_tvalid),
      .dec_dmd_tready  (dec_dmd_tready),
      .host_dmd_awaddr (host_dmd_awaddr),
      .host_dmd_awprot (host_dmd_awprot),
      .host_dmd_awvalid(host_dmd_awvalid),
      .dmd_host_awready(dmd_host_awready),
      .host_dmd_wdata  (host_dmd_wdata),
      .host_dmd_wstrb  (host_dmd_wstrb),
      .host_dmd_wvalid (host_dmd_wvalid),
      .dmd_host_wready (dmd_host_wready),
      .dmd_host_bresp  (dmd_host_bresp),
      .dmd_host_bvalid (dmd_host_bvalid),
      .host_dmd_bready (host_dmd_bready),
      .host_dmd_araddr (host_dmd_araddr),
      .host_dmd_arprot (host_dmd_arprot),
      .host_dmd_arvalid(host_dmd_arvalid),
      .dmd_host_arready(dmd_host_arready),
      .dmd_host_rdata  (dmd_host_rdata),
      .dmd_host_rresp  (dmd_host_rresp),
      .dmd_host_rvalid (dmd_host_rvalid),
      .host_dmd_rready (host_dmd_rready),
      .dmd_host_irq    (dmd_host_irq)
  );

  tb_axil_if u_host (.clk(clk));

  `include "tb_axil_connect.svh"

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  int error_count = 0;
  int cycle = 0;
  bit released = 0;
  bit stream_opened = 0;

  function automatic void fail(input string text);
    error_count++;
    if (error_count <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // Control outputs, each one bit
  function automatic logic [7:0] control_outputs();
    return {
      dmd_chz_tready,
      dmd_dec_tvalid,
      dmd_host_awready,
      dmd_host_wready,
      dmd_host_bvalid,
      dmd_host_arready,
      dmd_host_rvalid,
      dmd_host_irq
    };
  endfunction

  // Check the control outputs in the middle of every cycle, counted from the end of reset
  always @(negedge clk) begin
    if (!rst_n) begin
      if (control_outputs() !== 8'h00)
        fail($sformatf("control outputs %b during reset, all low expected", control_outputs()));
    end else if (released) begin
      if ($isunknown(control_outputs()))
        fail($sformatf("control outputs %b hold an unknown bit", control_outputs()));
      if (cycle < HOST_OPEN_CYCLE && (dmd_host_awready || dmd_host_wready || dmd_host_arready))
        fail("host port ready before the end of the initialization sweep");
      if (cycle < STREAM_OPEN_CYCLE && dmd_chz_tready)
        fail("sample input ready before the end of the initialization sweep");
      if (dmd_dec_tvalid) fail("output beat without any input sample");
      if (dmd_host_bvalid) fail("write response without any write");
      if (dmd_host_irq) fail("interrupt without any enabled event");
      if (dmd_chz_tready) stream_opened = 1;
      cycle++;
    end
  end

  // Stop a run whose host reads never complete
  initial begin
    repeat (RESET_CYCLES + WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog: no end within %0d cycles of reset", WATCHDOG_CYCLES));
    $display("TEST FAILED (%0d errors)", error_count);
    $finish;
  end

  // Read a register and compare it with its reset value
  task automatic expect_register(input logic [13:0] address, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] response;
    u_host.read(address, data, response);
    $display("gate: read %04x gives %08x, response %0d", address, data, response);
    if (response !== tb_axil_host_pkg::RESP_OKAY)
      fail($sformatf("read of %04x answered %b", address, response));
    if (data !== expected)
      fail($sformatf("read of %04x gave %08x, %08x expected", address, data, expected));
  endtask

  initial begin
    // Drive the stream inputs known from the start, the design starts from x
    rst_n = 1'b0;
    chz_dmd_tdata = '0;
    chz_dmd_tdest = '0;
    chz_dmd_tvalid = 1'b0;
    dec_dmd_tready = 1'b1;
    $display("gate: reset asserted for %0d cycles", RESET_CYCLES);

    // Release the reset between edges
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (SYNCHRONIZER_EDGES) @(posedge clk);
    released = 1;
    $display("gate: internal reset ends, checking the control outputs every cycle");

    // Wait for the sweep, then read back values that only the sweep writes
    wait (cycle == STREAM_OPEN_CYCLE + 8);
    $display("gate: %0d cycles after reset, sample input ready seen %0d", cycle, stream_opened);
    if (!stream_opened) fail("sample input not ready after the initialization sweep");
    expect_register(ID_ADDRESS, ID_VALUE);
    expect_register(CHANNEL_BASE + CFG_MODE_OFFSET, CFG_MODE_RESET);
    expect_register(CHANNEL_BASE + 14'(LAST_CHANNEL) * CHANNEL_STRIDE + CFG_MODE_OFFSET,
                    CFG_MODE_RESET);
    u_host.summary();

    // Keep checking up to the end
    wait (cycle == CHECK_CYCLES);
    $display("gate: %0d cycles checked after reset, %0d errors", cycle, error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", error_count);
    $finish;
  end

endmodule
