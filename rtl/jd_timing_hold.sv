// Timing hold pair
module jd_timing_hold
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic               clk,
    input  logic               rst_n,
    input  timing_hold_write_t frame_timing_hold,
    input  channel_clear_t     ingress_ctx_clear,
    input  channel_t           gardner_hold_channel_s15,
    input  logic               gardner_hold_parity_s15,
    output logic               hold_gardner_hold_s15
);

  localparam int unsigned CHANNEL_INDEX_WIDTH = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  logic [CHANNELS-1:0][TIMING_HOLD_BITS-1:0] hold_pair;

  // Write the entry of the symbol's parity, and zero both entries on a clear. A clear comes
  // only with no pass of the channel in flight, so it never meets a write of the same channel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_pair <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (ingress_ctx_clear.valid
            && ingress_ctx_clear.channel[CHANNEL_INDEX_WIDTH-1:0] == CHANNEL_INDEX_WIDTH'(channel)) begin
          hold_pair[channel] <= '0;
        end else if (frame_timing_hold.valid
            && frame_timing_hold.channel[CHANNEL_INDEX_WIDTH-1:0] == CHANNEL_INDEX_WIDTH'(channel)) begin
          hold_pair[channel][frame_timing_hold.parity] <= frame_timing_hold.hold;
        end
      end
    end
  end

  // Read the entry of the symbol two after its writer
  assign hold_gardner_hold_s15 =
      hold_pair[gardner_hold_channel_s15[CHANNEL_INDEX_WIDTH-1:0]][gardner_hold_parity_s15];

endmodule
