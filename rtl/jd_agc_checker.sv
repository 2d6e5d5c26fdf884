// Gain control checker
module jd_agc_checker
  import jd_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   input_valid_s0,
    input logic                                   input_drain_s0,
    input channel_t                               input_channel_s0,
    input logic                                   output_valid_s6,
    input logic                                   output_drain_s6,
    input channel_t                               output_channel_s6,
    input complex_t                               output_sample_s6,
    input logic                                   status_valid_s6,
    input gain_t                                  status_gain_s6,
    input logic                                   measure_valid_p0,
    input logic                                   measure_frame_lock_p0,
    input logic           [FRAME_COUNT_WIDTH-1:0] measure_position_p0,
    input logic                                   gain_bank_read_s0,
    input logic                                   gain_bank_write_s2,
    input logic                                   slot_read_s0,
    input logic                                   power_bank_write_p5,
    input agc_power_ctx_t                         power_bank_write_data_p5,
    input logic                                   slot_write_p5,
    input agc_slot_step_t                         slot_write_step_p5
);

  localparam int unsigned DEPTH = AGC_LATENCY;
  localparam int unsigned GAIN_MIN = 256;
  localparam int unsigned GAIN_MAX = 65182;
  localparam int unsigned SPLIT_COUNT_WIDTH = AGC_BLOCK_COUNT_WIDTH - 1;
  localparam int unsigned SPLIT_SUM_WIDTH = AGC_ACCUMULATOR_WIDTH - 1;
  localparam int signed COARSE_STEP_LIMIT = 3;

  typedef logic [FRAME_COUNT_WIDTH-1:0] position_t;

  typedef struct packed {
    logic     valid;
    logic     active;
    logic     drain;
    channel_t channel;
    logic     measure;
    logic     pilot_last;
    logic     idle_last;
  } trace_t;

  logic             active_s0;
  logic             measure_locked_p0;
  logic             pilot_last_p0;
  logic             idle_last_p0;
  logic             block_cleared_p5;
  logic             vote_cleared_p5;
  trace_t           now;
  trace_t [DEPTH:1] delayed;
  logic   [DEPTH:1] filled;

  assign active_s0 = input_valid_s0 && !input_drain_s0;

  // Mark the measures at the pilot step and at the end of the vote
  assign measure_locked_p0 = measure_valid_p0 && measure_frame_lock_p0;
  assign pilot_last_p0 = measure_locked_p0 && measure_position_p0 == position_t'(GAIN_PILOT_LAST);
  assign idle_last_p0 = measure_locked_p0 && measure_position_p0 == position_t'(GAIN_IDLE_LAST);

  assign now = '{
          valid: input_valid_s0,
          active: active_s0,
          drain: input_drain_s0,
          channel: input_channel_s0,
          measure: measure_valid_p0,
          pilot_last: pilot_last_p0,
          idle_last: idle_last_p0
      };

  // Block fields of the power bank write, without the vote bits
  assign block_cleared_p5 = power_bank_write_data_p5.block_count[SPLIT_COUNT_WIDTH-1:0] == '0
      && power_bank_write_data_p5.accumulator[SPLIT_SUM_WIDTH-1:0] == '0;
  assign vote_cleared_p5 = !power_bank_write_data_p5.block_count[SPLIT_COUNT_WIDTH]
      && !power_bank_write_data_p5.accumulator[SPLIT_SUM_WIDTH];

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

  // Every pass leaves after the latency
  pass_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[AGC_LATENCY] |-> output_valid_s6 == delayed[AGC_LATENCY].valid)
  else $error("gain control output valid does not follow the input by %0d cycles", AGC_LATENCY);

  pass_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s6 |-> output_channel_s6 == delayed[AGC_LATENCY].channel
      && output_drain_s6 == delayed[AGC_LATENCY].drain)
  else $error("gain control output channel or drain differs from the input");

  // Drain passes leave no trace
  reads_only_for_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_bank_read_s0 == active_s0 && slot_read_s0 == active_s0)
  else $error("gain bank or slot read that does not match a sample pass");

  write_two_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[2] |-> gain_bank_write_s2 == delayed[2].active)
  else $error("gain bank write without its read two cycles earlier");

  drain_passes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_valid_s6 && output_drain_s6 |-> output_sample_s6 == '0 && !status_valid_s6)
  else $error("drain pass leaves with a sample or a status");

  // Gain within the range of the log gain
  gain_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid_s6 |-> status_gain_s6 >= gain_t'(GAIN_MIN) && status_gain_s6 <= gain_t'(GAIN_MAX))
  else $error("gain %0d out of range", $sampled(status_gain_s6));

  // Power side
  power_write_five_after_measure :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[5] |-> power_bank_write_p5 == delayed[5].measure)
  else $error("power bank write without its measure");

  slot_write_at_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write_p5 |-> power_bank_write_p5 && block_cleared_p5)
  else $error("gain step written outside a block end");

  coarse_step_at_pilot_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write_p5 && slot_write_step_p5.coarse |-> filled[5] && delayed[5].pilot_last
      && (slot_write_step_p5.step > agc_step_t'(COARSE_STEP_LIMIT)
      || slot_write_step_p5.step < -agc_step_t'(COARSE_STEP_LIMIT)))
  else begin
    $error("coarse gain step %0d written outside the pilot end or inside the dead band",
           $sampled(slot_write_step_p5.step));
  end

  vote_cleared_after_pilots :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled[5] && delayed[5].idle_last |-> power_bank_write_p5 && vote_cleared_p5)
  else $error("pilot vote left set after frame position %0d", GAIN_IDLE_LAST);

  // Traffic seen
  step_written :
  cover property (@(posedge clk) disable iff (!rst_n) slot_write_p5);

  pilot_step_written :
  cover property (@(posedge clk) disable iff (!rst_n) slot_write_p5 && slot_write_step_p5.coarse);

endmodule

bind jd_agc jd_agc_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .input_valid_s0          (ingress_agc_pass_s0.valid),
    .input_drain_s0          (ingress_agc_pass_s0.drain),
    .input_channel_s0        (ingress_agc_pass_s0.channel),
    .output_valid_s6         (agc_timing_pass_s6.valid),
    .output_drain_s6         (agc_timing_pass_s6.drain),
    .output_channel_s6       (agc_timing_pass_s6.channel),
    .output_sample_s6        (agc_timing_pass_s6.sample),
    .status_valid_s6         (agc_regs_status_s6.valid),
    .status_gain_s6          (agc_regs_status_s6.gain),
    .measure_valid_p0        (snr_agc_power_p0.valid),
    .measure_frame_lock_p0   (snr_agc_power_p0.frame_lock),
    .measure_position_p0     (snr_agc_power_p0.frame_position),
    .gain_bank_read_s0       (gain_bank_read_s0),
    .gain_bank_write_s2      (gain_bank_write_s2),
    .slot_read_s0            (slot_read_s0),
    .power_bank_write_p5     (power_bank_write_p5),
    .power_bank_write_data_p5(power_bank_write_data_p5),
    .slot_write_p5           (slot_write_p5),
    .slot_write_step_p5      (slot_write_step_p5)
);
