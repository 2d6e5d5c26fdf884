// Egress checker
module jd_egress_checker
  import jd_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH   = 8,
    parameter int unsigned ADDRESS_WIDTH = 7
) (
    input logic                                clk,
    input logic                                rst_n,
    input egress_entry_t                       demapper_egress_entry,
    input logic          [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata,
    input logic          [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser,
    input channel_t                            dmd_dec_tdest,
    input logic                                dmd_dec_tvalid,
    input logic                                dec_dmd_tready,
    input logic          [                1:0] egress_ingress_credit_return,
    input logic                                retire_s1,
    input logic                                beat_valid_s1,
    input logic          [  ADDRESS_WIDTH-1:0] write_pointer,
    input logic          [  ADDRESS_WIDTH-1:0] read_pointer,
    input logic          [                1:0] output_valid,
    input logic                                ram_read,
    input logic                                read_pending,
    input logic          [    COUNT_WIDTH-1:0] ram_count,
    input logic          [                1:0] output_after_pop
);

  localparam int unsigned CREDIT_WIDTH = $clog2(EGRESS_DEPTH + 1);

  // Cycles from an entry to its beat on the port with nothing ahead of it
  localparam int unsigned BEAT_LATENCY = 4;

  // Beats in entry order, twice the FIFO so that an overfull FIFO is caught
  // by its assertion before the ring wraps
  localparam int unsigned RING_DEPTH = 2 * EGRESS_DEPTH;
  localparam int unsigned RING_INDEX_WIDTH = $clog2(RING_DEPTH);

  logic entry_beat;
  logic output_pop;
  logic [CREDIT_WIDTH-1:0] credits;
  logic [CREDIT_WIDTH:0] held;
  logic [1:0] output_count;
  int unsigned cycle;
  egress_beat_t ring_beat[RING_DEPTH];
  int unsigned ring_cycle[RING_DEPTH];
  logic [RING_INDEX_WIDTH-1:0] ring_read;
  logic [RING_INDEX_WIDTH-1:0] ring_write;
  egress_beat_t port_beat;
  egress_beat_t previous_beat;
  egress_beat_t head_beat;
  int unsigned head_age;

  assign entry_beat = demapper_egress_entry.retire && demapper_egress_entry.beat_valid;
  assign output_pop = dmd_dec_tvalid && dec_dmd_tready;
  assign output_count = 2'(output_valid[0]) + 2'(output_valid[1]);
  assign port_beat = {dmd_dec_tdest, dmd_dec_tuser, dmd_dec_tdata};
  assign head_beat = ring_beat[ring_read];
  assign head_age = cycle - ring_cycle[ring_read];

  // Take a credit at each retirement and give back what the egress returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDIT_WIDTH'(EGRESS_DEPTH);
    end else begin
      credits <= credits - CREDIT_WIDTH'(demapper_egress_entry.retire)
          + CREDIT_WIDTH'(egress_ingress_credit_return);
    end
  end

  // Keep every beat that enters until it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      held <= '0;
      ring_read <= '0;
      ring_write <= '0;
    end else begin
      cycle <= cycle + 1;
      held  <= held + (CREDIT_WIDTH + 1)'(entry_beat) - (CREDIT_WIDTH + 1)'(output_pop && held != '0);
      if (entry_beat) begin
        ring_write <= ring_write + 1'b1;
      end
      if (output_pop && held != '0) begin
        ring_read <= ring_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_beat) begin
      ring_beat[ring_write]  <= demapper_egress_entry.beat;
      ring_cycle[ring_write] <= cycle;
    end
  end

  // Output handshake
  always_ff @(posedge clk) begin
    previous_beat <= port_beat;
  end

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_dec_tvalid && !dec_dmd_tready |=> dmd_dec_tvalid && port_beat === previous_beat);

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

  // Nothing lost, duplicated or reordered
  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) output_pop |-> held != '0)
  else $error("egress sent a beat that never entered");

  beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_pop && held != '0 |-> port_beat == head_beat)
  else
    $error(
        "egress sent channel %0d data %h, oldest beat entered is channel %0d data %h",
        dmd_dec_tdest,
        dmd_dec_tdata,
        head_beat.tdest,
        head_beat.tdata
    );

  held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= EGRESS_DEPTH)
  else $error("egress holds %0d beats", held);

  // Credits
  retire_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      demapper_egress_entry.retire |-> credits != '0)
  else $error("pass retired at the egress with no credit outstanding");

  credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits) + 32'(held) + 32'(egress_ingress_credit_return)
      + 32'(retire_s1 && !beat_valid_s1) == EGRESS_DEPTH && 32'(credits) <= EGRESS_DEPTH)
  else $error("egress credits %0d and beats held %0d do not add up", credits, held);

  // Output latency, earliest and latest
  beat_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmd_dec_tvalid |-> held != '0 && head_age >= BEAT_LATENCY)
  else $error("beat on the port %0d cycles after its entry", head_age);

  beat_on_port_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      held != '0 && head_age >= BEAT_LATENCY |-> dmd_dec_tvalid)
  else $error("oldest beat entered %0d cycles ago and is not on the port", head_age);

  // Internal bookkeeping
  held_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held) == 32'(beat_valid_s1) + 32'(ram_count) + 32'(read_pending) + 32'(output_count)
      && ADDRESS_WIDTH'(write_pointer - read_pointer) == ADDRESS_WIDTH'(ram_count)
      && (!output_valid[1] || output_valid[0]) && 32'(output_count) + 32'(read_pending) <= 2);

  // Traffic seen
  output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) dmd_dec_tvalid && !dec_dmd_tready);

  fifo_nearly_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) >= EGRESS_DEPTH - 8);

endmodule

bind jd_egress jd_egress_checker #(
    .COUNT_WIDTH  (COUNT_WIDTH),
    .ADDRESS_WIDTH(ADDRESS_WIDTH)
) u_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .demapper_egress_entry       (demapper_egress_entry),
    .dmd_dec_tdata               (dmd_dec_tdata),
    .dmd_dec_tuser               (dmd_dec_tuser),
    .dmd_dec_tdest               (dmd_dec_tdest),
    .dmd_dec_tvalid              (dmd_dec_tvalid),
    .dec_dmd_tready              (dec_dmd_tready),
    .egress_ingress_credit_return(egress_ingress_credit_return),
    .retire_s1                   (retire_s1),
    .beat_valid_s1               (beat_valid_s1),
    .write_pointer               (write_pointer),
    .read_pointer                (read_pointer),
    .output_valid                (output_valid),
    .ram_read                    (ram_read),
    .read_pending                (read_pending),
    .ram_count                   (ram_count),
    .output_after_pop            (output_after_pop)
);
