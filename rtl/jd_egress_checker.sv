// Egress checker
module jd_egress_checker
  import jd_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic     [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata,
    input logic     [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser,
    input channel_t                       dmd_dec_tdest,
    input logic                           dmd_dec_tvalid,
    input logic                           dec_dmd_tready,
    input logic                           beat_valid_s1,
    input logic                           ram_read,
    input logic                           read_pending,
    input logic     [    COUNT_WIDTH-1:0] ram_count,
    input logic     [                1:0] output_after_pop
);

  // Output handshake
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_dec_tvalid && !dec_dmd_tready |=> dmd_dec_tvalid && $stable(
      dmd_dec_tdata
  ) && $stable(
      dmd_dec_tuser
  ) && $stable(
      dmd_dec_tdest
  ));

  // FIFO bounds
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) <= EGRESS_DEPTH);

  fifo_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s1 |-> 32'(ram_count) < EGRESS_DEPTH || ram_read)
  else $error("egress FIFO written while full");

  fifo_never_underflows :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != '0);

  output_room_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> output_after_pop < 2'd2);

  // Traffic seen
  output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) dmd_dec_tvalid && !dec_dmd_tready);

  fifo_nearly_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) >= EGRESS_DEPTH - 8);

endmodule

bind jd_egress jd_egress_checker #(
    .COUNT_WIDTH(COUNT_WIDTH)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .dmd_dec_tdata   (dmd_dec_tdata),
    .dmd_dec_tuser   (dmd_dec_tuser),
    .dmd_dec_tdest   (dmd_dec_tdest),
    .dmd_dec_tvalid  (dmd_dec_tvalid),
    .dec_dmd_tready  (dec_dmd_tready),
    .beat_valid_s1   (beat_valid_s1),
    .ram_read        (ram_read),
    .read_pending    (read_pending),
    .ram_count       (ram_count),
    .output_after_pop(output_after_pop)
);
