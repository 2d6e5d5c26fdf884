// Decoder sink
module tb_decoder
  import tb_plant_pkg::*;
(
    input  logic clk,
    input  logic dmd_dec_tvalid,
    output logic dec_dmd_tready
);

  tb_rng rng;
  int ready_per_mille = 1000;
  longint stall_cycles = 0;

  initial begin
    rng = new(64'd977);
    dec_dmd_tready = 1'b0;
  end

  // Seed the ready pattern
  function automatic void configure(input longint unsigned seed, input int per_mille);
    rng = new(seed * 5 + 11);
    ready_per_mille = per_mille;
  endfunction

  always @(posedge clk) begin
    if (dmd_dec_tvalid && !dec_dmd_tready) stall_cycles++;
    dec_dmd_tready <= ready_per_mille >= 1000 || rng.below(1000) < ready_per_mille;
  end

endmodule
