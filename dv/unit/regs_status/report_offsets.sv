// Report offsets measured on the top level
module jd_report_offsets
  import jd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input issue_pass_t       ingress_agc_pass,
    input agc_status_t       agc_regs_status,
    input timing_status_t    timing_regs_status,
    input derotator_status_t derotator_regs_status,
    input phase_status_t     phase_regs_status,
    input frame_status_t     frame_regs_status,
    input class_event_t      frame_regs_class_event,
    input lock_event_t       phase_regs_lock,
    input snr_status_t       snr_regs_status,
    input output_status_t    output_regs_status,
    input logic              egress_regs_retire_valid,
    input channel_t          egress_regs_retire_channel,
    input logic              dmd_dec_tvalid,
    input logic              dec_dmd_tready
);

  localparam int unsigned KINDS = 10;
  localparam int unsigned HISTORY = 32;
  localparam int unsigned SPAN = 160;
  localparam string NAMES[KINDS] = '{
      "agc_regs_status",
      "timing_regs_status",
      "phase_regs_status",
      "frame_regs_status",
      "frame_regs_class_event",
      "phase_regs_lock",
      "snr_regs_status",
      "output_regs_status",
      "egress_regs_retire",
      "derotator_regs_status"
  };

  longint unsigned cycle;
  longint unsigned issues[NUM_CHANNELS][HISTORY];
  int unsigned issue_next[NUM_CHANNELS];
  int unsigned issue_total[NUM_CHANNELS];
  longint unsigned reports[KINDS];
  longint unsigned hits[KINDS][SPAN];
  longint unsigned retired[$];
  longint unsigned beats;
  longint unsigned beat_hits[SPAN];

  // Count the issue offsets of one report
  function automatic void record(input int unsigned kind, input channel_t channel);
    int unsigned stored;
    stored = issue_total[channel] < HISTORY ? issue_total[channel] : HISTORY;
    reports[kind]++;
    for (int unsigned k = 0; k < stored; k++) begin
      longint unsigned offset;
      offset = cycle - issues[channel][k];
      if (offset < SPAN) begin
        hits[kind][offset]++;
      end
    end
  endfunction

  initial begin
    cycle = 0;
    foreach (issue_next[c]) begin
      issue_next[c]  = 0;
      issue_total[c] = 0;
    end
    beats = 0;
    foreach (beat_hits[d]) beat_hits[d] = 0;
    foreach (reports[k]) begin
      reports[k] = 0;
      foreach (hits[k][d]) hits[k][d] = 0;
    end
  end

  // Record the reports of this cycle against the earlier issues
  always @(posedge clk) begin
    if (rst_n) begin
      if (agc_regs_status.valid) record(0, agc_regs_status.channel);
      if (timing_regs_status.valid) record(1, timing_regs_status.channel);
      if (phase_regs_status.valid) record(2, phase_regs_status.channel);
      if (frame_regs_status.valid) record(3, frame_regs_status.channel);
      if (frame_regs_class_event.valid) record(4, frame_regs_class_event.channel);
      if (phase_regs_lock.valid) record(5, phase_regs_lock.channel);
      if (snr_regs_status.valid) record(6, snr_regs_status.channel);
      if (output_regs_status.valid) record(7, output_regs_status.channel);
      if (egress_regs_retire_valid) record(8, egress_regs_retire_channel);
      if (derotator_regs_status.valid) record(9, derotator_regs_status.channel);
      if (dmd_dec_tvalid && dec_dmd_tready) begin
        longint unsigned offset;
        offset = cycle - retired.pop_front();
        beats++;
        if (offset < SPAN) beat_hits[offset]++;
      end
      if (egress_regs_retire_valid) retired.push_back(cycle);
      if (ingress_agc_pass.valid) begin
        issues[ingress_agc_pass.channel][issue_next[ingress_agc_pass.channel]] = cycle;
        issue_next[ingress_agc_pass.channel] = (issue_next[ingress_agc_pass.channel] + 1) % HISTORY;
        issue_total[ingress_agc_pass.channel]++;
      end
    end
    cycle++;
  end

  // Print the offsets that every report of a kind has
  final begin
    for (int unsigned d = 0; d < SPAN; d++) begin
      if (beat_hits[d] != 0) begin
        $display("offset output handshake %0d cycles after its retirement: %0d of %0d beats", d,
                 beat_hits[d], beats);
      end
    end
    for (int unsigned k = 0; k < KINDS; k++) begin
      string found;
      found = "";
      for (int unsigned d = 0; d < SPAN; d++) begin
        if (reports[k] != 0 && hits[k][d] == reports[k]) begin
          found = {found, $sformatf(" %0d", d)};
        end
      end
      $display("offset %-24s reports %0d, offset from issue in every report:%s", NAMES[k],
               reports[k], found == "" ? " none" : found);
    end
  end

endmodule

bind jd_demod_top jd_report_offsets u_report_offsets (.*);
