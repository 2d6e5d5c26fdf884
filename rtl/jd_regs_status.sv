// Status RAM and its per-pass update
module jd_regs_status
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep
    input logic     init_valid,
    input channel_t init_channel,

    // Reports of the units
    input agc_status_t       agc_regs_status,
    input timing_status_t    timing_regs_status,
    input phase_status_t     phase_regs_status,
    input frame_status_t     frame_regs_status,
    input snr_status_t       snr_regs_status,
    input output_status_t    output_regs_status,
    input class_event_t      frame_regs_class_event,
    input lock_event_t       phase_regs_lock,
    input derotator_status_t derotator_regs_status,
    input logic              egress_regs_retire_valid,
    input channel_t          egress_regs_retire_channel,
    input logic              egress_regs_retire_phase_lock,

    // Pending clears
    input channel_clear_t ingress_ctx_clear,
    input logic           scurve_clear_valid,
    input channel_t       scurve_clear_channel,

    // Host reads of copy B
    input  logic        host_read_valid,
    input  channel_t    host_read_channel,
    output status_row_t status_host_read_data,

    // Events of each update
    output logic        status_events_valid,
    output channel_t    status_events_channel,
    output event_bits_t status_events_raised
);

  // Report stages in cycles after the pass's issue
  localparam int unsigned AGC_STAGE = 6;
  localparam int unsigned TIMING_STAGE = 18;
  localparam int unsigned DEROTATOR_STAGE = 28;
  localparam int unsigned SYMBOL_STAGE = 32;
  localparam int unsigned LOCK_STAGE = 33;
  localparam int unsigned SNR_STAGE = 42;
  localparam int unsigned OUTPUT_STAGE = 44;
  localparam int unsigned RETIRE_STAGE = 61;

  // The phase detector reports its 28-bit integrator sign-extended, and the SNR unit
  // its 15-bit noise zero-extended, so only those bits are delayed.
  localparam int unsigned FREQ_CARRIED_WIDTH = FREQ_INTEGRATOR_WIDTH;
  localparam int unsigned NOISE_CARRIED_WIDTH = $bits(noise_t);

  typedef struct packed {
    iq_coeff_t coeff;
    logic      clamp;
  } derotator_report_t;

  typedef struct packed {
    logic                          loop_hold;
    phase_error_t                  error;
    logic [FREQ_CARRIED_WIDTH-1:0] freq;
  } phase_report_t;

  typedef struct packed {
    logic                      frame_lock;
    logic [ROTATION_WIDTH-1:0] rotation;
    logic                      lock_acquired;
    logic                      lock_lost;
    logic                      slip;
    logic                      correction;
  } frame_report_t;

  typedef struct packed {
    logic           change;
    logic           ambiguous;
    constellation_e constellation;
  } verdict_report_t;

  typedef struct packed {
    logic [NOISE_CARRIED_WIDTH-1:0] noise;
    llr_scale_t                     llr_scale;
  } snr_report_t;

  typedef struct packed {
    constellation_e constellation;
    logic           hold_filled;
  } hold_report_t;

  // Reports of one pass, aligned at its retirement
  typedef struct packed {
    logic              sample_pass;
    logic              symbol_pass;
    gain_t             gain;
    derotator_report_t derotator;
    phase_report_t     phase;
    frame_report_t     frame;
    logic              verdict;
    verdict_report_t   verdict_data;
    logic              phase_lock_lost;
    snr_report_t       snr;
    logic              hold;
    hold_report_t      hold_data;
    logic              retire;
    logic              retire_phase_lock;
  } pass_reports_t;

  // Report fields on arrival
  derotator_report_t                                  derotator_report_s28;
  phase_report_t                                      phase_report_s32;
  frame_report_t                                      frame_report_s32;
  verdict_report_t                                    verdict_report_s32;
  snr_report_t                                        snr_report_s42;
  hold_report_t                                       hold_report_s44;

  // Delay lines, indexed by stage
  logic              [   RETIRE_STAGE:TIMING_STAGE+1] sample_s;
  logic              [   RETIRE_STAGE:TIMING_STAGE+1] symbol_s;
  logic              [   RETIRE_STAGE:SYMBOL_STAGE+1] verdict_s;
  logic              [     RETIRE_STAGE:LOCK_STAGE+1] phase_lock_lost_s;
  logic              [   RETIRE_STAGE:OUTPUT_STAGE+1] hold_s;
  gain_t             [      RETIRE_STAGE:AGC_STAGE+1] gain_s;
  derotator_report_t [RETIRE_STAGE:DEROTATOR_STAGE+1] derotator_report_s;
  phase_report_t     [   RETIRE_STAGE:SYMBOL_STAGE+1] phase_report_s;
  frame_report_t     [   RETIRE_STAGE:SYMBOL_STAGE+1] frame_report_s;
  verdict_report_t   [   RETIRE_STAGE:SYMBOL_STAGE+1] verdict_report_s;
  snr_report_t       [      RETIRE_STAGE:SNR_STAGE+1] snr_report_s;
  hold_report_t      [   RETIRE_STAGE:OUTPUT_STAGE+1] hold_report_s;

  // Update pipeline
  logic                                               update_s61;
  channel_t                                           channel_s61;
  pass_reports_t                                      reports_s61;
  logic                                               update_s62;
  channel_t                                           channel_s62;
  pass_reports_t                                      reports_s62;
  logic                                               mirror_clear_seen_s62;
  logic                                               scurve_clear_seen_s62;
  logic                                               mirror_release_s62;
  logic                                               scurve_release_s62;
  status_row_t                                        status_a_read_data_s62;
  status_row_t                                        stored_s62;
  status_row_t                                        row_next_s62;
  event_bits_t                                        events_next_s62;
  logic                                               update_s63;
  channel_t                                           channel_s63;
  status_row_t                                        row_s63;
  event_bits_t                                        events_s63;
  logic                                               mirror_release_s63;
  logic                                               scurve_release_s63;

  // RAM writes of both copies
  logic                                               status_ram_write_s63;
  channel_t                                           status_ram_channel_s63;
  status_row_t                                        status_ram_data_s63;

  // Pending clears per channel
  logic              [                  CHANNELS-1:0] mirror_clear;
  logic              [                  CHANNELS-1:0] scurve_clear;
  logic              [                  CHANNELS-1:0] mirror_set;
  logic              [                  CHANNELS-1:0] scurve_set;

  // Host read
  status_row_t                                        status_b_read_data_r1;
  logic                                               host_mirror_clear_r1;
  logic                                               host_scurve_clear_r1;

  // The update takes validity and channel from its aligned reports and the retirement.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               unused_inputs;
  assign unused_inputs = ^{
    agc_regs_status.valid,
    agc_regs_status.channel,
    timing_regs_status.channel,
    derotator_regs_status.valid,
    derotator_regs_status.channel,
    phase_regs_status.valid,
    phase_regs_status.channel,
    phase_regs_status.freq[FREQ_STATUS_WIDTH-1:FREQ_CARRIED_WIDTH],
    frame_regs_status.valid,
    frame_regs_status.channel,
    snr_regs_status.valid,
    snr_regs_status.channel,
    snr_regs_status.noise[NOISE_WIDTH-1:NOISE_CARRIED_WIDTH],
    output_regs_status.channel,
    frame_regs_class_event.channel,
    phase_regs_lock.channel,
    phase_regs_lock.acquired
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a stored row as zero where a clear is pending
  function automatic status_row_t apply_clears(input status_row_t row, input logic mirror,
                                               input logic scurve);
    status_row_t cleared;
    cleared = row;
    if (mirror) begin
      cleared.frame_lock = 1'b0;
      cleared.phase_lock = 1'b0;
      cleared.constellation = CONST_QPSK;
      cleared.rotation = '0;
      cleared.hold_filled = 1'b0;
      cleared.winner_found = 1'b0;
      cleared.class_constellation = CONST_QPSK;
      cleared.noise = '0;
      cleared.llr_scale = '0;
      cleared.freq = '0;
      cleared.gain = '0;
      cleared.iq_coeff = '0;
    end
    if (scurve) begin
      cleared.scurve_sum   = '0;
      cleared.scurve_count = '0;
    end
    return cleared;
  endfunction

  function automatic half_count_t saturate_increment(input half_count_t count, input logic step);
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  // Apply the reports of one pass to its row. The row and the events each take the whole
  // pass and use only their own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic status_row_t apply_reports(input status_row_t row,
                                                input pass_reports_t reports);
    status_row_t updated;
    logic frame_report;
    logic verdict_report;
    updated = row;
    frame_report = reports.symbol_pass;
    verdict_report = reports.verdict;

    // Count
    if (reports.symbol_pass) begin
      updated.symbol_count = row.symbol_count + 1'b1;
    end
    updated.slips = saturate_increment(row.slips, frame_report && reports.frame.slip);
    updated.corrections =
        saturate_increment(row.corrections, frame_report && reports.frame.correction);
    updated.lock_losses =
        saturate_increment(row.lock_losses, frame_report && reports.frame.lock_lost);
    updated.class_changes =
        saturate_increment(row.class_changes, verdict_report && reports.verdict_data.change);
    updated.ambiguous_frames =
        saturate_increment(row.ambiguous_frames, verdict_report && reports.verdict_data.ambiguous);
    if (reports.symbol_pass && reports.phase.loop_hold) begin
      updated.scurve_sum   = row.scurve_sum + 32'(signed'(reports.phase.error));
      updated.scurve_count = row.scurve_count + 1'b1;
    end

    // Overwrite the mirror
    if (reports.sample_pass) begin
      updated.gain = reports.gain;
    end
    if (reports.symbol_pass) begin
      updated.freq = FREQ_STATUS_WIDTH'(signed'(reports.phase.freq));
      updated.frame_lock = reports.frame.frame_lock;
      updated.rotation = reports.frame.rotation;
      updated.noise = NOISE_WIDTH'(reports.snr.noise);
      updated.llr_scale = reports.snr.llr_scale;
      updated.iq_coeff = reports.derotator.coeff;
    end
    if (verdict_report) begin
      updated.winner_found = row.winner_found || !reports.verdict_data.ambiguous;
      updated.class_constellation = reports.verdict_data.constellation;
    end
    if (reports.hold) begin
      updated.constellation = reports.hold_data.constellation;
      updated.hold_filled   = reports.hold_data.hold_filled;
    end
    if (reports.retire) begin
      updated.phase_lock = reports.retire_phase_lock;
    end
    return updated;
  endfunction

  function automatic event_bits_t raise_events(input pass_reports_t reports);
    event_bits_t raised;
    raised = '0;
    raised[EVENT_FRAME_LOCK_ACQUIRED] = reports.symbol_pass && reports.frame.lock_acquired;
    raised[EVENT_FRAME_LOCK_LOST] = reports.symbol_pass && reports.frame.lock_lost;
    raised[EVENT_PHASE_LOCK_LOST] = reports.phase_lock_lost;
    raised[EVENT_SLIP] = reports.symbol_pass && reports.frame.slip;
    raised[EVENT_CONSTELLATION_CHANGE] = reports.verdict && reports.verdict_data.change;
    raised[EVENT_AMBIGUITY] = reports.verdict && reports.verdict_data.ambiguous;
    raised[EVENT_FALSE_LOCK_CORRECTION] = reports.symbol_pass && reports.frame.correction;
    raised[EVENT_IQ_CLAMP] = reports.symbol_pass && reports.derotator.clamp;
    return raised;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay the report flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s <= '0;
      symbol_s <= '0;
      verdict_s <= '0;
      phase_lock_lost_s <= '0;
      hold_s <= '0;
    end else begin
      sample_s <= {sample_s[RETIRE_STAGE-1:TIMING_STAGE+1], timing_regs_status.valid};
      symbol_s <= {
        symbol_s[RETIRE_STAGE-1:TIMING_STAGE+1],
        timing_regs_status.valid && timing_regs_status.strobe
      };
      verdict_s <= {verdict_s[RETIRE_STAGE-1:SYMBOL_STAGE+1], frame_regs_class_event.valid};
      phase_lock_lost_s <= {
        phase_lock_lost_s[RETIRE_STAGE-1:LOCK_STAGE+1],
        phase_regs_lock.valid && phase_regs_lock.lost
      };
      hold_s <= {hold_s[RETIRE_STAGE-1:OUTPUT_STAGE+1], output_regs_status.valid};
    end
  end

  // Select the delayed fields of each report
  assign derotator_report_s28 = '{
          coeff: derotator_regs_status.coeff,
          clamp: derotator_regs_status.clamp
      };
  assign phase_report_s32 = '{
          loop_hold: phase_regs_status.loop_hold,
          error: phase_regs_status.error,
          freq: phase_regs_status.freq[FREQ_CARRIED_WIDTH-1:0]
      };
  assign frame_report_s32 = '{
          frame_lock: frame_regs_status.frame_lock,
          rotation: frame_regs_status.rotation,
          lock_acquired: frame_regs_status.lock_acquired,
          lock_lost: frame_regs_status.lock_lost,
          slip: frame_regs_status.slip,
          correction: frame_regs_status.correction
      };
  assign verdict_report_s32 = '{
          change: frame_regs_class_event.change,
          ambiguous: frame_regs_class_event.ambiguous,
          constellation: frame_regs_class_event.constellation
      };
  assign snr_report_s42 = '{
          noise: snr_regs_status.noise[NOISE_CARRIED_WIDTH-1:0],
          llr_scale: snr_regs_status.llr_scale
      };
  assign hold_report_s44 = '{
          constellation: output_regs_status.constellation,
          hold_filled: output_regs_status.hold_filled
      };

  // Delay the report data, which is read only with its flag
  always_ff @(posedge clk) begin
    gain_s <= {gain_s[RETIRE_STAGE-1:AGC_STAGE+1], agc_regs_status.gain};
    derotator_report_s <= {
      derotator_report_s[RETIRE_STAGE-1:DEROTATOR_STAGE+1], derotator_report_s28
    };
    phase_report_s <= {phase_report_s[RETIRE_STAGE-1:SYMBOL_STAGE+1], phase_report_s32};
    frame_report_s <= {frame_report_s[RETIRE_STAGE-1:SYMBOL_STAGE+1], frame_report_s32};
    verdict_report_s <= {verdict_report_s[RETIRE_STAGE-1:SYMBOL_STAGE+1], verdict_report_s32};
    snr_report_s <= {snr_report_s[RETIRE_STAGE-1:SNR_STAGE+1], snr_report_s42};
    hold_report_s <= {hold_report_s[RETIRE_STAGE-1:OUTPUT_STAGE+1], hold_report_s44};
  end

  // Gather the pass at its retirement
  // Every retiring pass drives the egress retirement channel, with or without a beat.
  assign reports_s61 = '{
          sample_pass: sample_s[RETIRE_STAGE],
          symbol_pass: symbol_s[RETIRE_STAGE],
          gain: gain_s[RETIRE_STAGE],
          derotator: derotator_report_s[RETIRE_STAGE],
          phase: phase_report_s[RETIRE_STAGE],
          frame: frame_report_s[RETIRE_STAGE],
          verdict: verdict_s[RETIRE_STAGE],
          verdict_data: verdict_report_s[RETIRE_STAGE],
          phase_lock_lost: phase_lock_lost_s[RETIRE_STAGE],
          snr: snr_report_s[RETIRE_STAGE],
          hold: hold_s[RETIRE_STAGE],
          hold_data: hold_report_s[RETIRE_STAGE],
          retire: egress_regs_retire_valid,
          retire_phase_lock: egress_regs_retire_phase_lock
      };
  assign update_s61 = sample_s[RETIRE_STAGE] || hold_s[RETIRE_STAGE] || verdict_s[RETIRE_STAGE]
      || phase_lock_lost_s[RETIRE_STAGE] || egress_regs_retire_valid;
  assign channel_s61 = egress_regs_retire_channel;

  // Mark the pending clears that each port sets
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      mirror_set[c] = ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c);
      scurve_set[c] = scurve_clear_valid && scurve_clear_channel == channel_t'(c);
    end
  end

  // Track the update and the clears it saw at its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s62 <= 1'b0;
      update_s63 <= 1'b0;
      mirror_release_s62 <= 1'b0;
      scurve_release_s62 <= 1'b0;
      mirror_release_s63 <= 1'b0;
      scurve_release_s63 <= 1'b0;
    end else begin
      update_s62 <= update_s61;
      update_s63 <= update_s62;
      mirror_release_s62 <= update_s61 && mirror_clear[channel_s61] && !mirror_set[channel_s61];
      scurve_release_s62 <= update_s61 && scurve_clear[channel_s61] && !scurve_set[channel_s61];
      mirror_release_s63 <= mirror_release_s62 && !mirror_set[channel_s62];
      scurve_release_s63 <= scurve_release_s62 && !scurve_set[channel_s62];
    end
  end

  always_ff @(posedge clk) begin
    if (update_s61) begin
      channel_s62 <= channel_s61;
      reports_s62 <= reports_s61;
      mirror_clear_seen_s62 <= mirror_clear[channel_s61];
      scurve_clear_seen_s62 <= scurve_clear[channel_s61];
    end
  end

  // Form the row and the events
  assign stored_s62 = apply_clears(
      status_a_read_data_s62, mirror_clear_seen_s62, scurve_clear_seen_s62
  );
  assign row_next_s62 = apply_reports(stored_s62, reports_s62);
  assign events_next_s62 = raise_events(reports_s62);

  always_ff @(posedge clk) begin
    if (update_s62) begin
      channel_s63 <= channel_s62;
      row_s63 <= row_next_s62;
      events_s63 <= events_next_s62;
    end
  end

  // Set and release the pending clears, a set winning over a release in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_clear <= '0;
      scurve_clear <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (mirror_set[c]) begin
          mirror_clear[c] <= 1'b1;
        end else if (mirror_release_s63 && channel_s63 == channel_t'(c)) begin
          mirror_clear[c] <= 1'b0;
        end
        if (scurve_set[c]) begin
          scurve_clear[c] <= 1'b1;
        end else if (scurve_release_s63 && channel_s63 == channel_t'(c)) begin
          scurve_clear[c] <= 1'b0;
        end
      end
    end
  end

  // Write both copies, the sweep with zero rows
  assign status_ram_write_s63 = update_s63 || init_valid;
  assign status_ram_channel_s63 = init_valid ? init_channel : channel_s63;
  assign status_ram_data_s63 = init_valid ? '0 : row_s63;

  jd_ram_1r1w #(
      .WIDTH($bits(status_row_t)),
      .DEPTH(CHANNELS)
  ) u_status_a (
      .clk          (clk),
      .read_enable  (update_s61),
      .read_address (channel_s61),
      .read_data    (status_a_read_data_s62),
      .write_enable (status_ram_write_s63),
      .write_address(status_ram_channel_s63),
      .write_data   (status_ram_data_s63),
      .write_mask   ('1)
  );

  jd_ram_1r1w #(
      .WIDTH($bits(status_row_t)),
      .DEPTH(CHANNELS)
  ) u_status_b (
      .clk          (clk),
      .read_enable  (host_read_valid),
      .read_address (host_read_channel),
      .read_data    (status_b_read_data_r1),
      .write_enable (status_ram_write_s63),
      .write_address(status_ram_channel_s63),
      .write_data   (status_ram_data_s63),
      .write_mask   ('1)
  );

  // Keep the clears of the host read's cycle with its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_mirror_clear_r1 <= 1'b0;
      host_scurve_clear_r1 <= 1'b0;
    end else if (host_read_valid) begin
      host_mirror_clear_r1 <= mirror_clear[host_read_channel];
      host_scurve_clear_r1 <= scurve_clear[host_read_channel];
    end
  end

  assign status_host_read_data = apply_clears(
      status_b_read_data_r1, host_mirror_clear_r1, host_scurve_clear_r1
  );

  // Hand the events to the EVENT flags
  assign status_events_valid = update_s63;
  assign status_events_channel = channel_s63;
  assign status_events_raised = update_s63 ? events_s63 : '0;

endmodule
