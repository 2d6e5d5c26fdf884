// Status RAM checker
module jd_regs_status_checker
  import jd_pkg::*;
#(
    parameter int unsigned AGC_STAGE       = 6,
    parameter int unsigned TIMING_STAGE    = 18,
    parameter int unsigned DEROTATOR_STAGE = 28,
    parameter int unsigned SYMBOL_STAGE    = 32,
    parameter int unsigned LOCK_STAGE      = 33,
    parameter int unsigned SNR_STAGE       = 42,
    parameter int unsigned OUTPUT_STAGE    = 44,
    parameter int unsigned RETIRE_STAGE    = 61
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_valid,
    // Only the tags of most reports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input agc_status_t       agc_regs_status,
    input timing_status_t    timing_regs_status,
    input derotator_status_t derotator_regs_status,
    input phase_status_t     phase_regs_status,
    input frame_status_t     frame_regs_status,
    input snr_status_t       snr_regs_status,
    input output_status_t    output_regs_status,
    input class_event_t      frame_regs_class_event,
    input lock_event_t       phase_regs_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              egress_regs_retire_valid,
    input channel_t          egress_regs_retire_channel,
    input logic              ingress_ctx_clear_valid,
    input logic              scurve_clear_valid,
    input logic              host_read_valid,
    input channel_t          host_read_channel,
    input logic              update_s61,
    input channel_t          channel_s61,
    input logic              update_s62,
    input channel_t          channel_s62,
    input logic              update_s63,
    input channel_t          channel_s63,
    input logic              mirror_clear_seen_s62,
    // Only the correction count of the rows is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input status_row_t       stored_s62,
    input status_row_t       row_next_s62,
    input event_bits_t       events_next_s62,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              mirror_release_s63,
    input logic              scurve_release_s63,
    input logic              status_ram_write_s63,
    input channel_t          status_ram_channel_s63
);

  localparam int unsigned FREQ_CARRIED_WIDTH = FREQ_INTEGRATOR_WIDTH;
  localparam int unsigned NOISE_CARRIED_WIDTH = $bits(noise_t);

  typedef struct packed {
    logic     valid;
    channel_t channel;
  } tag_t;

  // Tags of every report, delayed to the retirement
  tag_t [RETIRE_STAGE:AGC_STAGE+1] agc_tag;
  tag_t [RETIRE_STAGE:TIMING_STAGE+1] timing_tag;
  tag_t [RETIRE_STAGE:DEROTATOR_STAGE+1] derotator_tag;
  tag_t [RETIRE_STAGE:SYMBOL_STAGE+1] phase_tag;
  tag_t [RETIRE_STAGE:SYMBOL_STAGE+1] frame_tag;
  tag_t [RETIRE_STAGE:SYMBOL_STAGE+1] verdict_tag;
  tag_t [RETIRE_STAGE:LOCK_STAGE+1] lock_tag;
  tag_t [RETIRE_STAGE:SNR_STAGE+1] snr_tag;
  tag_t [RETIRE_STAGE:OUTPUT_STAGE+1] hold_tag;
  logic [RETIRE_STAGE:TIMING_STAGE+1] symbol_pass;
  logic update_s64;
  channel_t channel_s64;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_tag <= '0;
      timing_tag <= '0;
      derotator_tag <= '0;
      phase_tag <= '0;
      frame_tag <= '0;
      verdict_tag <= '0;
      lock_tag <= '0;
      snr_tag <= '0;
      hold_tag <= '0;
      symbol_pass <= '0;
      update_s64 <= 1'b0;
      channel_s64 <= '0;
    end else begin
      agc_tag <= {
        agc_tag[RETIRE_STAGE-1:AGC_STAGE+1], tag_t'{agc_regs_status.valid, agc_regs_status.channel}
      };
      timing_tag <= {
        timing_tag[RETIRE_STAGE-1:TIMING_STAGE+1],
        tag_t'{timing_regs_status.valid, timing_regs_status.channel}
      };
      derotator_tag <= {
        derotator_tag[RETIRE_STAGE-1:DEROTATOR_STAGE+1],
        tag_t'{derotator_regs_status.valid, derotator_regs_status.channel}
      };
      phase_tag <= {
        phase_tag[RETIRE_STAGE-1:SYMBOL_STAGE+1],
        tag_t'{phase_regs_status.valid, phase_regs_status.channel}
      };
      frame_tag <= {
        frame_tag[RETIRE_STAGE-1:SYMBOL_STAGE+1],
        tag_t'{frame_regs_status.valid, frame_regs_status.channel}
      };
      verdict_tag <= {
        verdict_tag[RETIRE_STAGE-1:SYMBOL_STAGE+1],
        tag_t'{frame_regs_class_event.valid, frame_regs_class_event.channel}
      };
      lock_tag <= {
        lock_tag[RETIRE_STAGE-1:LOCK_STAGE+1],
        tag_t'{phase_regs_lock.valid, phase_regs_lock.channel}
      };
      snr_tag <= {
        snr_tag[RETIRE_STAGE-1:SNR_STAGE+1], tag_t'{snr_regs_status.valid, snr_regs_status.channel}
      };
      hold_tag <= {
        hold_tag[RETIRE_STAGE-1:OUTPUT_STAGE+1],
        tag_t'{output_regs_status.valid, output_regs_status.channel}
      };
      symbol_pass <= {
        symbol_pass[RETIRE_STAGE-1:TIMING_STAGE+1],
        timing_regs_status.valid && timing_regs_status.strobe
      };
      update_s64 <= update_s63;
      channel_s64 <= channel_s63;
    end
  end

  // Compare every delayed report with the retiring channel
  logic aligned_agree;

  always_comb begin
    tag_t aligned[9];
    aligned = '{
        agc_tag[RETIRE_STAGE],
        timing_tag[RETIRE_STAGE],
        derotator_tag[RETIRE_STAGE],
        phase_tag[RETIRE_STAGE],
        frame_tag[RETIRE_STAGE],
        verdict_tag[RETIRE_STAGE],
        lock_tag[RETIRE_STAGE],
        snr_tag[RETIRE_STAGE],
        hold_tag[RETIRE_STAGE]
    };
    aligned_agree = 1'b1;
    foreach (aligned[k]) begin
      if (aligned[k].valid && aligned[k].channel != egress_regs_retire_channel) begin
        aligned_agree = 1'b0;
      end
    end
  end

  // Aligned reports of one cycle belong to one pass
  aligned_same_channel :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_agree)
  else $error("aligned reports name another channel than the retiring pass");

  aligned_update_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_s61 |-> channel_s61 == egress_regs_retire_channel)
  else $error("update does not take the retiring channel");

  // Reports that every pass of a kind carries
  sample_reports_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_regs_status.valid == agc_tag[TIMING_STAGE].valid)
  else $error("gain and timing reports of a pass disagree");

  derotator_report_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      derotator_regs_status.valid == symbol_pass[DEROTATOR_STAGE])
  else $error("derotator report without the timing strobe of its pass");

  symbol_reports_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_regs_status.valid == symbol_pass[SYMBOL_STAGE]
      && frame_regs_status.valid == symbol_pass[SYMBOL_STAGE])
  else $error("phase or frame report without the timing strobe of its pass");

  snr_report_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      snr_regs_status.valid == symbol_pass[SNR_STAGE])
  else $error("SNR report without the timing strobe of its pass");

  verdict_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_regs_class_event.valid |-> frame_regs_status.valid)
  else $error("classifier verdict without the frame report of its pass");

  lock_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_regs_lock.valid |-> phase_tag[LOCK_STAGE].valid)
  else $error("lock event without the phase report of its pass");

  hold_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      snr_tag[OUTPUT_STAGE].valid |-> output_regs_status.valid)
  else $error("symbol pass without a hold buffer report");

  drain_without_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_regs_status.valid && !snr_tag[OUTPUT_STAGE].valid |-> !timing_tag[OUTPUT_STAGE].valid)
  else $error("hold buffer report of a sample pass without its symbol");

  retire_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_regs_retire_valid |-> hold_tag[RETIRE_STAGE].valid)
  else $error("retired beat without the hold buffer report of its pass");

  // Bits that are not delayed
  freq_sign_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_regs_status.valid |-> phase_regs_status.freq[FREQ_STATUS_WIDTH-1:FREQ_CARRIED_WIDTH-1] == '0
      || phase_regs_status.freq[FREQ_STATUS_WIDTH-1:FREQ_CARRIED_WIDTH-1] == '1)
  else $error("phase report frequency wider than the integrator");

  noise_zero_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
      snr_regs_status.valid |-> snr_regs_status.noise[NOISE_WIDTH-1:NOISE_CARRIED_WIDTH] == '0)
  else $error("SNR report noise wider than the noise word");

  // Same-channel updates are spaced out, so a read never meets a write of its own row
  update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_s61 |-> !(update_s62 && channel_s62 == channel_s61)
      && !(update_s63 && channel_s63 == channel_s61)
      && !(update_s64 && channel_s64 == channel_s61))
  else $error("two updates of one channel within %0d cycles", MIN_SPACING);

  // Sweep alone
  sweep_without_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !update_s61 && !update_s62 && !update_s63 && !host_read_valid
      && !ingress_ctx_clear_valid && !scurve_clear_valid && !agc_regs_status.valid
      && !timing_regs_status.valid && !output_regs_status.valid)
  else $error("traffic during the initialization sweep");

  // A frame report is a slip, a correction or neither
  frame_step_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_regs_status.valid |-> !(frame_regs_status.slip && frame_regs_status.correction))
  else $error("frame report with both a slip and a correction");

  // The correction count moves only with its event, by one, and stops at its top
  corrections_follow_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_s62 |-> row_next_s62.corrections
      == ((events_next_s62[EVENT_FALSE_LOCK_CORRECTION] && stored_s62.corrections != '1)
      ? stored_s62.corrections + 1'b1 : stored_s62.corrections))
  else $error("correction count does not follow the correction event");

  update_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_s63 |-> status_ram_write_s63 && status_ram_channel_s63 == channel_s63)
  else $error("update without its RAM write");

  // Traffic seen
  update_with_mirror_clear :
  cover property (@(posedge clk) disable iff (!rst_n) update_s62 && mirror_clear_seen_s62);

  mirror_clear_kept :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      update_s62 && mirror_clear_seen_s62
  ) && update_s63 && !mirror_release_s63);

  scurve_clear_released :
  cover property (@(posedge clk) disable iff (!rst_n) update_s63 && scurve_release_s63);

  host_read_on_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_read_valid && update_s63 && host_read_channel == channel_s63);

