// Timing NCO and loop update
module jd_timing_nco
  import jd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 timing_nco_active_s0,
    input  channel_t                             timing_nco_channel_s0,
    input  complex_t                             timing_nco_sample_s0,
    input  history_level_t                       timing_nco_level_s0,
    input  loop_gain_t                           timing_nco_alpha_s0,
    input  loop_gain_t                           timing_nco_beta_s0,
    output logic                                 nco_bank_read_s0,
    output channel_t                             nco_bank_read_channel_s0,
    input  timing_nco_ctx_t                      bank_nco_read_data_s1,
    output logic                                 nco_bank_write_s5,
    output channel_t                             nco_bank_write_channel_s5,
    output timing_nco_ctx_t                      nco_bank_write_data_s5,
    output logic                                 nco_queue_read_s2,
    output channel_t                             nco_queue_channel_s2,
    output symbol_count_t                        nco_queue_count_s2,
    input  timing_error_t                        queue_nco_error_s3,
    output history_t        [               3:0] nco_farrow_points_s2,
    output logic            [FRACTION_WIDTH-1:0] nco_farrow_fraction_s3,
    output logic                                 nco_event_strobe_s3,
    output logic                                 nco_event_mid_s3,
    output symbol_count_t                        nco_event_symbol_count_s3
);

  localparam int unsigned HALF_WIDTH = NCO_WIDTH - 1;
  localparam int unsigned INTEGRATOR_SHIFT = 4;
  localparam int unsigned ALPHA_BASE_SHIFT = 28;
  localparam int unsigned BETA_BASE_SHIFT = 24;
  localparam int unsigned ROUND_SHIFT = SIGNAL_FRAC_BITS - HISTORY_FRAC_BITS;
  localparam int unsigned PRODUCT_WIDTH = TIMING_ERROR_WIDTH + GAIN_MANTISSA_WIDTH;
  localparam int unsigned INCREMENT_WIDTH = PRODUCT_WIDTH + BETA_BASE_SHIFT;
  localparam int unsigned INTEGRATOR_SUM_WIDTH = INCREMENT_WIDTH + 1;
  localparam int signed INTEGRATOR_MAX = 2 ** (TIMING_INTEGRATOR_WIDTH - 1) - 1;
  localparam int signed INTEGRATOR_MIN = -(2 ** (TIMING_INTEGRATOR_WIDTH - 1));
  localparam int signed HISTORY_MAX = 2 ** (HISTORY_WIDTH - 1) - 1;
  localparam int signed HISTORY_MIN = -(2 ** (HISTORY_WIDTH - 1));

  typedef logic [NCO_WIDTH-1:0] phase_t;
  typedef logic [HALF_WIDTH-1:0] half_t;
  typedef logic signed [TIMING_INTEGRATOR_WIDTH-1:0] integrator_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [INCREMENT_WIDTH-1:0] increment_t;
  typedef logic signed [INTEGRATOR_SUM_WIDTH-1:0] integrator_sum_t;
  typedef logic signed [NCO_WIDTH+1:0] stepped_t;
  typedef logic signed [SIGNAL_WIDTH:0] rounding_t;

  logic                                 active_s0;
  history_t                             arriving_s0;

  logic                                 active_s1;
  channel_t                             channel_s1;
  history_t                             arriving_s1;
  loop_gain_t                           alpha_s1;
  loop_gain_t                           beta_s1;
  timing_nco_ctx_t                      context_s1;
  phase_t                               step_s1;
  phase_t                               advanced_s1;
  half_t                                distance_s1;
  logic                                 first_strobe_s1;

  logic                                 active_s2;
  channel_t                             channel_s2;
  history_t                             arriving_s2;
  loop_gain_t                           alpha_s2;
  loop_gain_t                           beta_s2;
  phase_t                               step_s2;
  phase_t                               advanced_s2;
  half_t                                distance_s2;
  logic                                 first_strobe_s2;
  integrator_t                          integrator_s2;
  symbol_count_t                        symbol_count_s2;
  history_t        [               2:0] history_s2;
  logic                                 first_s2;
  logic                                 second_s2;
  logic                                 strobe_s2;

  logic                                 active_s3;
  channel_t                             channel_s3;
  phase_t                               advanced_s3;
  integrator_t                          integrator_s3;
  symbol_count_t                        symbol_count_s3;
  history_t        [               2:0] history_s3;
  loop_gain_t                           alpha_s3;
  loop_gain_t                           beta_s3;
  logic                                 strobe_s3;
  logic                                 mid_s3;
  logic            [FRACTION_WIDTH-1:0] fraction_s3;
  product_t                             alpha_product_s3;
  product_t                             beta_product_s3;
  phase_t                               kick_s3;
  increment_t                           increment_s3;

  logic                                 active_s4;
  logic                                 strobe_s4;
  channel_t                             channel_s4;
  phase_t                               advanced_s4;
  integrator_t                          integrator_s4;
  symbol_count_t                        symbol_count_s4;
  history_t        [               2:0] history_s4;
  phase_t                               kick_s4;
  increment_t                           increment_s4;
  stepped_t                             stepped_s4;
  phase_t                               stepped_phase_s4;
  integrator_sum_t                      integrator_sum_s4;
  integrator_t                          integrator_next_s4;

  // Round a gained sample to the history format at its level
  function automatic history_word_t rounded(input signal_t value, input history_level_t level);
    rounding_t sum;
    sum = '0;
    for (int unsigned candidate = 0; candidate <= HISTORY_LEVEL_MAX; candidate++) begin
      if (level == history_level_t'(candidate)) begin
        sum = (rounding_t'(value) + rounding_t'(2 ** (ROUND_SHIFT + candidate - 1)))
            >>> (ROUND_SHIFT + candidate);
      end
    end
    if (sum > rounding_t'(HISTORY_MAX)) begin
      return history_word_t'(HISTORY_MAX);
    end
    if (sum < rounding_t'(HISTORY_MIN)) begin
      return history_word_t'(HISTORY_MIN);
    end
    return history_word_t'(sum);
  endfunction

  // Multiply by a three-bit mantissa with shifts and adds
  function automatic product_t mantissa_product(input logic [GAIN_MANTISSA_WIDTH-1:0] mantissa,
                                                input timing_error_t error);
    product_t term_one;
    product_t term_two;
    product_t term_four;
    term_one  = mantissa[0] ? product_t'(error) : '0;
    term_two  = mantissa[1] ? product_t'(error) <<< 1 : '0;
    term_four = mantissa[2] ? product_t'(error) <<< 2 : '0;
    return term_one + term_two + term_four;
  endfunction

  // Read the NCO context and round the arriving sample
  assign active_s0 = timing_nco_active_s0;
  assign nco_bank_read_s0 = active_s0;
  assign nco_bank_read_channel_s0 = timing_nco_channel_s0;
  assign arriving_s0 = '{
          i: rounded(timing_nco_sample_s0.i, timing_nco_level_s0),
          q: rounded(timing_nco_sample_s0.q, timing_nco_level_s0)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s1 <= 1'b0;
      active_s2 <= 1'b0;
      active_s3 <= 1'b0;
      active_s4 <= 1'b0;
    end else begin
      active_s1 <= active_s0;
      active_s2 <= active_s1;
      active_s3 <= active_s2;
      active_s4 <= active_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (active_s0) begin
      channel_s1 <= timing_nco_channel_s0;
      arriving_s1 <= arriving_s0;
      alpha_s1 <= timing_nco_alpha_s0;
      beta_s1 <= timing_nco_beta_s0;
    end
  end

  // Advance the phase and find the first boundary
  assign context_s1 = bank_nco_read_data_s1;
  assign step_s1 = phase_t'(signed'(context_s1.integrator)) <<< INTEGRATOR_SHIFT
      ^ phase_t'(2 ** HALF_WIDTH);
  assign advanced_s1 = context_s1.nco + step_s1;
  assign distance_s1 = -context_s1.nco[HALF_WIDTH-1:0];
  assign first_strobe_s1 = context_s1.nco[HALF_WIDTH] ^ (context_s1.nco[HALF_WIDTH-1:0] == '0);

  always_ff @(posedge clk) begin
    if (active_s1) begin
      channel_s2 <= channel_s1;
      arriving_s2 <= arriving_s1;
      alpha_s2 <= alpha_s1;
      beta_s2 <= beta_s1;
      step_s2 <= step_s1;
      advanced_s2 <= advanced_s1;
      distance_s2 <= distance_s1;
      first_strobe_s2 <= first_strobe_s1;
      integrator_s2 <= context_s1.integrator;
      symbol_count_s2 <= context_s1.symbol_count;
      history_s2 <= context_s1.history;
    end
  end

  // Find the instants of this sample
  assign first_s2 = {1'b0, distance_s2} < step_s2;
  assign second_s2 = {1'b1, distance_s2} < step_s2;

  assign strobe_s2 = second_s2 || (first_s2 && first_strobe_s2);
  assign nco_farrow_points_s2 = {arriving_s2, history_s2[0], history_s2[1], history_s2[2]};

  // Fetch the error of symbol n minus four on a strobe
  assign nco_queue_read_s2 = active_s2 && strobe_s2;
  assign nco_queue_channel_s2 = channel_s2;
  assign nco_queue_count_s2 = symbol_count_s2;

  always_ff @(posedge clk) begin
    if (active_s2) begin
      channel_s3 <= channel_s2;
      advanced_s3 <= advanced_s2;
      integrator_s3 <= integrator_s2;
      symbol_count_s3 <= symbol_count_s2;
      history_s3 <= {history_s2[1:0], arriving_s2};
      alpha_s3 <= alpha_s2;
      beta_s3 <= beta_s2;
      strobe_s3 <= strobe_s2;
      mid_s3 <= first_s2 && !second_s2 && !first_strobe_s2;
      fraction_s3 <= (second_s2 && !first_strobe_s2) ? '1
          : distance_s2[HALF_WIDTH-1-:FRACTION_WIDTH];
    end
  end

  // Scale the old error by both mantissas
  assign alpha_product_s3 = mantissa_product(alpha_s3.mantissa, queue_nco_error_s3);
  assign beta_product_s3 = mantissa_product(beta_s3.mantissa, queue_nco_error_s3);

  // Scale both products by their exponents
  assign kick_s3 = phase_t'(signed'({alpha_product_s3, ALPHA_BASE_SHIFT'(0)}) >>> alpha_s3.exponent);
  assign increment_s3 = signed'({beta_product_s3, BETA_BASE_SHIFT'(0)}) >>> beta_s3.exponent;

  always_ff @(posedge clk) begin
    if (active_s3) begin
      strobe_s4 <= strobe_s3;
      channel_s4 <= channel_s3;
      advanced_s4 <= advanced_s3;
      integrator_s4 <= integrator_s3;
      symbol_count_s4 <= symbol_count_s3;
      history_s4 <= history_s3;
      kick_s4 <= kick_s3;
      increment_s4 <= increment_s3;
    end
  end

  // Hold the stepped phase between two strobe boundaries
  // A negative step back across the boundary just passed would produce the same symbol twice.
  assign stepped_s4 = stepped_t'({2'b00, advanced_s4}) + stepped_t'(signed'(kick_s4));

  always_comb begin
    if (stepped_s4 < stepped_t'(1)) begin
      stepped_phase_s4 = phase_t'(1);
    end else if (stepped_s4 > stepped_t'({2'b00, {NCO_WIDTH{1'b1}}})) begin
      stepped_phase_s4 = '1;
    end else begin
      stepped_phase_s4 = phase_t'(stepped_s4);
    end
  end

  // Update the integrator
  assign integrator_sum_s4 = integrator_sum_t'(integrator_s4) + integrator_sum_t'(increment_s4);

  always_comb begin
    if (integrator_sum_s4 > integrator_sum_t'(INTEGRATOR_MAX)) begin
      integrator_next_s4 = integrator_t'(INTEGRATOR_MAX);
    end else if (integrator_sum_s4 < integrator_sum_t'(INTEGRATOR_MIN)) begin
      integrator_next_s4 = integrator_t'(INTEGRATOR_MIN);
    end else begin
      integrator_next_s4 = integrator_t'(integrator_sum_s4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_bank_write_s5 <= 1'b0;
    end else begin
      nco_bank_write_s5 <= active_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (active_s4) begin
      nco_bank_write_channel_s5 <= channel_s4;
      nco_bank_write_data_s5 <= '{
          nco: strobe_s4 ? stepped_phase_s4 : advanced_s4,
          integrator: strobe_s4 ? integrator_next_s4 : integrator_s4,
          symbol_count: strobe_s4 ? symbol_count_s4 + symbol_count_t'(1) : symbol_count_s4,
          history: history_s4
      };
    end
  end

  assign nco_farrow_fraction_s3 = fraction_s3;
  assign nco_event_strobe_s3 = active_s3 && strobe_s3;
  assign nco_event_mid_s3 = active_s3 && mid_s3;
  assign nco_event_symbol_count_s3 = symbol_count_s3;

endmodule
