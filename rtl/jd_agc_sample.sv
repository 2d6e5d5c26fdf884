// Gain control sample side
module jd_agc_sample
  import jd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  issue_pass_t                               ingress_agc_pass_s0,
    output logic                                      agc_bank_read_s0,
    output channel_t                                  agc_bank_read_channel_s0,
    input  agc_gain_ctx_t                             bank_agc_read_data_s1,
    output logic                                      agc_bank_write_s2,
    output channel_t                                  agc_bank_write_channel_s2,
    output agc_gain_ctx_t                             agc_bank_write_data_s2,
    output logic                                      agc_slot_read_s0,
    output channel_t                                  agc_slot_read_channel_s0,
    output logic           [AGC_SLOT_COUNT_WIDTH-1:0] agc_slot_read_count_s0,
    input  logic                                      slot_agc_due_s1,
    input  agc_slot_step_t                            slot_agc_step_s1,
    output gained_pass_t                              agc_timing_pass_s6,
    output agc_status_t                               agc_regs_status_s6
);

  localparam int unsigned STAGES = AGC_LATENCY;
  localparam int unsigned GAIN_SHIFT_WIDTH = 3;
  localparam int unsigned MANTISSA_WIDTH = AGC_LOG_FRAC_BITS;
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + GAIN_WIDTH;
  localparam int unsigned LOG_SUM_WIDTH = AGC_LOG_WIDTH + 2;
  localparam int unsigned OCTAVE_WIDTH = LOG_SUM_WIDTH - MANTISSA_WIDTH;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int signed LOG_GAIN_MIN = -(2 ** (AGC_LOG_WIDTH - 1));
  localparam int signed LOG_GAIN_MAX = 2 ** (AGC_LOG_WIDTH - 1) - 1;
  localparam int signed SIGNAL_MAX = 2 ** (SIGNAL_WIDTH - 1) - 1;
  localparam int signed SIGNAL_MIN = -(2 ** (SIGNAL_WIDTH - 1));

  typedef struct packed {
    logic           drain;
    channel_t       channel;
    sample_count_t  sample_count;
    logic           loop_hold;
    logic           commit_pending;
    gained_config_t configuration;
  } pass_info_t;

  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic [$clog2(GAIN_WIDTH)-1:0] bit_index_t;
  typedef logic signed [LOG_SUM_WIDTH-1:0] log_sum_t;

  logic          [            STAGES:0] valid_s;
  logic          [            STAGES:0] active_s;
  pass_info_t    [            STAGES:0] info_s;

  bit_index_t                           initial_top_s0;
  logic                                 initial_zero_s0;
  // The leading one and the bits below the mantissa are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      GAIN_WIDTH-1:0] initial_normalized_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t                              sample_s1;
  logic                                 fresh_s1;
  bit_index_t                           initial_top_s1;
  logic                                 initial_zero_s1;
  logic          [  MANTISSA_WIDTH-1:0] initial_mantissa_s1;
  logic          [  MANTISSA_WIDTH-1:0] initial_logarithm_s1;
  logic signed   [    OCTAVE_WIDTH-1:0] initial_octave_s1;
  log_sum_t                             default_log_s1;
  agc_log_gain_t                        default_log_gain_s1;
  agc_log_gain_t                        current_log_gain_s1;
  log_sum_t                             slot_increment_s1;

  sample_t                              sample_s2;
  agc_log_gain_t                        current_log_gain_s2;
  logic                                 apply_step_s2;
  log_sum_t                             increment_s2;
  log_sum_t                             stepped_log_s2;
  agc_log_gain_t                        next_log_gain_s2;

  sample_t                              sample_s3;
  agc_log_gain_t                        log_gain_s3;
  logic          [      GAIN_WIDTH-1:0] exp_mantissa_s3;
  logic          [GAIN_SHIFT_WIDTH-1:0] gain_shift_s3;
  gain_t                                gain_s3;

  sample_t                              sample_s4;
  gain_t                                gain_s4;
  logic signed   [      GAIN_WIDTH-1:0] multiplier_gain_s4;

  gain_t                                gain_s5;
  product_t                             product_i_s5;
  product_t                             product_q_s5;

  complex_t                             sample_s6;
  gain_t                                gain_s6;

  // Round and saturate a product
  function automatic signal_t scaled(input product_t product);
    product_t rounded;
    rounded = (product + product_t'(2 ** (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    if (rounded > product_t'(SIGNAL_MAX)) begin
      return signal_t'(SIGNAL_MAX);
    end
    if (rounded < product_t'(SIGNAL_MIN)) begin
      return signal_t'(SIGNAL_MIN);
    end
    return signal_t'(rounded);
  endfunction

  // Carry the pass fields down the stages
  assign valid_s[0] = ingress_agc_pass_s0.valid;
  assign active_s[0] = ingress_agc_pass_s0.valid && !ingress_agc_pass_s0.drain;
  assign info_s[0] = '{
          drain: ingress_agc_pass_s0.drain,
          channel: ingress_agc_pass_s0.channel,
          sample_count: ingress_agc_pass_s0.sample_count,
          loop_hold: ingress_agc_pass_s0.loop_hold,
          commit_pending: ingress_agc_pass_s0.commit_pending,
          configuration: gained_config(ingress_agc_pass_s0.configuration)
      };

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[stage]  <= 1'b0;
        active_s[stage] <= 1'b0;
      end else begin
        valid_s[stage]  <= valid_s[stage-1];
        active_s[stage] <= active_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s[stage-1]) begin
        info_s[stage] <= info_s[stage-1];
      end
    end
  end

  // Request the context of a sample pass
  assign agc_bank_read_s0 = active_s[0];
  assign agc_bank_read_channel_s0 = ingress_agc_pass_s0.channel;
  assign agc_slot_read_s0 = active_s[0];
  assign agc_slot_read_channel_s0 = ingress_agc_pass_s0.channel;
  assign agc_slot_read_count_s0 = ingress_agc_pass_s0.sample_count[AGC_SLOT_COUNT_WIDTH-1:0];

  // Find the top bit of the initial gain
  always_comb begin
    initial_top_s0 = '0;
    for (int unsigned index = 0; index < GAIN_WIDTH; index++) begin
      if (ingress_agc_pass_s0.configuration.gain_initial[index]) begin
        initial_top_s0 = bit_index_t'(index);
      end
    end
  end

  assign initial_zero_s0 = (ingress_agc_pass_s0.configuration.gain_initial == '0);
  assign initial_normalized_s0 = ingress_agc_pass_s0.configuration.gain_initial
      << (bit_index_t'(GAIN_WIDTH - 1) - initial_top_s0);

  always_ff @(posedge clk) begin
    if (active_s[0]) begin
      sample_s1 <= ingress_agc_pass_s0.sample;
      fresh_s1 <= ingress_agc_pass_s0.fresh;
      initial_top_s1 <= initial_top_s0;
      initial_zero_s1 <= initial_zero_s0;
      initial_mantissa_s1 <= initial_normalized_s0[GAIN_WIDTH-2-:MANTISSA_WIDTH];
    end
  end

  // Take the initial log gain on a fresh pass, else the stored one
  jd_agc_log_rom u_initial_log_rom (
      .mantissa (initial_mantissa_s1),
      .logarithm(initial_logarithm_s1)
  );

  assign initial_octave_s1 = OCTAVE_WIDTH'(initial_top_s1) - OCTAVE_WIDTH'(GAIN_FRAC_BITS);
  assign default_log_s1 = {initial_octave_s1, initial_logarithm_s1};

  always_comb begin
    if (initial_zero_s1 || default_log_s1 < log_sum_t'(LOG_GAIN_MIN)) begin
      default_log_gain_s1 = agc_log_gain_t'(LOG_GAIN_MIN);
    end else begin
      default_log_gain_s1 = agc_log_gain_t'(default_log_s1);
    end
  end

  assign current_log_gain_s1 = fresh_s1 ? default_log_gain_s1 : bank_agc_read_data_s1.log_gain;

  // Scale a coarse step from the pilots by eight
  assign slot_increment_s1 = slot_agc_step_s1.coarse
      ? log_sum_t'(slot_agc_step_s1.step) <<< GAIN_COARSE_SHIFT : log_sum_t'(slot_agc_step_s1.step);

  always_ff @(posedge clk) begin
    if (active_s[1]) begin
      sample_s2 <= sample_s1;
      current_log_gain_s2 <= current_log_gain_s1;
      apply_step_s2 <= slot_agc_due_s1 && !info_s[1].configuration.gain_freeze;
      increment_s2 <= slot_increment_s1;
    end
  end

  // Apply a due step and write back
  assign stepped_log_s2 = log_sum_t'(current_log_gain_s2) + (apply_step_s2 ? increment_s2 : '0);

  always_comb begin
    if (stepped_log_s2 > log_sum_t'(LOG_GAIN_MAX)) begin
      next_log_gain_s2 = agc_log_gain_t'(LOG_GAIN_MAX);
    end else if (stepped_log_s2 < log_sum_t'(LOG_GAIN_MIN)) begin
      next_log_gain_s2 = agc_log_gain_t'(LOG_GAIN_MIN);
    end else begin
      next_log_gain_s2 = agc_log_gain_t'(stepped_log_s2);
    end
  end

  assign agc_bank_write_s2 = active_s[2];
  assign agc_bank_write_channel_s2 = info_s[2].channel;
  assign agc_bank_write_data_s2 = '{log_gain: next_log_gain_s2};

  always_ff @(posedge clk) begin
    if (active_s[2]) begin
      sample_s3   <= sample_s2;
      log_gain_s3 <= next_log_gain_s2;
    end
  end

  // Convert the log gain to a linear gain
  jd_agc_exp_rom u_exp_rom (
      .fraction(log_gain_s3[MANTISSA_WIDTH-1:0]),
      .mantissa(exp_mantissa_s3)
  );

  assign gain_shift_s3 = GAIN_SHIFT_WIDTH'(3) - log_gain_s3[AGC_LOG_WIDTH-1:MANTISSA_WIDTH];
  assign gain_s3 = exp_mantissa_s3 >> gain_shift_s3;

  always_ff @(posedge clk) begin
    if (active_s[3]) begin
      sample_s4 <= sample_s3;
      gain_s4   <= gain_s3;
    end
  end

  // Multiply I and Q by the gain in Q4.11
  assign multiplier_gain_s4 = signed'({1'b0, gain_s4[GAIN_WIDTH-1:1]});

  always_ff @(posedge clk) begin
    if (active_s[4]) begin
      gain_s5 <= gain_s4;
      product_i_s5 <= sample_s4.i * multiplier_gain_s4;
      product_q_s5 <= sample_s4.q * multiplier_gain_s4;
    end
  end

  // Round, saturate and hand over
  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      sample_s6.i <= active_s[5] ? scaled(product_i_s5) : '0;
      sample_s6.q <= active_s[5] ? scaled(product_q_s5) : '0;
    end
    if (active_s[5]) begin
      gain_s6 <= gain_s5;
    end
  end

  assign agc_timing_pass_s6 = '{
          valid: valid_s[6],
          drain: info_s[6].drain,
          channel: info_s[6].channel,
          sample_count: info_s[6].sample_count,
          loop_hold: info_s[6].loop_hold,
          commit_pending: info_s[6].commit_pending,
          configuration: info_s[6].configuration,
          sample : sample_s6
      };

  assign agc_regs_status_s6 = '{valid: active_s[6], channel: info_s[6].channel, gain: gain_s6};

endmodule
