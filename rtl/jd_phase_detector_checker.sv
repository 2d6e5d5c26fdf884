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
  localparam int unsigned WARM_CYCLES = REPORT_DELAY + 1;

  typedef struct packed {
    logic     symbol;
    channel_t channel;
  } trace_t;

  logic symbol_s0;
  logic e5_s0;
  logic scaled_s0;
  logic e3_in_use_s0;
  logic blind_s0;
  logic coast_s0;
  logic [$clog2(WARM_CYCLES+1)-1:0] warm_count;
  logic warm;
  trace_t trace_s0;
  trace_t [REPORT_DELAY:1] trace;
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

  // Count cycles since reset so that $past looks at defined values only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign warm = (warm_count == $bits(warm_count)'(WARM_CYCLES));

  // Delay the symbol passes to their outputs
  assign trace_s0 = '{symbol: symbol_s0, channel: derotator_detector_pass_s0.channel};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace <= '0;
    end else begin
      trace <= {trace[REPORT_DELAY-1:1], trace_s0};
    end
  end

  // Clamp the reported word as the queue word must be
  assign report_error = detector_registers_status_s4.error;
  assign queue_word_expected = report_error > LOOP_LIMIT ? LOOP_LIMIT
      : report_error < -LOOP_LIMIT ? -LOOP_LIMIT : report_error;

  assign pair_in_range = detector_frame_iq_s2.pair_re >= -PAIR_LIMIT
      && detector_frame_iq_s2.pair_re <= PAIR_LIMIT && detector_frame_iq_s2.pair_im >= -PAIR_LIMIT
      && detector_frame_iq_s2.pair_im <= PAIR_LIMIT;

  // Write one error per symbol, four cycles later
  write_per_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      detector_derotator_error_s4.valid == $past(
      symbol_s0, REPORT_DELAY
  ) && (!detector_derotator_error_s4.valid || (detector_derotator_error_s4.channel == $past(
      derotator_detector_pass_s0.channel, REPORT_DELAY
  ) && detector_derotator_error_s4.symbol_count == $past(
      derotator_detector_pass_s0.symbol_count, REPORT_DELAY
  ))))
  else $error("phase detector error write does not match its symbol pass");

  // Report the error word with the write, and queue it clamped
  status_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_registers_status_s4.valid == detector_derotator_error_s4.valid
      && (!detector_registers_status_s4.valid
      || (detector_registers_status_s4.channel == detector_derotator_error_s4.channel
      && phase_error_t'(detector_derotator_error_s4.error) == queue_word_expected)))
  else
    $error(
        "phase detector queue word %0d is not its error word %0d clamped",
        detector_derotator_error_s4.error,
        report_error
    );

  // Keep the scaled e5 to five values
  e5_values :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      detector_registers_status_s4.valid && $past(
      e5_s0, REPORT_DELAY
  ) |-> report_error inside {-10'sd32, -10'sd16, 10'sd0, 10'sd16, 10'sd32})
  else $error("e5 error word %0d is not a multiple of 16 within 32", report_error);

  // Keep the scaled e2 and e4 within their range
  scaled_range :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      detector_registers_status_s4.valid && $past(
      scaled_s0, REPORT_DELAY
  ) |-> report_error <= SCALED_LIMIT && report_error >= -SCALED_LIMIT)
  else $error("scaled error word %0d beyond %0d", report_error, SCALED_LIMIT);

  // Feed the lock detector the word that e3 gives
  lock_takes_e3 :
  assert property (@(posedge clk) disable iff (!rst_n || !warm) $past(
      symbol_s0 && e3_in_use_s0, LOCK_ERROR_DELAY
  ) |-> detector_lock_error_s3 == detector_error_s3)
  else
    $error(
        "lock error %0d differs from the e3 error %0d", detector_lock_error_s3, detector_error_s3
    );

  // Coast on pilots, on the blind classification window and on a held payload
  coast_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      detector_registers_status_s4.valid && $past(
      coast_s0, REPORT_DELAY
  ) |-> report_error == '0 && detector_derotator_error_s4.error == '0)
  else $error("phase detector moves the loop on a symbol that must coast");

  // Hand one sign pair per symbol pass to the frame sync
  iq_pair_per_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      detector_frame_iq_s2.valid == trace[PAIR_DELAY].symbol && (!detector_frame_iq_s2.valid
      || detector_frame_iq_s2.channel == trace[PAIR_DELAY].channel))
  else $error("sign pair does not match its symbol pass");

  iq_pair_range :
  assert property (@(posedge clk) disable iff (!rst_n) detector_frame_iq_s2.valid |-> pair_in_range)
  else
    $error(
        "sign pair (%0d, %0d) beyond 2", detector_frame_iq_s2.pair_re, detector_frame_iq_s2.pair_im
    );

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
