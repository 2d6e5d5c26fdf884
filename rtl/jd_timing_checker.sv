// Timing recovery checker
module jd_timing_checker
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 input_valid_s0,
    input logic                 input_drain_s0,
    input channel_t             input_channel_s0,
    input logic                 output_valid_s12,
    input logic                 output_drain_s12,
    input logic                 output_strobe_s12,
    input channel_t             output_channel_s12,
    input symbol_count_t        output_symbol_count_s12,
    input complex_t             output_symbol_s12,
    input logic           [7:0] output_target_s12,
    input logic                 status_valid_s12,
    input channel_clear_t       ingress_ctx_clear,
    input logic                 nco_bank_write_s5,
    input channel_t             nco_bank_write_channel_s5,
    input logic                 gardner_bank_write_s13,
    input logic                 queue_read_s2,
    input channel_t             queue_read_channel_s2,
    input symbol_count_t        queue_read_count_s2,
    input logic                 queue_write_s15,
    input channel_t             queue_write_channel_s15,
    input symbol_count_t        queue_write_count_s15,
    input timing_error_t        queue_write_error_s15,
    input logic                 hold_s15
);

  localparam int unsigned QUEUE_SPAN = 13;
  localparam int unsigned DEPTH = 13;

  typedef struct packed {
    logic          valid;
    logic          active;
    logic          drain;
    channel_t      channel;
    logic          queue_read;
    channel_t      queue_channel;
    symbol_count_t queue_count;
  } trace_t;

  logic                    active_s0;
  int unsigned             output_level;
  signal_t                 level_mask;
  trace_t                  now;
  trace_t        [DEPTH:1] delayed;
  logic          [DEPTH:1] filled;
  symbol_count_t           expected_count[CHANNELS];

  assign active_s0 = input_valid_s0 && !input_drain_s0;
  assign now = '{
          valid: input_valid_s0,
          active: active_s0,
          drain: input_drain_s0,
          channel: input_channel_s0,
          queue_read: queue_read_s2,
          queue_channel: queue_read_channel_s2,
          queue_count: queue_read_count_s2
      };

  // Delay the inputs, marking which stages have seen a cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      filled <= {filled[DEPTH-1:1], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    delayed <= {delayed[DEPTH-1:1], now};
  end

  // Track the symbol count of every channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        expected_count[channel] <= '0;
      end
    end else begin
      if (output_valid_s12 && output_strobe_s12) begin
        expected_count[output_channel_s12] <= output_symbol_count_s12 + symbol_count_t'(1);
      end
      if (ingress_ctx_clear.valid) begin
        expected_count[ingress_ctx_clear.channel] <= '0;
      end
    end
  end

  // Find the history level of the output pass from the target ranges
  always_comb begin
    output_level = 0;
    if (signed'(output_target_s12) >= 8'sd88) begin
      output_level = 2;
    end else if (signed'(output_target_s12) >= 8'sd24) begin
      output_level = 1;
    end
    level_mask = signal_t'((1 << output_level) - 1);
  end

  // Every pass leaves after the latency
  pass_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[TIMING_LATENCY] |-> output_valid_s12 == delayed[TIMING_LATENCY].valid)
  else $error("timing output valid does not follow the input by %0d cycles", TIMING_LATENCY);

  pass_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s12 |->
      output_channel_s12 == delayed[TIMING_LATENCY].channel
      && output_drain_s12 == delayed[TIMING_LATENCY].drain)
  else $error("timing output channel or drain differs from the input");

  // Drain passes leave no trace
  drain_without_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s12 && output_drain_s12
      |-> !output_strobe_s12 && !status_valid_s12)
  else
    $error(
        "drain pass on channel %0d leaves with a strobe or a status", $sampled(output_channel_s12)
    );

  nco_write_only_for_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[5] |-> nco_bank_write_s5 == delayed[5].active)
  else $error("NCO bank write without its sample pass");

  nco_write_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_bank_write_s5 |-> nco_bank_write_channel_s5 == delayed[5].channel)
  else $error("NCO bank write to another channel than its pass");

  gardner_write_only_for_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      gardner_bank_write_s13 |-> delayed[13].active)
  else $error("Gardner bank write without a sample pass");

  // A strobe scaled back from a coarse history keeps the input grid's low bits clear
  interpolant_on_level_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s12 && output_strobe_s12
      |-> ((output_symbol_s12.i & level_mask) == '0 || output_symbol_s12.i == signal_t'(16'sh7FFF))
      && ((output_symbol_s12.q & level_mask) == '0 || output_symbol_s12.q == signal_t'(16'sh7FFF)))
  else begin
    $error("channel %0d strobe (%0d, %0d) is off the grid of history level %0d",
           $sampled(output_channel_s12), $sampled(output_symbol_s12.i),
           $sampled(output_symbol_s12.q), $sampled(output_level));
  end

  // Symbol counts follow the strobes
  strobe_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s12 && output_strobe_s12
      |-> output_symbol_count_s12
      == expected_count[output_channel_s12])
  else begin
    $error("channel %0d strobe has symbol count %0d, expected %0d", $sampled(output_channel_s12),
           $sampled(output_symbol_count_s12), $sampled(expected_count[output_channel_s12]));
  end

  // One error per strobe, a fixed time after its read
  queue_read_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_read_s2 |-> ##(TIMING_LATENCY - 2) output_strobe_s12)
  else $error("error queue read by a pass without a strobe");

  queue_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[QUEUE_SPAN] |-> queue_write_s15 == delayed[QUEUE_SPAN].queue_read)
  else $error("error queue write does not follow its read by %0d cycles", QUEUE_SPAN);

  queue_write_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write_s15 |-> queue_write_channel_s15 == delayed[QUEUE_SPAN].queue_channel
      && queue_write_count_s15 == delayed[QUEUE_SPAN].queue_count)
  else $error("error queue write to another symbol than its read");

  // A held symbol enters the queue as zero
  queue_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write_s15 && hold_s15 |-> queue_write_error_s15 == '0)
  else $error("held symbol writes a timing error");

  // Traffic seen
  strobe_seen :
  cover property (@(posedge clk) disable iff (!rst_n) output_valid_s12 && output_strobe_s12);

  held_seen :
  cover property (@(posedge clk) disable iff (!rst_n) queue_write_s15 && hold_s15);

endmodule

bind jd_timing jd_timing_checker #(
    .CHANNELS(CHANNELS)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .input_valid_s0           (agc_timing_pass_s0.valid),
    .input_drain_s0           (agc_timing_pass_s0.drain),
    .input_channel_s0         (agc_timing_pass_s0.channel),
    .output_valid_s12         (timing_derotator_pass_s12.valid),
    .output_drain_s12         (timing_derotator_pass_s12.drain),
    .output_strobe_s12        (timing_derotator_pass_s12.strobe),
    .output_channel_s12       (timing_derotator_pass_s12.channel),
    .output_symbol_count_s12  (timing_derotator_pass_s12.symbol_count),
    .output_symbol_s12        (timing_derotator_pass_s12.symbol),
    .output_target_s12        (timing_derotator_pass_s12.configuration.gain_target),
    .status_valid_s12         (timing_regs_status_s12.valid),
    .ingress_ctx_clear        (ingress_ctx_clear),
    .nco_bank_write_s5        (nco_bank_write_s5),
    .nco_bank_write_channel_s5(nco_bank_write_channel_s5),
    .gardner_bank_write_s13   (gardner_bank_write_s13),
    .queue_read_s2            (queue_read_s2),
    .queue_read_channel_s2    (queue_read_channel_s2),
    .queue_read_count_s2      (queue_read_count_s2),
    .queue_write_s15          (queue_write_s15),
    .queue_write_channel_s15  (queue_write_channel_s15),
    .queue_write_count_s15    (queue_write_count_s15),
    .queue_write_error_s15    (queue_write_error_s15),
    .hold_s15                 (hold_s15)
);