endmodule

bind jd_regs_status jd_regs_status_checker #(
    .AGC_STAGE      (AGC_STAGE),
    .TIMING_STAGE   (TIMING_STAGE),
    .DEROTATOR_STAGE(DEROTATOR_STAGE),
    .SYMBOL_STAGE   (SYMBOL_STAGE),
    .LOCK_STAGE     (LOCK_STAGE),
    .SNR_STAGE      (SNR_STAGE),
    .OUTPUT_STAGE   (OUTPUT_STAGE),
    .RETIRE_STAGE   (RETIRE_STAGE)
) u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .init_valid                (init_valid),
    .agc_regs_status           (agc_regs_status),
    .timing_regs_status        (timing_regs_status),
    .derotator_regs_status     (derotator_regs_status),
    .phase_regs_status         (phase_regs_status),
    .frame_regs_status         (frame_regs_status),
    .snr_regs_status           (snr_regs_status),
    .output_regs_status        (output_regs_status),
    .frame_regs_class_event    (frame_regs_class_event),
    .phase_regs_lock           (phase_regs_lock),
    .egress_regs_retire_valid  (egress_regs_retire_valid),
    .egress_regs_retire_channel(egress_regs_retire_channel),
    .ingress_ctx_clear_valid   (ingress_ctx_clear.valid),
    .scurve_clear_valid        (scurve_clear_valid),
    .host_read_valid           (host_read_valid),
    .host_read_channel         (host_read_channel),
    .update_s61                (update_s61),
    .channel_s61               (channel_s61),
    .update_s62                (update_s62),
    .channel_s62               (channel_s62),
    .update_s63                (update_s63),
    .channel_s63               (channel_s63),
    .mirror_clear_seen_s62     (mirror_clear_seen_s62),
    .stored_s62                (stored_s62),
    .row_next_s62              (row_next_s62),
    .events_next_s62           (events_next_s62),
    .mirror_release_s63        (mirror_release_s63),
    .scurve_release_s63        (scurve_release_s63),
    .status_ram_write_s63      (status_ram_write_s63),
    .status_ram_channel_s63    (status_ram_channel_s63)
);
