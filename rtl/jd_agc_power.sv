// Gain control power side
module jd_agc_power
  import jd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  power_measure_t                            snr_agc_power_p0,
    output logic                                      agc_bank_read_p0,
    output channel_t                                  agc_bank_read_channel_p0,
    input  agc_power_ctx_t                            bank_agc_read_data_p1,
    input  logic                                      bank_agc_read_valid_p1,
    output logic                                      agc_bank_write_p2,
    output channel_t                                  agc_bank_write_channel_p2,
    output agc_power_ctx_t                            agc_bank_write_data_p2,
    output logic                                      agc_slot_write_p5,
    output channel_t                                  agc_slot_write_channel_p5,
    output agc_step_t                                 agc_slot_write_step_p5,
    output logic           [AGC_SLOT_COUNT_WIDTH-1:0] agc_slot_write_apply_count_p5
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned POWER_FRAC_BITS = 10;
  localparam int unsigned SUM_FRAC_BITS = 7;
  localparam int unsigned ROUND_SHIFT = POWER_FRAC_BITS - SUM_FRAC_BITS;
  localparam int unsigned BLOCK_BASE_LOG2 = 4;
  localparam int unsigned MEAN_OFFSET = BLOCK_BASE_LOG2 + SUM_FRAC_BITS;
  localparam int unsigned MANTISSA_WIDTH = AGC_LOG_FRAC_BITS;
  localparam int unsigned TOP_WIDTH = $clog2(AGC_ACCUMULATOR_WIDTH);
  localparam int unsigned OCTAVE_WIDTH = TOP_WIDTH + 1;
  localparam int unsigned LOG_POWER_WIDTH = OCTAVE_WIDTH + MANTISSA_WIDTH;
  localparam int unsigned ERROR_WIDTH = LOG_POWER_WIDTH + 1;
  localparam int signed STEP_MIN = -(2 ** (AGC_STEP_WIDTH - 1));
  localparam int signed STEP_MAX = 2 ** (AGC_STEP_WIDTH - 1) - 1;

  typedef struct packed {
    channel_t      channel;
    sample_count_t sample_count;
    logic          gain_freeze;
    logic [7:0]    gain_target;
    logic [2:0]    gain_block_code;
  } measure_info_t;

  typedef logic [AGC_ACCUMULATOR_WIDTH-1:0] accumulator_t;
  typedef logic [AGC_BLOCK_COUNT_WIDTH-1:0] block_count_t;
  typedef logic [TOP_WIDTH-1:0] top_t;
  typedef logic signed [OCTAVE_WIDTH-1:0] octave_t;
  typedef logic signed [ERROR_WIDTH-1:0] error_t;

  logic           [           STAGES:0] valid_p;
  measure_info_t  [           STAGES:0] info_p;

  logic           [      POWER_WIDTH:0] rounded_power_p0;
  logic           [AGC_POWER_WIDTH-1:0] power_p0;

  logic           [AGC_POWER_WIDTH-1:0] power_p1;
  agc_power_ctx_t                       context_p1;
  accumulator_t                         sum_p1;
  block_count_t                         block_last_p1;
  logic                                 last_p1;

  accumulator_t                         sum_p2;
  logic                                 last_p2;
  block_count_t                         block_count_p2;
  top_t                                 sum_top_p2;

  accumulator_t                         sum_p3;
  logic                                 last_p3;
  top_t                                 sum_top_p3;
  // The leading one and the bits below the mantissa are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  accumulator_t                         sum_normalized_p3;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                 last_p4;
  top_t                                 sum_top_p4;
  logic           [ MANTISSA_WIDTH-1:0] sum_mantissa_p4;
  logic           [ MANTISSA_WIDTH-1:0] sum_logarithm_p4;
  octave_t                              octave_p4;

  logic                                 last_p5;
  logic signed    [LOG_POWER_WIDTH-1:0] log_power_p5;
  error_t                               level_error_p5;
  error_t                               step_wide_p5;

  // Carry the measure fields down the stages
  assign valid_p[0] = snr_agc_power_p0.valid;
  assign info_p[0] = '{
          channel: snr_agc_power_p0.channel,
          sample_count: snr_agc_power_p0.sample_count,
          gain_freeze: snr_agc_power_p0.gain_freeze,
          gain_target: snr_agc_power_p0.gain_target,
          gain_block_code: snr_agc_power_p0.gain_block_code
      };

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_p[stage] <= 1'b0;
      end else begin
        valid_p[stage] <= valid_p[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_p[stage-1]) begin
        info_p[stage] <= info_p[stage-1];
      end
    end
  end

  // Round the measured power to the accumulator's units
  assign agc_bank_read_p0 = valid_p[0];
  assign agc_bank_read_channel_p0 = snr_agc_power_p0.channel;
  assign rounded_power_p0 = ({1'b0, snr_agc_power_p0.power}
      + (POWER_WIDTH + 1)'(2 ** (ROUND_SHIFT - 1))) >> ROUND_SHIFT;
  assign power_p0 = (rounded_power_p0 > (POWER_WIDTH + 1)'(2 ** AGC_POWER_WIDTH - 1))
      ? '1 : rounded_power_p0[AGC_POWER_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (valid_p[0]) begin
      power_p1 <= power_p0;
    end
  end

  // Accumulate and detect the block end
  assign context_p1 = bank_agc_read_valid_p1 ? bank_agc_read_data_p1 : '0;
  assign sum_p1 = context_p1.accumulator + accumulator_t'(power_p1);
  assign block_last_p1 = (block_count_t'(1) << (4'(info_p[1].gain_block_code)
      + 4'(BLOCK_BASE_LOG2))) - block_count_t'(1);
  assign last_p1 = (context_p1.block_count >= block_last_p1);

  always_ff @(posedge clk) begin
    if (valid_p[1]) begin
      sum_p2 <= sum_p1;
      last_p2 <= last_p1;
      block_count_p2 <= context_p1.block_count + block_count_t'(1);
    end
  end

  // Write back the block state
  assign agc_bank_write_p2 = valid_p[2];
  assign agc_bank_write_channel_p2 = info_p[2].channel;
  assign agc_bank_write_data_p2 = last_p2 ? '0 : agc_power_ctx_t'{
          block_count: block_count_p2,
          accumulator: sum_p2
      };

  // Find the top bit of the block sum
  always_comb begin
    sum_top_p2 = '0;
    for (int unsigned index = 0; index < AGC_ACCUMULATOR_WIDTH; index++) begin
      if (sum_p2[index]) begin
        sum_top_p2 = top_t'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p[2]) begin
      sum_p3 <= sum_p2;
      last_p3 <= last_p2;
      sum_top_p3 <= sum_top_p2;
    end
  end

  // Normalize the block sum
  assign sum_normalized_p3 = sum_p3 << (top_t'(AGC_ACCUMULATOR_WIDTH - 1) - sum_top_p3);

  always_ff @(posedge clk) begin
    if (valid_p[3]) begin
      last_p4 <= last_p3;
      sum_top_p4 <= sum_top_p3;
      sum_mantissa_p4 <= sum_normalized_p3[AGC_ACCUMULATOR_WIDTH-2-:MANTISSA_WIDTH];
    end
  end

  // Take the log of the mean power
  jd_agc_log_rom u_power_log_rom (
      .mantissa (sum_mantissa_p4),
      .logarithm(sum_logarithm_p4)
  );

  assign octave_p4 = octave_t'(sum_top_p4) - octave_t'(info_p[4].gain_block_code)
      - octave_t'(MEAN_OFFSET);

  always_ff @(posedge clk) begin
    if (valid_p[4]) begin
      last_p5 <= last_p4;
      log_power_p5 <= {octave_p4, sum_logarithm_p4};
    end
  end

  // Form the step toward the target level
  assign level_error_p5 = (error_t'(signed'(info_p[5].gain_target)) <<< 2) - error_t'(log_power_p5);
  assign step_wide_p5 = (level_error_p5 + error_t'(4)) >>> 3;

  always_comb begin
    if (step_wide_p5 > error_t'(STEP_MAX)) begin
      agc_slot_write_step_p5 = agc_step_t'(STEP_MAX);
    end else if (step_wide_p5 < error_t'(STEP_MIN)) begin
      agc_slot_write_step_p5 = agc_step_t'(STEP_MIN);
    end else begin
      agc_slot_write_step_p5 = agc_step_t'(step_wide_p5);
    end
  end

  assign agc_slot_write_p5 = valid_p[5] && last_p5 && !info_p[5].gain_freeze;
  assign agc_slot_write_channel_p5 = info_p[5].channel;
  assign agc_slot_write_apply_count_p5 = info_p[5].sample_count[AGC_SLOT_COUNT_WIDTH-1:0]
      + AGC_SLOT_COUNT_WIDTH'(GAIN_LEAD_SAMPLES);

endmodule
