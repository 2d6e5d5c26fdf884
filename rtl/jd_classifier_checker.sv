// Classifier checker
module jd_classifier_checker
  import jd_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input channel_t                                 channel_s10,
    input logic                                     frame_class_window_s10,
    input logic                                     frame_class_first_s10,
    input logic                                     frame_class_verdict_s10,
    input constellation_e                           frame_class_kept_s10,
    input union_classifier_t                        bank_class_data_s10,
    input logic                                     class_bank_write_s14,
    input union_classifier_t                        class_bank_data_s14,
    input class_event_t                             class_regs_event_s14,
    input logic                                     window_write_s14,
    input class_error_t      [CLASS_CANDIDATES-1:0] error_s13,
    input logic                                     window_pipe_s13
);

  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned SUM_LIMIT = CLASS_ERROR_LIMIT * CLASS_WINDOW_LENGTH;
  localparam int unsigned SQUARE_LIMIT = CLASS_ERROR_LIMIT * CLASS_ERROR_LIMIT * CLASS_WINDOW_LENGTH;

  // First square sums that fail each ceiling, written as plain bounds on Q
  localparam int unsigned QUIET_BOUND[CLASS_CANDIDATES] = '{33280, 16640, 16640, 4928};
  localparam int unsigned LEVEL_BOUND = 23296;
  localparam int unsigned LEVEL_CANDIDATE = 1;

  constellation_e kept_history[WRITE_DELAY];
  channel_t channel_history[WRITE_DELAY];
  class_sums_t [CLASS_CANDIDATES-1:0] sums_history[WRITE_DELAY];
  int unsigned confirmed_square;

  // Delay the kept constellation and the channel to the event
  always_ff @(posedge clk) begin
    kept_history[0] <= frame_class_kept_s10;
    channel_history[0] <= channel_s10;
    sums_history[0] <= bank_class_data_s10.sums;
    for (int stage = 1; stage < WRITE_DELAY; stage++) begin
      kept_history[stage] <= kept_history[stage-1];
      channel_history[stage] <= channel_history[stage-1];
      sums_history[stage] <= sums_history[stage-1];
    end
  end

  // Pass kinds are exclusive
  a_pass_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_class_window_s10 && frame_class_verdict_s10)
    && (!frame_class_first_s10 || !frame_class_verdict_s10));

  // Every window or verdict pass writes the union four cycles later
  a_union_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##WRITE_DELAY class_bank_write_s14 == $past(
      frame_class_window_s10 || frame_class_verdict_s10, WRITE_DELAY
  ));

  a_window_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##WRITE_DELAY window_write_s14 == $past(
      frame_class_window_s10, WRITE_DELAY
  ));

  // Errors and sums stay within their bounds
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_bounds
    int error_sum;
    int square_sum;
    int magnitude;

    assign error_sum  = int'(class_bank_data_s14.sums[k].error_sum);
    assign square_sum = int'(class_bank_data_s14.sums[k].square_sum);
    assign magnitude  = (error_sum < 0) ? -error_sum : error_sum;

    a_error_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_pipe_s13
      |-> int'(error_s13[k]) <= int'(CLASS_ERROR_LIMIT)
      && int'(error_s13[k]) >= -int'(CLASS_ERROR_LIMIT));

    a_sum_range :
    assert property (@(posedge clk) disable iff (!rst_n) window_write_s14 |-> !$isunknown(
        class_bank_data_s14.sums[k]
    ) && magnitude <= int'(SUM_LIMIT) && square_sum <= int'(SQUARE_LIMIT) &&
        square_sum >= magnitude);
  end

  // A verdict reports one event with consistent fields
  a_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##WRITE_DELAY class_regs_event_s14.valid == $past(
      frame_class_verdict_s10, WRITE_DELAY
  ));

  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    class_regs_event_s14.valid
    |-> class_regs_event_s14.channel == channel_history[WRITE_DELAY-1]
    && !(class_regs_event_s14.ambiguous && class_regs_event_s14.change)
    && (!class_regs_event_s14.change
        || class_regs_event_s14.constellation != kept_history[WRITE_DELAY-1])
    && (!class_regs_event_s14.ambiguous
        || class_regs_event_s14.constellation == kept_history[WRITE_DELAY-1]));

  // Recompute both ceiling tests from the sums the verdict pass read
  assign confirmed_square = int'(sums_history[WRITE_DELAY-1][class_regs_event_s14.constellation].square_sum);

  a_confirmed_ceilings :
  assert property (@(posedge clk) disable iff (!rst_n)
    class_regs_event_s14.valid && !class_regs_event_s14.ambiguous
    |-> confirmed_square < QUIET_BOUND[class_regs_event_s14.constellation]
    && int'(sums_history[WRITE_DELAY-1][LEVEL_CANDIDATE].square_sum) < int'(LEVEL_BOUND));

  a_verdict_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    class_regs_event_s14.valid
    |-> class_bank_write_s14 && !window_write_s14
    && class_bank_data_s14.verdict.unused == '0
    && class_bank_data_s14.verdict.winner == !class_regs_event_s14.ambiguous
    && class_bank_data_s14.verdict.constellation == class_regs_event_s14.constellation);

endmodule

bind jd_classifier jd_classifier_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .channel_s10            (derotator_class_pass_s10.channel),
    .frame_class_window_s10 (frame_class_window_s10),
    .frame_class_first_s10  (frame_class_first_s10),
    .frame_class_verdict_s10(frame_class_verdict_s10),
    .frame_class_kept_s10   (frame_class_kept_s10),
    .bank_class_data_s10    (bank_class_data_s10),
    .class_bank_write_s14   (class_bank_write_s14),
    .class_bank_data_s14    (class_bank_data_s14),
    .class_regs_event_s14   (class_regs_event_s14),
    .window_write_s14       (window_write_s14),
    .error_s13              (error_s13),
    .window_pipe_s13        (window_pipe[13])
);
