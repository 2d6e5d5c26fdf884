// Classifier score and verdict
module jd_classifier_score
  import jd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       class_score_verdict_s10,
    input  channel_t                                   class_score_channel_s10,
    input  constellation_e                             class_score_kept_s10,
    input  logic                                       class_score_known_s10,
    input  class_sums_t         [CLASS_CANDIDATES-1:0] class_score_sums_s10,
    output logic                                       score_class_write_s14,
    output class_verdict_word_t                        score_class_verdict_s14,
    output class_event_t                               score_class_event_s14
);

  localparam int unsigned MANTISSA_WIDTH = 6;
  localparam int unsigned TABLE_WIDTH = 8;
  localparam int unsigned TABLE_SIZE = 1 << MANTISSA_WIDTH;
  localparam int unsigned SUM_MAGNITUDE_WIDTH = CLASS_SUM_WIDTH - 1;
  localparam int unsigned EXPONENT_WIDTH = $clog2(CLASS_SQUARE_WIDTH);
  localparam int unsigned LOG_WIDTH = CLASS_LOG_WIDTH;
  localparam int unsigned SCORE_WIDTH = LOG_WIDTH + 2;
  localparam int unsigned MARGIN = 64;
  localparam int unsigned PAIRS = CLASS_CANDIDATES * (CLASS_CANDIDATES - 1) / 2;

  typedef logic [EXPONENT_WIDTH-1:0] exponent_t;
  typedef logic [MANTISSA_WIDTH-1:0] mantissa_t;
  typedef class_log_t log_t;
  typedef logic signed [SCORE_WIDTH-1:0] score_t;

  typedef struct packed {
    exponent_t exponent;
    mantissa_t mantissa;
  } float_t;

  typedef struct packed {
    channel_t       channel;
    constellation_e kept;
    logic           known;
  } verdict_info_t;

  // Fractional part of log2(1 + m/64) in units of 1/256, rounded
  localparam logic [TABLE_WIDTH-1:0] LOG_TABLE[TABLE_SIZE] = '{
      8'd0,
      8'd6,
      8'd11,
      8'd17,
      8'd22,
      8'd28,
      8'd33,
      8'd38,
      8'd44,
      8'd49,
      8'd54,
      8'd59,
      8'd63,
      8'd68,
      8'd73,
      8'd78,
      8'd82,
      8'd87,
      8'd92,
      8'd96,
      8'd100,
      8'd105,
      8'd109,
      8'd113,
      8'd118,
      8'd122,
      8'd126,
      8'd130,
      8'd134,
      8'd138,
      8'd142,
      8'd146,
      8'd150,
      8'd154,
      8'd157,
      8'd161,
      8'd165,
      8'd169,
      8'd172,
      8'd176,
      8'd179,
      8'd183,
      8'd186,
      8'd190,
      8'd193,
      8'd197,
      8'd200,
      8'd203,
      8'd207,
      8'd210,
      8'd213,
      8'd216,
      8'd220,
      8'd223,
      8'd226,
      8'd229,
      8'd232,
      8'd235,
      8'd238,
      8'd241,
      8'd244,
      8'd247,
      8'd250,
      8'd253
  };

  logic [3:1] verdict_pipe;
  verdict_info_t info_s11;
  verdict_info_t info_s12;
  verdict_info_t info_s13;

  logic [CLASS_CANDIDATES-1:0] eligible_s10;
  float_t [CLASS_CANDIDATES-1:0] sum_float_s10;
  float_t [CLASS_CANDIDATES-1:0] square_float_s10;

  logic [CLASS_CANDIDATES-1:0] eligible_s11;
  float_t [CLASS_CANDIDATES-1:0] sum_float_s11;
  float_t [CLASS_CANDIDATES-1:0] square_float_s11;
  score_t [CLASS_CANDIDATES-1:0] score_s11;
  logic [CLASS_CANDIDATES-1:0] quiet_s11;
  logic level_s11;

  logic [CLASS_CANDIDATES-1:0] eligible_s12;
  score_t [CLASS_CANDIDATES-1:0] score_s12;
  logic [PAIRS-1:0] above_s12;
  logic [CLASS_CANDIDATES-1:0] quiet_s12;
  logic level_s12;

  logic [CLASS_CANDIDATES-1:0] eligible_s13;
  logic [PAIRS-1:0] above_s13;
  logic [CLASS_CANDIDATES-1:0] wins_s13;
  logic [CLASS_CANDIDATES-1:0] quiet_s13;
  logic level_s13;
  logic winner_found_s13;
  constellation_e winner_s13;

  // Split a positive value into the leading-one index and six bits below it
  function automatic float_t to_float(input logic [CLASS_SQUARE_WIDTH-1:0] value);
    float_t result;
    result = '0;
    for (int bit_index = 0; bit_index < CLASS_SQUARE_WIDTH; bit_index++) begin
      if (value[bit_index]) begin
        result.exponent = exponent_t'(bit_index);
      end
    end

    // Shift the six bits below the leading one down, with zeros below the value
    result.mantissa = mantissa_t'({value, mantissa_t'(0)} >> result.exponent);
    return result;
  endfunction

  function automatic log_t to_log(input float_t value);
    return {value.exponent, LOG_TABLE[value.mantissa]};
  endfunction

  // Index of the pair (low, high) with low below high
  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    int unsigned index;
    index = 0;
    for (int first = 0; first < CLASS_CANDIDATES; first++) begin
      for (int second = first + 1; second < CLASS_CANDIDATES; second++) begin
        if (first < int'(low) || (first == int'(low) && second < int'(high))) begin
          index++;
        end
      end
    end
    return index;
  endfunction

  // Carry the verdict pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pipe <= '0;
    end else begin
      verdict_pipe <= {verdict_pipe[2:1], class_score_verdict_s10};
    end
  end

  always_ff @(posedge clk) begin
    if (class_score_verdict_s10) begin
      info_s11 <= '{
          channel: class_score_channel_s10,
          kept: class_score_kept_s10,
          known: class_score_known_s10
      };
    end
    if (verdict_pipe[1]) begin
      info_s12 <= info_s11;
    end
    if (verdict_pipe[2]) begin
      info_s13 <= info_s12;
    end
  end

  // Find the leading ones of the final sums
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_float
    assign eligible_s10[k] = !class_score_sums_s10[k].error_sum[CLASS_SUM_WIDTH-1]
        && (class_score_sums_s10[k].error_sum != '0);
    assign sum_float_s10[k] = to_float(
        CLASS_SQUARE_WIDTH'(class_score_sums_s10[k].error_sum[SUM_MAGNITUDE_WIDTH-1:0])
    );
    assign square_float_s10[k] = to_float(class_score_sums_s10[k].square_sum);
  end

  always_ff @(posedge clk) begin
    if (class_score_verdict_s10) begin
      eligible_s11     <= eligible_s10;
      sum_float_s11    <= sum_float_s10;
      square_float_s11 <= square_float_s10;
    end
  end

  // Score each candidate as 2 log2(E) - log2(Q) less its handicap
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_score
    assign score_s11[k] = (score_t'(to_log(
        sum_float_s11[k]
    )) <<< 1) - score_t'(to_log(
        square_float_s11[k]
    )) - score_t'(MARGIN * k);
  end

  // Test each square sum against its ceiling and the 8PSK sum against the level
  for (genvar k = 0; k < CLASS_CANDIDATES; k++) begin : g_ceiling
    assign quiet_s11[k] = to_log(square_float_s11[k]) <= CLASS_CEILINGS[k];
  end

  assign level_s11 = to_log(square_float_s11[CLASS_LEVEL_CANDIDATE]) <= CLASS_LEVEL_CEILING;

  always_ff @(posedge clk) begin
    if (verdict_pipe[1]) begin
      eligible_s12 <= eligible_s11;
      score_s12    <= score_s11;
      quiet_s12    <= quiet_s11;
      level_s12    <= level_s11;
    end
  end

  // Compare every pair of candidates
  always_comb begin
    above_s12 = '0;
    for (int low = 0; low < CLASS_CANDIDATES; low++) begin
      for (int high = low + 1; high < CLASS_CANDIDATES; high++) begin
        above_s12[pair_index(low, high)] = score_s12[high] > score_s12[low];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_pipe[2]) begin
      eligible_s13 <= eligible_s12;
      above_s13    <= above_s12;
      quiet_s13    <= quiet_s12;
      level_s13    <= level_s12;
    end
  end

  // Pick the winner, the lower order taking a tie
  always_comb begin
    wins_s13 = eligible_s13;
    for (int low = 0; low < CLASS_CANDIDATES; low++) begin
      for (int high = low + 1; high < CLASS_CANDIDATES; high++) begin
        if (eligible_s13[low] && eligible_s13[high]) begin
          if (above_s13[pair_index(low, high)]) begin
            wins_s13[low] = 1'b0;
          end else begin
            wins_s13[high] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    winner_s13 = CONST_QPSK;
    for (int k = CLASS_CANDIDATES - 1; k >= 0; k--) begin
      if (wins_s13[k]) begin
        winner_s13 = constellation_e'(k);
      end
    end
  end

  // Confirm the winner only under both ceilings
  assign winner_found_s13 = |(wins_s13 & quiet_s13) && level_s13;

  // Register the verdict and its event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_class_write_s14 <= 1'b0;
      score_class_event_s14 <= '0;
    end else begin
      score_class_write_s14       <= verdict_pipe[3];
      score_class_event_s14.valid <= verdict_pipe[3];
      if (verdict_pipe[3]) begin
        score_class_event_s14.channel <= info_s13.channel;
        score_class_event_s14.ambiguous <= !winner_found_s13;
        score_class_event_s14.change <= winner_found_s13 && info_s13.known
            && (winner_s13 != info_s13.kept);
        score_class_event_s14.constellation <= winner_found_s13 ? winner_s13 : info_s13.kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_pipe[3]) begin
      score_class_verdict_s14 <= '{
          held: !winner_found_s13 && !level_s13 && info_s13.known,
          unused: '0,
          winner: winner_found_s13,
          constellation: winner_found_s13 ? winner_s13 : info_s13.kept
      };
    end
  end

endmodule
