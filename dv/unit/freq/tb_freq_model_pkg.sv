// Frequency estimator reference
package tb_freq_model_pkg;
  import jd_pkg::*;

  localparam int SYMBOL_SHIFT = 4;
  localparam int TERM_SHIFT = 6;
  localparam int NORMAL_LEAD = 13;
  localparam int CORDIC_ITERATIONS = 16;
  localparam longint CORDIC_ANGLES[CORDIC_ITERATIONS] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };
  localparam int ANGLE_WIDTH = 20;
  localparam int ANGLE_TO_FREQ_SHIFT = 12;
  localparam longint SUM_LIMIT = (longint'(1) << 21) - 1;
  localparam longint STRIPPED_LIMIT = 2047;
  localparam int LAST_SUMMED = PILOT_LENGTH - 2;
  localparam int HANDOFF_POSITION = PILOT_LENGTH;
  localparam int MAX_SHIFT = 3;
  localparam longint WEAK_EXPONENT = 14;
  localparam longint ROOT_TWO_WEAK = 23170;
  localparam longint ALIGNED_ANGLE_LIMIT = 2048;

  typedef enum int {
    FREQ_NONE,
    FREQ_CONTINUE,
    FREQ_RESTART,
    FREQ_HANDOFF,
    FREQ_REESTIMATE
  } freq_decision_e;

  // Estimator state of one channel within a frame lock
  typedef struct {
    bit     handed_off;
    bit     armed;
    int     blocks;
    longint sum_i;
    longint sum_q;
    longint previous_i;
    longint previous_q;
    int     coherent_i;
    int     coherent_q;
    int     residual;
    bit     aligned;
    bit     quadrant;
  } freq_model_t;

  // What pass 36 decides, and the sum it read
  typedef struct {
    freq_decision_e decision;
    longint read_i;
    longint read_q;
    bit weak_read;
    bit settled;
    bit blind;
    int residual;
    bit aligned;
    bit quadrant;
    bit deferred;
    bit pilot_judged;
    bit pilot_settled;
    bit eligible;
    int shift;
    longint angle;
    freq_t value;
  } freq_outcome_t;

  function automatic longint shift_floor(longint value, int shift);
    if (shift <= 0) return value * (longint'(1) << -shift);
    return (value >= 0) ? value / (longint'(1) << shift)
        : -((-value + (longint'(1) << shift) - 1) / (longint'(1) << shift));
  endfunction

  function automatic longint saturate(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Take the 12-bit pilot symbol back by its quadrant, with saturating negation
  function automatic void strip_pilot(input longint symbol_i, input longint symbol_q,
                                      input int position, output longint stripped_i,
                                      output longint stripped_q);
    longint i;
    longint q;
    i = shift_floor(symbol_i, SYMBOL_SHIFT);
    q = shift_floor(symbol_q, SYMBOL_SHIFT);
    unique case (tb_frame_pkg::label_quadrant(
        PILOT_LABELS[position]
    ))
      0: begin
        stripped_i = i;
        stripped_q = q;
      end
      1: begin
        stripped_i = q;
        stripped_q = saturate(-i, STRIPPED_LIMIT);
      end
      2: begin
        stripped_i = saturate(-i, STRIPPED_LIMIT);
        stripped_q = saturate(-q, STRIPPED_LIMIT);
      end
      default: begin
        stripped_i = saturate(-q, STRIPPED_LIMIT);
        stripped_q = i;
      end
    endcase
  endfunction

  // Put a stripped pilot back at its quadrant, as a symbol whose 12-bit value is exact
  function automatic void unstrip_pilot(input longint stripped_i, input longint stripped_q,
                                        input int position, output int symbol_i,
                                        output int symbol_q);
    longint i;
    longint q;
    unique case (tb_frame_pkg::label_quadrant(
        PILOT_LABELS[position]
    ))
      0: begin
        i = stripped_i;
        q = stripped_q;
      end
      1: begin
        i = -stripped_q;
        q = stripped_i;
      end
      2: begin
        i = -stripped_i;
        q = -stripped_q;
      end
      default: begin
        i = stripped_q;
        q = -stripped_i;
      end
    endcase
    symbol_i = int'(i) * (1 << SYMBOL_SHIFT);
    symbol_q = int'(q) * (1 << SYMBOL_SHIFT);
  endfunction

  // Term of one product added to the sum, rounded half up
  function automatic longint product_term(longint product);
    return shift_floor(product + (longint'(1) << (TERM_SHIFT - 1)), TERM_SHIFT);
  endfunction

  // Lag-one product z(p) * conj(z(p-1)) before the shift
  function automatic void lag_product(input longint a, input longint b, input longint c,
                                      input longint d, output longint product_i,
                                      output longint product_q);
    product_i = a * c + b * d;
    product_q = b * c - a * d;
  endfunction

  // Weak threshold W of the power target: k = (target + 8) >>> 4, W = 2^(14 + k/2)
  function automatic longint weak_limit(logic [7:0] gain_target);
    int k;
    int half;
    k = (int'($signed(gain_target)) + 8) >>> 4;
    if (k % 2 == 0) return longint'(1) << (WEAK_EXPONENT + k / 2);
    half = (k - 1) >>> 1;
    return shift_floor(ROOT_TWO_WEAK, -half);
  endfunction

  function automatic bit weak_sum(longint sum_i, longint sum_q, longint limit);
    return sum_i < limit && sum_i > -limit && sum_q < limit && sum_q > -limit;
  endfunction

  // Re-estimate gain shift s = min(3, floor(log2(blocks)))
  function automatic int reestimate_shift(int blocks);
    int shift;
    shift = 0;
    while (shift < MAX_SHIFT && (2 << shift) <= blocks) shift++;
    return shift;
  endfunction

  // Normalize the sum to a leading one at bit 13 and take its angle, signed, in 2^-20 cycle
  function automatic longint sum_angle(longint sum_i, longint sum_q);
    longint magnitude;
    longint x;
    longint y;
    longint z;
    longint x_next;
    int lead;
    magnitude = ((sum_i < 0) ? -sum_i : sum_i) | ((sum_q < 0) ? -sum_q : sum_q);
    if (magnitude == 0) return 0;
    lead = 0;
    for (int k = 0; k < 63; k++) if (magnitude[k]) lead = k;
    x = shift_floor(sum_i, lead - NORMAL_LEAD);
    y = shift_floor(sum_q, lead - NORMAL_LEAD);
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = longint'(1) << (ANGLE_WIDTH - 1);
    end
    for (int k = 0; k < CORDIC_ITERATIONS; k++) begin
      if (y >= 0) begin
        x_next = x + shift_floor(y, k);
        y = y - shift_floor(x, k);
        z = z + CORDIC_ANGLES[k];
      end else begin
        x_next = x - shift_floor(y, k);
        y = y + shift_floor(x, k);
        z = z - CORDIC_ANGLES[k];
      end
      x = x_next;
    end

    // Wrap to 20 bits, signed
    z = z & ((longint'(1) << ANGLE_WIDTH) - 1);
    if (z >= (longint'(1) << (ANGLE_WIDTH - 1))) z -= longint'(1) << ANGLE_WIDTH;
    return z;
  endfunction

  function automatic freq_t angle_value(longint angle, int shift);
    return freq_t'(shift_floor(angle, shift) * (longint'(1) << ANGLE_TO_FREQ_SHIFT));
  endfunction

  function automatic void model_lock(inout freq_model_t model);
    model.handed_off = 1'b0;
    model.armed = 1'b0;
    model.blocks = 0;
  endfunction

  // Take one pilot of a locked frame, positions 0 to 35. Returns whether the estimator writes
  // the union on it: positions 0 to 34 of every block from block 1 on. Pilots 0 to 31 also form
  // the frame sync's coherent sum.
  function automatic bit model_pilot(inout freq_model_t model, input int position,
                                     input longint symbol_i, input longint symbol_q);
    longint a;
    longint b;
    longint product_i;
    longint product_q;
    if (position == 0) begin
      model.blocks = (model.blocks < 15) ? model.blocks + 1 : 15;
      model.armed  = model.handed_off;
      if (model.blocks == 1 || model.handed_off) begin
        model.sum_i = 0;
        model.sum_q = 0;
      end
    end
    if (position < PILOT_RESOLVE_LENGTH)
      tb_frame_pkg::coherent_pilot(model.coherent_i, model.coherent_q, int'(symbol_i),
                                   int'(symbol_q), position);
    if (model.blocks < 1 || position > LAST_SUMMED) return 1'b0;
    strip_pilot(symbol_i, symbol_q, position, a, b);
    if (position > 0) begin
      lag_product(a, b, model.previous_i, model.previous_q, product_i, product_q);
      model.sum_i = saturate(model.sum_i + product_term(product_i), SUM_LIMIT);
      model.sum_q = saturate(model.sum_q + product_term(product_q), SUM_LIMIT);
    end
    model.previous_i = a;
    model.previous_q = b;
    return 1'b1;
  endfunction

  // Judge the pilots at position 32, whose block is trusted when its labels through pilot 32
  // reach the confirm threshold. Every later pass of the frame reads both flags.
  function automatic void model_resolve(inout freq_model_t model, input bit trusted);
    model.residual = tb_frame_pkg::pilot_residual(model.coherent_i, model.coherent_q);
    model.aligned  = tb_frame_pkg::pilots_aligned(trusted, model.residual);
    model.quadrant = tb_frame_pkg::pilots_quadrant(trusted, model.residual);
  endfunction

  // Apply the rule of pass 36 with the block found at pilot 35, the lock state L and the settled
  // judgement of the pass, its loop hold, mode and hierarchical bit, and the configured blocks
  // and power target. A settled loop gets zero, first handoff or re-estimate. It is settled when L
  // is set or the judgement is, except that a blind channel heeds L alone, and a blind channel's
  // re-estimate is always zero. A hierarchical or nested 16-QAM or 64-QAM loop is also settled
  // when its pilots were aligned at position 32 and the angle lies within 2^-9 cycle per symbol.
  // Such a channel defers its first handoff at block B when its pilots were a quadrant step away,
  // and the sum goes on. The angle of an eligible sum is kept either way, so a test can tell a
  // gated zero from an ineligible one.
  function automatic freq_outcome_t model_first_payload(
      inout freq_model_t model, input bit found, input bit phase_locked, input bit settled,
      input bit loop_hold, input constellation_mode_e mode, input bit hierarchical,
      input int blocks_needed, input logic [7:0] gain_target);
    freq_outcome_t result;
    bit blind;
    bit pilot_rule;
    blind = (mode == MODE_BLIND);
    pilot_rule = hierarchical && (mode inside {MODE_16QAM, MODE_64QAM});
    result.decision = FREQ_NONE;
    result.read_i = model.sum_i;
    result.read_q = model.sum_q;
    result.weak_read = weak_sum(model.sum_i, model.sum_q, weak_limit(gain_target));
    result.settled = phase_locked || (settled && !blind);
    result.blind = blind;
    result.residual = model.residual;
    result.aligned = model.aligned;
    result.quadrant = model.quadrant;
    result.deferred = !model.handed_off && model.quadrant && pilot_rule
        && model.blocks == blocks_needed;
    result.pilot_judged = model.aligned && pilot_rule;
    result.pilot_settled = 1'b0;
    result.eligible = 1'b0;
    result.shift = 0;
    result.angle = 0;
    result.value = '0;
    if (model.blocks < 1) return result;
    if (model.handed_off) begin
      result.decision = FREQ_REESTIMATE;
      result.shift = reestimate_shift(model.blocks);
      result.eligible = found && !result.weak_read && !loop_hold;
    end else if (model.blocks >= blocks_needed && found && !result.weak_read && !loop_hold
                 && !result.deferred) begin
      result.decision  = FREQ_HANDOFF;
      result.eligible  = 1'b1;
      model.handed_off = 1'b1;
    end else if (!found || result.weak_read) begin
      result.decision = FREQ_RESTART;
      model.sum_i = 0;
      model.sum_q = 0;
    end else begin
      result.decision = FREQ_CONTINUE;
    end

    // Take the angle of an eligible sum, and hand it off unless gated
    if (result.eligible) begin
      result.angle = sum_angle(result.read_i, result.read_q);
      result.pilot_settled = result.pilot_judged && result.angle > -ALIGNED_ANGLE_LIMIT
          && result.angle < ALIGNED_ANGLE_LIMIT;
      if (!result.settled && !result.pilot_settled && (result.decision == FREQ_HANDOFF || !blind))
        result.value = angle_value(result.angle, result.shift);
    end
    return result;
  endfunction

  // Bits of the union word that the estimator writes: sum_i, prev_i, prev_q and sum_q
  function automatic union_ctx_t estimator_bits();
    union_ctx_t mask;
    mask = '0;
    mask.freq.sum_i = '1;
    mask.freq.sum_q = '1;
    mask.freq.previous_i = '1;
    mask.freq.previous_q = '1;
    return mask;
  endfunction

  // The plan's placement of those fields: bits 3 to 48 and 97 to 118
  function automatic union_ctx_t planned_estimator_bits();
    logic [UNION_CONTEXT_BITS-1:0] mask;
    mask = '0;
    for (int k = 3; k <= 48; k++) mask[k] = 1'b1;
    for (int k = 97; k <= 118; k++) mask[k] = 1'b1;
    return union_ctx_t'(mask);
  endfunction

endpackage
