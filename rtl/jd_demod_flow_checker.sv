// Sample and symbol flow checker
module jd_demod_flow_checker
  import jd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Samples in
    input channel_t chz_dmd_tdest,
    input logic     chz_dmd_tvalid,
    input logic     dmd_chz_tready,
    input logic     ingress_regs_sample_accepted,
    input logic     ingress_regs_sample_discarded,

    // Passes, symbol strobes and retirements
    input issue_pass_t    ingress_agc_pass,
    input channel_clear_t ingress_ctx_clear,
    input symbol_pass_t   timing_symbol_pass,
    input egress_entry_t  demapper_egress_entry,

    // Beats out
    input channel_t dmd_dec_tdest,
    input logic     dmd_dec_tvalid,
    input logic     dec_dmd_tready
);

  localparam int unsigned CHANNEL_CODES = 1 << CHANNEL_WIDTH;

  // Symbols held per channel before the first beat (K of the output chapter)
  localparam int unsigned HOLD_SYMBOLS = 143;

  // Only the flags and channels of the passes are counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{ingress_agc_pass, timing_symbol_pass, demapper_egress_entry};
  /* verilator lint_on UNUSEDSIGNAL */

  channel_t channel_s1;
  channel_t channel_s2;
  logic counted;
  logic queue_pass;
  logic drain_pass;
  logic symbol_strobe;
  logic drain_symbol;
  logic entry_beat;
  logic beat_sent;
  channel_t pass_channel;
  channel_t strobe_channel;
  channel_t retire_channel;

  // Per-channel counts since reset
  int unsigned samples_counted[CHANNEL_CODES];
  int unsigned passes_issued[CHANNEL_CODES];
  int unsigned passes_in_flight[CHANNEL_CODES];
  int unsigned symbols_held[CHANNEL_CODES];
  int unsigned beats_expected[CHANNEL_CODES];
  int unsigned beats_entered[CHANNEL_CODES];
  int unsigned beats_sent[CHANNEL_CODES];
  logic last_retirement;

  assign counted = ingress_regs_sample_accepted && !ingress_regs_sample_discarded;
  assign pass_channel = ingress_agc_pass.channel;
  assign queue_pass = ingress_agc_pass.valid && !ingress_agc_pass.drain;
  assign drain_pass = ingress_agc_pass.valid && ingress_agc_pass.drain;
  assign strobe_channel = timing_symbol_pass.channel;
  assign symbol_strobe = timing_symbol_pass.valid && !timing_symbol_pass.drain
      && timing_symbol_pass.strobe;
  assign drain_symbol = timing_symbol_pass.valid && timing_symbol_pass.drain;
  assign retire_channel = demapper_egress_entry.beat.tdest;
  assign entry_beat = demapper_egress_entry.retire && demapper_egress_entry.beat_valid;
  assign beat_sent = dmd_dec_tvalid && dec_dmd_tready;
  assign last_retirement = demapper_egress_entry.retire
      && passes_in_flight[retire_channel] == 1
      && !(ingress_agc_pass.valid && pass_channel == retire_channel);

  // Carry the channel of each handshake to its accept flag, two cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_s1 <= '0;
      channel_s2 <= '0;
    end else begin
      if (chz_dmd_tvalid && dmd_chz_tready) begin
        channel_s1 <= chz_dmd_tdest;
      end
      channel_s2 <= channel_s1;
    end
  end

  // Count samples, passes and beats per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        samples_counted[c] <= 0;
        passes_issued[c] <= 0;
        passes_in_flight[c] <= 0;
        symbols_held[c] <= 0;
        beats_expected[c] <= 0;
        beats_entered[c] <= 0;
        beats_sent[c] <= 0;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        passes_in_flight[c] <= passes_in_flight[c]
            + int'(ingress_agc_pass.valid && pass_channel == channel_t'(c))
            - int'(demapper_egress_entry.retire && retire_channel == channel_t'(c));
      end
      if (counted) begin
        samples_counted[channel_s2] <= samples_counted[channel_s2] + 1;
      end
      if (queue_pass) begin
        passes_issued[pass_channel] <= passes_issued[pass_channel] + 1;
      end

      // Fill the hold buffer with K symbols, then one beat per symbol
      if (symbol_strobe && symbols_held[strobe_channel] == HOLD_SYMBOLS) begin
        beats_expected[strobe_channel] <= beats_expected[strobe_channel] + 1;
      end else if (symbol_strobe) begin
        symbols_held[strobe_channel] <= symbols_held[strobe_channel] + 1;
      end
      if (drain_symbol && symbols_held[strobe_channel] != 0) begin
        beats_expected[strobe_channel] <= beats_expected[strobe_channel] + 1;
        symbols_held[strobe_channel]   <= symbols_held[strobe_channel] - 1;
      end

      if (entry_beat) begin
        beats_entered[retire_channel] <= beats_entered[retire_channel] + 1;
      end
      if (beat_sent) begin
        beats_sent[dmd_dec_tdest] <= beats_sent[dmd_dec_tdest] + 1;
      end

      // Empty the hold buffer at the clear
      if (ingress_ctx_clear.valid) begin
        symbols_held[ingress_ctx_clear.channel] <= 0;
      end
    end
  end

  // Every counted sample makes exactly one pass
  pass_from_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pass |-> passes_issued[pass_channel] < samples_counted[pass_channel])
  else
    $error(
        "channel %0d pass %0d without a counted sample", pass_channel, passes_issued[pass_channel]
    );

  drain_after_every_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_pass |-> passes_issued[pass_channel] == samples_counted[pass_channel])
  else
    $error(
        "channel %0d drained after %0d passes of %0d samples",
        pass_channel,
        passes_issued[pass_channel],
        samples_counted[pass_channel]
    );

  clear_after_every_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid
      |-> passes_issued[ingress_ctx_clear.channel] == samples_counted[ingress_ctx_clear.channel]
      && passes_in_flight[ingress_ctx_clear.channel] == 0)
  else $error("channel %0d cleared with samples or passes outstanding", ingress_ctx_clear.channel);

  retire_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      demapper_egress_entry.retire |-> passes_in_flight[retire_channel] != 0)
  else $error("channel %0d retired a pass that was never issued", retire_channel);

  // Every symbol past the fill makes exactly one beat
  beat_from_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_beat |-> beats_entered[retire_channel] < beats_expected[retire_channel])
  else
    $error(
        "channel %0d beat %0d with only %0d symbols past the hold buffer fill",
        retire_channel,
        beats_entered[retire_channel] + 1,
        beats_expected[retire_channel]
    );

  beat_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent |-> beats_sent[dmd_dec_tdest] < beats_entered[dmd_dec_tdest])
  else
    $error(
        "channel %0d sent beat %0d of %0d entered",
        dmd_dec_tdest,
        beats_sent[dmd_dec_tdest] + 1,
        beats_entered[dmd_dec_tdest]
    );

  beats_complete_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_retirement
      |-> beats_entered[retire_channel] + int'(entry_beat) == beats_expected[retire_channel])
  else
    $error(
        "channel %0d idle with %0d beats for %0d symbols past the fill",
        retire_channel,
        beats_entered[retire_channel] + int'(entry_beat),
        beats_expected[retire_channel]
    );

  // Traffic seen
  channel_idle :
  cover property (@(posedge clk) disable iff (!rst_n) last_retirement && entry_beat);

  drain_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_symbol && symbols_held[strobe_channel] != 0);

endmodule

bind jd_demod_top jd_demod_flow_checker u_flow_checker (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .chz_dmd_tdest                (chz_dmd_tdest),
    .chz_dmd_tvalid               (chz_dmd_tvalid),
    .dmd_chz_tready               (dmd_chz_tready),
    .ingress_regs_sample_accepted (ingress_regs_sample_accepted),
    .ingress_regs_sample_discarded(ingress_regs_sample_discarded),
    .ingress_agc_pass             (ingress_agc_pass),
    .ingress_ctx_clear            (ingress_ctx_clear),
    .timing_symbol_pass           (timing_symbol_pass),
    .demapper_egress_entry        (demapper_egress_entry),
    .dmd_dec_tdest                (dmd_dec_tdest),
    .dmd_dec_tvalid               (dmd_dec_tvalid),
    .dec_dmd_tready               (dec_dmd_tready)
);
