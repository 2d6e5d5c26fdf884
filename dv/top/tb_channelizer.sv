// Channelizer source
module tb_channelizer
  import tb_plant_pkg::*;
#(
    parameter int NUM_CHANNELS = 64
) (
    input  logic        clk,
    output logic [31:0] chz_dmd_tdata,
    output logic [ 5:0] chz_dmd_tdest,
    output logic        chz_dmd_tvalid,
    input  logic        dmd_chz_tready
);

  tb_carrier carriers[NUM_CHANNELS];
  tb_schedule schedule;
  bit running = 0;

  // Hold every sample back while running, with the schedule stopped
  bit held = 0;
  int valid_per_mille = 1000;
  tb_rng gap_rng;

  // Counters
  longint accepted[NUM_CHANNELS];
  longint accepted_total = 0;
  longint stall_cycles = 0;
  longint idle_cycles = 0;
  longint window_cycles = 0;
  longint window_accepted = 0;
  longint window_stalls = 0;
  bit window_open = 0;
  longint longest_stall = 0;
  longint current_stall = 0;

  initial begin
    chz_dmd_tdata = '0;
    chz_dmd_tdest = '0;
    chz_dmd_tvalid = 1'b0;
    gap_rng = new(64'd5501);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      accepted[c] = 0;
    end
  end

  // Create a carrier on a channel
  function automatic tb_carrier make_carrier(input int channel, input longint unsigned seed);
    carriers[channel] = new(channel, seed);
    return carriers[channel];
  endfunction

  function automatic real accepted_rate();
    return window_cycles == 0 ? 0.0 : real'(window_accepted) / real'(window_cycles);
  endfunction

  always @(posedge clk) begin
    int channel;

    // Count the beat taken on this edge
    if (chz_dmd_tvalid && dmd_chz_tready) begin
      accepted[chz_dmd_tdest]++;
      accepted_total++;
      if (window_open) window_accepted++;
      current_stall = 0;
    end
    if (chz_dmd_tvalid && !dmd_chz_tready) begin
      stall_cycles++;
      current_stall++;
      if (window_open) window_stalls++;
      if (current_stall > longest_stall) longest_stall = current_stall;
    end
    if (window_open) window_cycles++;

    // Offer the next scheduled sample
    if (!chz_dmd_tvalid || dmd_chz_tready) begin
      channel = -1;
      if (running && !held && (valid_per_mille >= 1000 || gap_rng.below(1000) < valid_per_mille))
        channel = schedule.pick();
      if (channel >= 0 && carriers[channel] != null) begin
        chz_dmd_tdata  <= carriers[channel].next_sample();
        chz_dmd_tdest  <= 6'(channel);
        chz_dmd_tvalid <= 1'b1;
      end else begin
        chz_dmd_tvalid <= 1'b0;
        if (running) idle_cycles++;
      end
    end
  end

endmodule
