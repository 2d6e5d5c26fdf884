// Top-level port checker
module jd_demod_top_checker
  import jd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample stream
    input logic     [IN_TDATA_WIDTH-1:0] chz_dmd_tdata,
    input channel_t                      chz_dmd_tdest,
    input logic                          chz_dmd_tvalid,
    input logic                          dmd_chz_tready,

    // Symbol stream
    input logic     [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata,
    input logic     [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser,
    input channel_t                       dmd_dec_tdest,
    input logic                           dmd_dec_tvalid,
    input logic                           dec_dmd_tready,

    // Control
    input logic [AXIL_ADDR_WIDTH-1:0] host_dmd_awaddr,
    input logic [                2:0] host_dmd_awprot,
    input logic                       host_dmd_awvalid,
    input logic                       dmd_host_awready,
    input logic [AXIL_DATA_WIDTH-1:0] host_dmd_wdata,
    input logic [AXIL_STRB_WIDTH-1:0] host_dmd_wstrb,
    input logic                       host_dmd_wvalid,
    input logic                       dmd_host_wready,
    input logic [                1:0] dmd_host_bresp,
    input logic                       dmd_host_bvalid,
    input logic                       host_dmd_bready,
    input logic [AXIL_ADDR_WIDTH-1:0] host_dmd_araddr,
    input logic [                2:0] host_dmd_arprot,
    input logic                       host_dmd_arvalid,
    input logic                       dmd_host_arready,
    input logic [AXIL_DATA_WIDTH-1:0] dmd_host_rdata,
    input logic [                1:0] dmd_host_rresp,
    input logic                       dmd_host_rvalid,
    input logic                       host_dmd_rready,
    input logic                       dmd_host_irq
);

  // Port opening after reset, in cycles from the edge that ends the
  // synchronizer's two flops
  localparam int unsigned SYNC_EDGES = 2;
  localparam int unsigned HOST_OPEN_CYCLE = 64;
  localparam int unsigned SAMPLE_OPEN_CYCLE = 65;

  // Read response bound: RVALID in h + 3, plus up to 64 cycles of commit
  // copies and one cycle for every write performed during the wait
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned COPY_WAIT_LIMIT = 64;

  logic [7:0] edges_since_reset;
  int unsigned reset_falls;
  int unsigned reset_falls_seen;
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_handshake;
  logic address_held;
  logic data_held;
  logic read_waiting;
  int unsigned read_wait;
  int unsigned writes_during_read;

  assign aw_handshake = host_dmd_awvalid && dmd_host_awready;
  assign w_handshake  = host_dmd_wvalid && dmd_host_wready;
  assign b_handshake  = dmd_host_bvalid && host_dmd_bready;
  assign ar_handshake = host_dmd_arvalid && dmd_host_arready;
  assign r_handshake  = dmd_host_rvalid && host_dmd_rready;

  // Note the first clock edge inside each reset. A flop that starts at zero in
  // simulation sees no falling edge of its reset and clears only at that edge,
  // so the closed-port check starts one edge later. The counts start at random
  // values, which only make the first edge of the run exempt as well.
  always_ff @(negedge rst_n) reset_falls <= reset_falls + 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_falls_seen <= reset_falls;
    end
  end

  // Count edges since the release of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= '0;
    end else if (edges_since_reset != '1) begin
      edges_since_reset <= edges_since_reset + 1'b1;
    end
  end

  // Track the write held and the read in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_held <= 1'b0;
      data_held <= 1'b0;
      read_waiting <= 1'b0;
      read_wait <= 0;
      writes_during_read <= 0;
    end else begin
      if (aw_handshake) begin
        address_held <= 1'b1;
      end else if (b_handshake) begin
        address_held <= 1'b0;
      end
      if (w_handshake) begin
        data_held <= 1'b1;
      end else if (b_handshake) begin
        data_held <= 1'b0;
      end
      if (ar_handshake) begin
        read_waiting <= 1'b1;
        read_wait <= 1;
        writes_during_read <= 0;
      end else if (r_handshake) begin
        read_waiting <= 1'b0;
      end else if (read_waiting) begin
        read_wait <= read_wait + 1;
        writes_during_read <= writes_during_read + int'(b_handshake);
      end
    end
  end

  // Ports closed in reset
  closed_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_falls_seen == reset_falls |-> !dmd_chz_tready && !dmd_host_awready && !dmd_host_wready && !dmd_host_arready
      && !dmd_dec_tvalid && !dmd_host_bvalid && !dmd_host_rvalid && !dmd_host_irq)
  else $error("a port is open or a response valid while rst_n is low");

  host_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(edges_since_reset) < SYNC_EDGES + HOST_OPEN_CYCLE
      |-> !dmd_host_awready && !dmd_host_wready && !dmd_host_arready)
  else $error("a host port opened %0d edges after reset", edges_since_reset);

  sample_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(edges_since_reset) < SYNC_EDGES + SAMPLE_OPEN_CYCLE |-> !dmd_chz_tready)
  else $error("the sample port opened %0d edges after reset", edges_since_reset);

  // Symbol stream held by the block
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_dec_tvalid && !dec_dmd_tready |=> dmd_dec_tvalid && $stable(
      dmd_dec_tdata
  ) && $stable(
      dmd_dec_tuser
  ) && $stable(
      dmd_dec_tdest
  ))
  else $error("symbol beat changed or dropped before its handshake");

  // Responses held by the block
  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_bvalid && !host_dmd_bready |=> dmd_host_bvalid && $stable(
      dmd_host_bresp
  ))
  else $error("write response changed or dropped before its handshake");

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_rvalid && !host_dmd_rready |=> dmd_host_rvalid && $stable(
      dmd_host_rdata
  ) && $stable(
      dmd_host_rresp
  ))
  else $error("read response changed or dropped before its handshake");

  // One request at a time, one response per request, none before it
  write_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_handshake && address_held) && !(w_handshake && data_held))
  else $error("write address or data accepted while a write is held");

  write_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_bvalid |-> address_held && data_held)
  else $error("write response without a held address and data");

  write_response_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      address_held && data_held && !dmd_host_bvalid |=> dmd_host_bvalid)
  else $error("write held with no response in the next cycle");

  read_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) ar_handshake |-> !read_waiting)
  else $error("read address accepted while a read is in progress");

  read_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_host_rvalid |-> read_waiting && read_wait >= READ_LATENCY)
  else $error("read response %0d cycles after its address, or without one", read_wait);

  read_response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_waiting && !dmd_host_rvalid
      |-> read_wait < READ_LATENCY + COPY_WAIT_LIMIT + writes_during_read)
  else $error("read waited %0d cycles with %0d writes", read_wait, writes_during_read);

  // Testbench drivers: valid held until its handshake, payload stable
  sample_held_by_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_dmd_tvalid && !dmd_chz_tready |=> chz_dmd_tvalid && $stable(
      chz_dmd_tdata
  ) && $stable(
      chz_dmd_tdest
  ))
  else $error("channelizer changed or dropped a sample before its handshake");

  write_address_held_by_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_awvalid && !dmd_host_awready |=> host_dmd_awvalid && $stable(
      host_dmd_awaddr
  ) && $stable(
      host_dmd_awprot
  ))
  else $error("host changed or dropped a write address before its handshake");

  write_data_held_by_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_wvalid && !dmd_host_wready |=> host_dmd_wvalid && $stable(
      host_dmd_wdata
  ) && $stable(
      host_dmd_wstrb
  ))
  else $error("host changed or dropped write data before its handshake");

  read_address_held_by_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dmd_arvalid && !dmd_host_arready |=> host_dmd_arvalid && $stable(
      host_dmd_araddr
  ) && $stable(
      host_dmd_arprot
  ))
  else $error("host changed or dropped a read address before its handshake");

  // Control inputs known out of reset
  inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        chz_dmd_tvalid,
        dec_dmd_tready,
        host_dmd_awvalid,
        host_dmd_wvalid,
        host_dmd_bready,
        host_dmd_arvalid,
        host_dmd_rready
      }
  ))
  else $error("a valid or ready input is unknown");

  // Traffic seen
  sample_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) chz_dmd_tvalid && !dmd_chz_tready);

endmodule

bind jd_demod_top jd_demod_top_checker u_port_checker (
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
