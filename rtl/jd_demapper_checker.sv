// Demapper checker
module jd_demapper_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          clk,
    input logic          rst_n,
    input held_pass_t    hold_demapper_pass_s29,
    input egress_entry_t demapper_egress_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WARM_CYCLES = DEMAPPER_LATENCY + 1;
  localparam logic signed [LLR_WIDTH-1:0] LLR_FORBIDDEN = -(2 ** (LLR_WIDTH - 1));

  logic [$clog2(WARM_CYCLES+1)-1:0] warm_count;
  logic warm;
  logic [LLR_COUNT-1:0] llr_used;
  logic [HARD_WIDTH-1:0] hard_used;
  logic llr_legal;

  // Count cycles since reset so that $past looks at defined values only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign warm = (warm_count == $bits(warm_count)'(WARM_CYCLES));

  // Find the LLRs and label bits of the beat's constellation
  always_comb begin
    unique case (demapper_egress_entry.beat.tuser.constellation)
      CONST_QPSK: llr_used = 6'b000011;
      CONST_8PSK: llr_used = 6'b000111;
      CONST_16QAM: llr_used = 6'b001111;
      default: llr_used = 6'b111111;
    endcase
    hard_used = llr_used;
    llr_legal = 1'b1;
    for (int unsigned slot = 0; slot < LLR_COUNT; slot++) begin
      if (demapper_egress_entry.beat.tdata.llr[slot] == LLR_FORBIDDEN
          || (!llr_used[slot] && demapper_egress_entry.beat.tdata.llr[slot] != '0)) begin
        llr_legal = 1'b0;
      end
    end
  end

  // Delay the held pass by the unit's latency
  typedef struct packed {
    logic     valid;
    logic     beat;
    channel_t channel;
  } delayed_t;

  delayed_t delayed[DEMAPPER_LATENCY+1];

  assign delayed[0] = '{
          valid: hold_demapper_pass_s29.valid,
          beat: hold_demapper_pass_s29.valid && hold_demapper_pass_s29.beat_valid,
          channel: hold_demapper_pass_s29.channel
      };

  for (genvar stage = 0; stage < DEMAPPER_LATENCY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      delayed[stage+1] <= delayed[stage];
    end
  end

  // Retire every pass after the unit's latency
  entry_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      demapper_egress_entry.retire == delayed[DEMAPPER_LATENCY].valid
      && demapper_egress_entry.beat_valid == delayed[DEMAPPER_LATENCY].beat
      && (!demapper_egress_entry.retire
      || demapper_egress_entry.beat.tdest == delayed[DEMAPPER_LATENCY].channel))
  else $error("demapper entry is not its held pass delayed by %0d", DEMAPPER_LATENCY);

  // Keep the LLRs within 31 and the unused fields zero
  beat_fields_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      demapper_egress_entry.beat_valid |-> llr_legal
      && (demapper_egress_entry.beat.tdata.hard & ~hard_used) == '0
      && demapper_egress_entry.beat.tdata.reserved == '0
      && (demapper_egress_entry.beat.tuser.frame_start || demapper_egress_entry.beat.tuser.slip == '0))
  else $error("demapper beat with an LLR of -32 or a nonzero unused field");

  // Send no data without a beat
  idle_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !demapper_egress_entry.beat_valid |-> demapper_egress_entry.beat.tdata == '0
      && demapper_egress_entry.beat.tuser == '0)
  else $error("demapper entry without a beat carries data");

endmodule

bind jd_demapper jd_demapper_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .hold_demapper_pass_s29(hold_demapper_pass_s29),
    .demapper_egress_entry (demapper_egress_entry)
);
