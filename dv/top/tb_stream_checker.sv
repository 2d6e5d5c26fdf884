// Port protocol checker
module tb_stream_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] chz_dmd_tdata,
    input logic [ 5:0] chz_dmd_tdest,
    input logic        chz_dmd_tvalid,
    input logic        dmd_chz_tready,
    input logic [47:0] dmd_dec_tdata,
    input logic [ 8:0] dmd_dec_tuser,
    input logic [ 5:0] dmd_dec_tdest,
    input logic        dmd_dec_tvalid,
    input logic        dec_dmd_tready,
    input logic [13:0] host_dmd_awaddr,
    input logic        host_dmd_awvalid,
    input logic        dmd_host_awready,
    input logic [31:0] host_dmd_wdata,
    input logic        host_dmd_wvalid,
    input logic        dmd_host_wready,
    input logic [ 1:0] dmd_host_bresp,
    input logic        dmd_host_bvalid,
    input logic        host_dmd_bready,
    input logic [13:0] host_dmd_araddr,
    input logic        host_dmd_arvalid,
    input logic        dmd_host_arready,
    input logic [31:0] dmd_host_rdata,
    input logic [ 1:0] dmd_host_rresp,
    input logic        dmd_host_rvalid,
    input logic        host_dmd_rready,
    input logic        dmd_host_irq
);

  // Input stream held until taken
  sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    chz_dmd_tvalid && !dmd_chz_tready |=> chz_dmd_tvalid && $stable(
      chz_dmd_tdata
  ) && $stable(
      chz_dmd_tdest
  ))
  else $error("input beat changed while stalled");

  // Output stream held until taken
  symbol_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_dec_tvalid && !dec_dmd_tready |=> dmd_dec_tvalid && $stable(
      dmd_dec_tdata
  ) && $stable(
      dmd_dec_tuser
  ) && $stable(
      dmd_dec_tdest
  ))
  else $error("output beat changed while stalled");

  symbol_known :
  assert property (@(posedge clk) disable iff (!rst_n) dmd_dec_tvalid |-> !$isunknown(
      {dmd_dec_tdata, dmd_dec_tuser, dmd_dec_tdest}
  ))
  else $error("output beat holds unknown bits");

  symbol_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_dec_tvalid |-> dmd_dec_tdata[47:42] == 6'd0)
  else $error("output TDATA[47:42] not zero");

  // Host responses held until taken
  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_host_bvalid && !host_dmd_bready |=> dmd_host_bvalid && $stable(
      dmd_host_bresp
  ))
  else $error("write response changed while stalled");

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_host_rvalid && !host_dmd_rready |=> dmd_host_rvalid && $stable(
      dmd_host_rdata
  ) && $stable(
      dmd_host_rresp
  ))
  else $error("read response changed while stalled");

  // Host requests held until taken
  write_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_dmd_awvalid && !dmd_host_awready |=> host_dmd_awvalid && $stable(
      host_dmd_awaddr
  ))
  else $error("write address changed while stalled");

  write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_dmd_wvalid && !dmd_host_wready |=> host_dmd_wvalid && $stable(
      host_dmd_wdata
  ))
  else $error("write data changed while stalled");

  read_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_dmd_arvalid && !dmd_host_arready |=> host_dmd_arvalid && $stable(
      host_dmd_araddr
  ))
  else $error("read address changed while stalled");

  // No transfer while in reset. The first edge is skipped, because a random start state whose
  // reset synchronizer already reads low sees no reset edge and holds until that clock edge.
  logic first_edge_seen = 1'b0;
  always @(posedge clk) first_edge_seen <= 1'b1;

  reset_quiet :
  assert property (@(posedge clk)
    !rst_n && first_edge_seen |-> !dmd_chz_tready && !dmd_host_awready && !dmd_host_wready && !dmd_host_arready
      && !dmd_dec_tvalid && !dmd_host_bvalid && !dmd_host_rvalid && !dmd_host_irq)
  else
    $error(
        "a port is ready or valid during reset: tready %b awready %b wready %b arready %b tvalid %b bvalid %b rvalid %b irq %b",
        dmd_chz_tready,
        dmd_host_awready,
        dmd_host_wready,
        dmd_host_arready,
        dmd_dec_tvalid,
        dmd_host_bvalid,
        dmd_host_rvalid,
        dmd_host_irq
    );

  // Handshake signals and responses known out of reset
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dmd_chz_tready,
        dmd_dec_tvalid,
        dmd_host_awready,
        dmd_host_wready,
        dmd_host_bvalid,
        dmd_host_arready,
        dmd_host_rvalid,
        dmd_host_irq
      }
  ))
  else $error("a handshake signal or the interrupt is unknown");

  responses_known :
  assert property (@(posedge clk) disable iff (!rst_n) (dmd_host_bvalid |-> !$isunknown(
      dmd_host_bresp
  )) and(dmd_host_rvalid |-> !$isunknown(
      {dmd_host_rdata, dmd_host_rresp}
  )))
  else $error("a host response holds unknown bits");

  // Responses only of a known kind
  write_response_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_host_bvalid |-> dmd_host_bresp == 2'b00 || dmd_host_bresp == 2'b10)
  else $error("write response is neither OKAY nor SLVERR");

  read_response_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmd_host_rvalid |-> dmd_host_rresp == 2'b00 || dmd_host_rresp == 2'b10)
  else $error("read response is neither OKAY nor SLVERR");

endmodule
