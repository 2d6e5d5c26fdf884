// Phase detector checker
module jd_phase_detector_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk,
    input logic               rst_n,
    input rotated_pass_t      derotator_detector_pass_s0,
    input frame_flags_t       frame_detector_flags_s0,
    input phase_error_write_t detector_derotator_error_s4,
    input phase_status_t      detector_registers_status_s4,
    input logic               detector_output_phase_lock_s4,
    input phase_error_t       detector_error_s3,
    input phase_error_t       detector_lock_error_s3,
    input iq_signs_t          detector_frame_iq_s2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned REPORT_DELAY = 4;
  localparam int unsigned LOCK_ERROR_DELAY = 3;
  localparam phase_error_t SCALED_LIMIT = 10'sd256;
  localparam phase_error_t LOOP_LIMIT = phase_error_t'(LOOP_ERROR_LIMIT);
  localparam int unsigned PAIR_DELAY = 2;
  localparam iq_pair_t PAIR_LIMIT = 3'sd2;

  typedef struct packed {
    logic          symbol;
    channel_t      channel;
    symbol_count_t symbol_count;
    logic          e5;
    logic          scaled;
    logic          e3_in_use;
    logic          coast;
  } trace_t;

  logic symbol_s0;
  logic e5_s0;
  logic scaled_s0;
  logic e3_in_use_s0;
  logic blind_s0;
  logic coast_s0;
  trace_t trace_s0;
  trace_t [REPORT_DELAY:1] trace;
  logic report_matches;
  logic pair_in_range;
  phase_error_t report_error;
  phase_error_t queue_word_expected;

  assign symbol_s0 = derotator_detector_pass_s0.valid && derotator_detector_pass_s0.strobe
      && !derotator_detector_pass_s0.drain;
  assign blind_s0 = derotator_detector_pass_s0.configuration.constellation_mode == MODE_BLIND;
  assign e5_s0 = derotator_detector_pass_s0.configuration.detector == DETECTOR_E5 && !blind_s0;
  assign scaled_s0 = (derotator_detector_pass_s0.configuration.detector == DETECTOR_E2
      || derotator_detector_pass_s0.configuration.detector == DETECTOR_E4) && !blind_s0;
  assign e3_in_use_s0 = derotator_detector_pass_s0.configuration.detector != DETECTOR_E1
      && (blind_s0 || !(e5_s0 || scaled_s0));
  assign coast_s0 = frame_detector_flags_s0.frame_lock && (frame_detector_flags_s0.pilot
      || (blind_s0 && (frame_detector_flags_s0.class_window || frame_detector_flags_s0.coast)));

  // Delay the symbol passes to their outputs
  assign trace_s0 = '{
          symbol: symbol_s0,
          channel: derotator_detector_pass_s0.channel,
          symbol_count: derotator_detector_pass_s0.symbol_count,
          e5: e5_s0,
          scaled: scaled_s0,
          e3_in_use: e3_in_use_s0,
          coast: coast_s0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace <= '0;
    end else begin
      trace <= {trace[REPORT_DELAY-1:1], trace_s0};
    end
  end

  // Compare the error write with the pass it reports
  assign report_matches = detector_derotator_error_s4.channel == trace[REPORT_DELAY].channel
      && detector_derotator_error_s4.symbol_count == trace[REPORT_DELAY].symbol_count;

  // Clamp the reported word as the queue word must be
  assign report_error = detector_registers_status_s4.error;
  assign queue_word_expected = report_error > LOOP_LIMIT ? LOOP_LIMIT
      : report_error < -LOOP_LIMIT ? -LOOP_LIMIT : report_error;

  assign pair_in_range = detector_frame_iq_s2.pair_re >= -PAIR_LIMIT
      && detector_frame_iq_s2.pair_re <= PAIR_LIMIT && detector_frame_iq_s2.pair_im >= -PAIR_LIMIT
      && detector_frame_iq_s2.pair_im <= PAIR_LIMIT;

  // Write one error per symbol, four cycles later
  write_per_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_derotator_error_s4.valid == trace[REPORT_DELAY].symbol
      && (!detector_derotator_error_s4.valid || report_matches))
  else $error("phase detector error write does not match its symbol pass");

  // Report the error word with the write, and queue it clamped
  status_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_registers_status_s4.valid == detector_derotator_error_s4.valid
      && (!detector_registers_status_s4.valid
      || (detector_registers_status_s4.channel == detector_derotator_error_s4.channel
      && phase_error_t'(detector_derotator_error_s4.error) == queue_word_expected)))
  else begin
    $error("phase detector queue word %0d is not its error word %0d clamped",
           $sampled(detector_derotator_error_s4.error), $sampled(report_error));
  end

  // Keep the scaled e5 to five values
  e5_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_registers_status_s4.valid && trace[REPORT_DELAY].e5
      |-> report_error inside {-10'sd32, -10'sd16, 10'sd0, 10'sd16, 10'sd32})
  else begin
    $error("e5 error word %0d is not a multiple of 16 within 32", $sampled(report_error));
  end

  // Keep the scaled e2 and e4 within their range
  scaled_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_registers_status_s4.valid && trace[REPORT_DELAY].scaled
      |-> report_error <= SCALED_LIMIT && report_error >= -SCALED_LIMIT)
  else begin
    $error("scaled error word %0d beyond %0d", $sampled(report_error), SCALED_LIMIT);
  end

  // Feed the lock detector the word that e3 gives
  lock_takes_e3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace[LOCK_ERROR_DELAY].symbol && trace[LOCK_ERROR_DELAY].e3_in_use
      |-> detector_lock_error_s3 == detector_error_s3)
  else begin
    $error("lock error %0d differs from the e3 error %0d", $sampled(detector_lock_error_s3),
           $sampled(detector_error_s3));
  end

  // Coast on pilots, on the blind classification window and on a held payload
  coast_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_registers_status_s4.valid && trace[REPORT_DELAY].coast
      |-> report_error == '0 && detector_derotator_error_s4.error == '0)
  else $error("phase detector moves the loop on a symbol that must coast");

  // Hand one sign pair per symbol pass to the frame sync
  iq_pair_per_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_frame_iq_s2.valid == trace[PAIR_DELAY].symbol && (!detector_frame_iq_s2.valid
      || detector_frame_iq_s2.channel == trace[PAIR_DELAY].channel))
  else $error("sign pair does not match its symbol pass");

  iq_pair_range :
  assert property (@(posedge clk) disable iff (!rst_n) detector_frame_iq_s2.valid |-> pair_in_range)
  else begin
    $error("sign pair (%0d, %0d) beyond 2", $sampled(detector_frame_iq_s2.pair_re),
           $sampled(detector_frame_iq_s2.pair_im));
  end

  // Flag phase lock only on a symbol's report
  lock_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_output_phase_lock_s4 |-> detector_derotator_error_s4.valid)
  else $error("phase lock flagged without a symbol report");

endmodule

bind jd_phase_detector jd_phase_detector_checker u_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .derotator_detector_pass_s0   (derotator_detector_pass_s0),
    .frame_detector_flags_s0      (frame_detector_flags_s0),
    .detector_derotator_error_s4  (detector_derotator_error_s4),
    .detector_registers_status_s4 (detector_registers_status_s4),
    .detector_output_phase_lock_s4(detector_output_phase_lock_s4),
    .detector_error_s3            (error_s3),
    .detector_lock_error_s3       (error_e3_s3),
    .detector_frame_iq_s2         (detector_frame_iq_s2)
);
