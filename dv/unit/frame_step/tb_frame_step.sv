// Frame sync update write testbench
module tb_frame_step;
  import jd_pkg::*;

  localparam int FRAME_LENGTH = 1476;
  localparam int PILOTS = 36;
  localparam int RESOLVE_POSITION = 32;
  localparam int ESTIMATE_LAST = 34;
  localparam int FIRST_PAYLOAD = 36;
  localparam int HANDOFF_WRITER = 43;
  localparam int REESTIMATE_WRITER = 162;
  localparam int SPOIL_FIRST = 33;
  localparam int VERDICT_POSITION = 164;
  localparam int STORE_POSITION = 165;
  localparam int SUM_FIRST = 166;
  localparam int CONFIRM_THRESHOLD = 18;
  localparam int BLOCKS_LIMIT = 15;
  localparam int FREQ_SUM_LIMIT = 2 ** 21 - 1;
  localparam int FREQ_SYMBOL_LIMIT = 2047;
  localparam int SUM_LIMIT = 4095;
  localparam int INCREMENT_LIMIT = 127;
  localparam int FLAG_DELAY = 10;
  localparam int SIGNS_DELAY = 12;
  localparam int UPDATE_DELAY = 13;
  localparam int UNION_DELAY = 14;
  localparam int SETTLED_DELAY = 14;
  localparam int HANDOFF_DELAY = 26;
  localparam int PASS_DELAY = 10;
  localparam int AMPLITUDE = 2896;
  localparam int LOUD_AMPLITUDE = 4 * AMPLITUDE;
  localparam int CHANNEL_COUNT = 18;
  localparam int FRAMES = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  // Idle cycles after reset, while the banks sweep their clear words into every row
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS + 3;

  // Pilot labels and quadrant index of each label
  localparam int PILOT_LABEL[PILOTS] = '{
      0,
      3,
      0,
      2,
      3,
      0,
      3,
      1,
      3,
      0,
      0,
      0,
      3,
      1,
      3,
      3,
      1,
      2,
      3,
      0,
      3,
      3,
      0,
      1,
      3,
      1,
      1,
      0,
      1,
      0,
      1,
      1,
      3,
      2,
      0,
      2
  };
  localparam int QUADRANT[4] = '{0, 1, 3, 2};

  // Pilots turned by 180 degrees in the damaged block, each of which spoils two labels, so that
  // the block has 16 matches through pilot 32 and 19 in all
  localparam int DAMAGED_PILOTS[8] = '{2, 6, 10, 14, 18, 22, 26, 30};

  // Corrector cases, one a carrier
  typedef enum {
    STEP_ONLY,
    CLEAN,
    RATE,
    INCREMENT_LIMITED,
    SUM_LIMITED,
    ENABLE_OFF,
    IQ_HOLD,
    LOOP_HOLD_WINDOW,
    LOOP_HOLD_SUM,
    PHASE_UNLOCKED,
    LOCK_IGNORED,
    BLIND,
    HELD,
    MISSED_BLOCK,
    NONZERO_STEP,
    DECISION_HOLD
  } case_e;

  typedef struct {
    int channel;
    int turns;
    int held_frame;
    case_e kind;
    constellation_mode_e mode;
    bit hierarchical;
    bit iq_enable;
    int iq_rate;
  } carrier_t;

  // Reference of the corrector's field and spoil flag, from the chapter
  typedef struct {
    bit live;
    int sum_re;
    int sum_im;
    bit spoiled;
    bit class_known;
    bit pending;
    bit pending_winner;
    bit held;
    int label_matches;
    int previous_quadrant;
  } model_t;

  // Reference of the track fields and the estimator's sum, from the frame sync and frequency
  // acquisition chapters
  typedef struct {
    bit locked;
    int blocks;
    int misses;
    int match_count;
    int previous_quadrant;
    bit handed_off;
    bit armed;
    int sum_i;
    int sum_q;
    int previous_i;
    int previous_q;
    int handoff_frame;
    int armed_frames;
    bit verdict_known;
    bit verdict_held;
    bit [2:0] verdict_low;
  } track_t;

  typedef struct {
    bit estimator;
    bit silent;
  } union_plan_t;

  typedef enum {
    FIELD_NONE,
    FIELD_START,
    FIELD_WRITE_BACK
  } field_action_e;

  typedef struct {
    int            cycle;
    update_write_t write;
    bit            reestimate;
  } update_expect_t;

  typedef struct {
    int            cycle;
    int            index;
    int            frame;
    int            position;
    field_action_e action;
    iq_field_t     field;
    bit            estimator;
    bit            silent;
    bit            check_verdict;
    bit            verdict_held;
    bit [2:0]      verdict_low;
  } field_expect_t;

  typedef struct {
    int cycle;
    int index;
    int frame;
    bit zero;
  } handoff_expect_t;

  typedef struct {
    int cycle;
    int index;
    bit check_window;
    bit window;
    bit coast;
  } flag_expect_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_in;
  rotated_pass_t rotated_in;
  iq_signs_t signs_in;
  iq_signs_t signs_s12;
  logic settled_in;
  logic settled_s14;
  channel_clear_t clear;
  frame_flags_t flags;
  commit_request_t commit;
  update_write_t update_write;
  freq_handoff_write_t handoff;
  frame_status_t status;
  class_event_t class_event;

  carrier_t carriers[CHANNEL_COUNT];
  model_t models[CHANNEL_COUNT];
  symbol_pass_t delay_line[PASS_DELAY];
  iq_signs_t signs_line[SIGNS_DELAY];
  logic settled_line[SETTLED_DELAY];
  track_t tracks[CHANNEL_COUNT];
  int sum_i[CHANNEL_COUNT];
  int sum_q[CHANNEL_COUNT];
  bit handed_off[CHANNEL_COUNT];
  union_ctx_t last_union[CHANNEL_COUNT];
  update_expect_t update_queue[$];
  handoff_expect_t handoff_queue[$];
  field_expect_t field_queue[$];
  flag_expect_t flag_queue[$];
  int cycle;
  int checks;
  int errors;
  int steps_seen;
  int steps_expected;
  int first_applies;
  int reestimate_applies;
  int handoffs_seen;
  int zero_handoffs;
  int estimator_writes;
  int merged_writes;
  int verdict_checks;
  int increments_seen;
  int increments_expected[CHANNEL_COUNT];
  int increments_written[CHANNEL_COUNT];
  int drops[CHANNEL_COUNT];
  int holds_met;
  int field_writes;
  int saturated_sums;
  int limited_increments;
  int held_frames;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (pass_in),
      .derotator_frame_pass_s10  (rotated_in),
      .detector_frame_iq_s12     (signs_s12),
      .detector_frame_settled_s14(settled_s14),
      .ingress_ctx_clear         (clear),
      .frame_symbol_flags_s10    (flags),
      .frame_timing_hold_s10     (),
      .frame_ingress_commit_s10  (commit),
      .frame_derotator_update_s13(update_write),
      .freq_derotator_handoff_s26(handoff),
      .frame_regs_status_s14     (status),
      .frame_regs_class_event_s14(class_event)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Count a check and report a failure
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 100) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Point of a QPSK label turned by a number of quarter turns
  function automatic complex_t point(input int label, input int turns, input int amplitude);
    int i;
    int q;
    int swap;
    i = label[0] ? -amplitude : amplitude;
    q = label[1] ? -amplitude : amplitude;
    for (int k = 0; k < turns % 4; k++) begin
      swap = i;
      i = -q;
      q = swap;
    end
    return '{q: signal_t'(q), i: signal_t'(i)};
  endfunction

  function automatic int negate(input int value);
    return (value == -512) ? 511 : -value;
  endfunction

  // Add the pilot-stripped symbol to the coherent sum
  function automatic void accumulate(input int index, input int position, input complex_t symbol);
    int term_i;
    int term_q;
    int value_i;
    int value_q;
    value_i = int'(symbol.i) >>> 6;
    value_q = int'(symbol.q) >>> 6;
    case (QUADRANT[PILOT_LABEL[position]])
      0: begin
        term_i = value_i;
        term_q = value_q;
      end
      1: begin
        term_i = value_q;
        term_q = negate(value_i);
      end
      2: begin
        term_i = negate(value_i);
        term_q = negate(value_q);
      end
      default: begin
        term_i = negate(value_q);
        term_q = value_i;
      end
    endcase
    if (position == 0) begin
      sum_i[index] = term_i;
      sum_q[index] = term_q;
    end else begin
      sum_i[index] = clamp(sum_i[index] + term_i, -8191, 8191);
      sum_q[index] = clamp(sum_q[index] + term_q, -8191, 8191);
    end
  endfunction

  // QPSK rotation step of the finished sum, written in units of 11.25 degrees. The other modes
  // run only without rotation, where every resolution gives zero.
  function automatic int resolve(input int index);
    int ax;
    int ay;
    int sector;
    int octant;
    int residual;
    int tangents [3];
    tangents = '{51, 106, 171};
    ax = (sum_i[index] < 0) ? -sum_i[index] : sum_i[index];
    ay = (sum_q[index] < 0) ? -sum_q[index] : sum_q[index];
    octant = 0;
    for (int k = 0; k < 3; k++) begin
      if (ay <= ax) begin
        octant += (256 * ay >= tangents[k] * ax) ? 1 : 0;
      end else begin
        octant += (256 * ax >= tangents[k] * ay) ? 1 : 0;
      end
    end
    if (ay > ax) octant = 7 - octant;
    if (sum_i[index] >= 0 && sum_q[index] >= 0) sector = octant;
    else if (sum_i[index] < 0 && sum_q[index] >= 0) sector = 15 - octant;
    else if (sum_i[index] < 0) sector = 16 + octant;
    else sector = 31 - octant;
    residual = (sector - 4) & 31;
    return 8 * (((residual + 4) >> 3) % 4);
  endfunction

  // Increment of one sum at rate code r: the sum shifted right by 2 + r with floor, clamped
  function automatic int increment_of(input int sum, input int rate);
    return clamp(sum >>> (2 + rate), -INCREMENT_LIMIT, INCREMENT_LIMIT);
  endfunction

  // Union bits from high to low
  function automatic union_ctx_t span(input int high, input int low);
    union_ctx_t mask;
    mask = '0;
    for (int b = low; b <= high; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // Estimator's fields: sum_q, previous_q, previous_i and sum_i
  function automatic union_ctx_t estimator_bits();
    return span(118, 97) | span(48, 3);
  endfunction

  function automatic union_ctx_t field_bits();
    return span(96, 70);
  endfunction

  function automatic int saturate_negate(input int value);
    return (value == -FREQ_SYMBOL_LIMIT - 1) ? FREQ_SYMBOL_LIMIT : -value;
  endfunction

  // Strip the pilot's quadrant from I >> 4, Q >> 4
  function automatic void strip(input int position, input complex_t symbol, output int a,
                                output int b);
    int x;
    int y;
    x = int'(symbol.i) >>> 4;
    y = int'(symbol.q) >>> 4;
    case (QUADRANT[PILOT_LABEL[position]])
      0: begin
        a = x;
        b = y;
      end
      1: begin
        a = y;
        b = saturate_negate(x);
      end
      2: begin
        a = saturate_negate(x);
        b = saturate_negate(y);
      end
      default: begin
        a = saturate_negate(y);
        b = x;
      end
    endcase
  endfunction

  // Weak threshold of the power target, k = (gain_target + 8) >>> 4 in nine bits
  function automatic int weak_threshold(input logic [7:0] gain_target);
    int k;
    int half;
    k = (int'($signed(gain_target)) + 8) >>> 4;
    if (k % 2 == 0) return 1 << (14 + k / 2);
    half = (k - 1) / 2;
    return (half >= 0) ? (23170 << half) : (23170 >> -half);
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // Term of one lag-one product, rounded half up
  function automatic int product_term(input int product);
    return (product + 32) >>> 6;
  endfunction

  // Advance the track and estimator reference by one frame pass, and queue its handoff and apply
  function automatic union_plan_t track_pass(
      input int index, input int frame, input int position, input int quadrant,
      input symbol_pass_t pass, input iq_signs_t signs, input bit judged_settled, input int now);
    track_t t;
    union_plan_t plan;
    bit blind;
    bit found;
    bit sum_strong;
    bit settled;
    bit restart;
    int a;
    int b;
    int term_i;
    int term_q;
    int blocks_needed;
    t = tracks[index];
    plan = '{estimator: 1'b0, silent: 1'b0};
    blind = (carriers[index].mode == MODE_BLIND);
    restart = 1'b0;

    // Detect at pilot 35 of frame 0
    if (!t.locked) begin
      if (frame == 0 && position == PILOTS - 1) begin
        t.locked = 1'b1;
        t.blocks = 0;
        t.misses = 0;
        t.handed_off = 1'b0;
        t.armed = 1'b0;
        t.previous_quadrant = quadrant;
      end
      tracks[index] = t;
      return plan;
    end

    // Count blocks and matches, and arm at the frame start
    if (position == 0) begin
      t.blocks = (t.blocks < BLOCKS_LIMIT) ? t.blocks + 1 : BLOCKS_LIMIT;
      t.armed = t.handed_off;
      t.match_count = 0;
      if (t.armed) t.armed_frames++;
    end else if (position < PILOTS
                 && (quadrant - t.previous_quadrant + 4) % 4
                    == (QUADRANT[PILOT_LABEL[position]] - QUADRANT[PILOT_LABEL[position-1]] + 4) % 4) begin
      t.match_count++;
    end
    t.previous_quadrant = quadrant;
    if (position == PILOTS - 1) t.misses = (t.match_count >= CONFIRM_THRESHOLD) ? 0 : t.misses + 1;

    // Sum the lag-one products of pilots 1 to 34
    if (position <= ESTIMATE_LAST) begin
      strip(position, pass.symbol, a, b);
      if (position == 0) begin
        if (t.blocks == 1 || t.handed_off) begin
          t.sum_i = 0;
          t.sum_q = 0;
        end
      end else begin
        term_i  = product_term(a * t.previous_i + b * t.previous_q);
        term_q  = product_term(b * t.previous_i - a * t.previous_q);
        t.sum_i = clamp(t.sum_i + term_i, -FREQ_SUM_LIMIT, FREQ_SUM_LIMIT);
        t.sum_q = clamp(t.sum_q + term_q, -FREQ_SUM_LIMIT, FREQ_SUM_LIMIT);
      end
      t.previous_i   = a;
      t.previous_q   = b;
      plan.estimator = 1'b1;
    end

    // Hand off, re-estimate or restart at the first payload symbol from block 1 on
    if (position == FIRST_PAYLOAD && t.blocks >= 1) begin
      handoff_expect_t item;
      found = (t.misses == 0);
      sum_strong = magnitude(t.sum_i) >= weak_threshold(pass.configuration.gain_target) ||
          magnitude(t.sum_q) >= weak_threshold(pass.configuration.gain_target);
      // Take the loop as settled under L, or under the judgement unless the carrier is blind
      settled = signs.locked || (judged_settled && !blind);
      blocks_needed = 1 << pass.configuration.freq_blocks_log2;
      item = '{cycle: now + HANDOFF_DELAY, index: index, frame: frame, zero: 1'b0};
      if (t.handed_off) begin
        item.zero = settled || !found || !sum_strong || pass.loop_hold || blind;
        handoff_queue.push_back(item);
      end else if (t.blocks >= blocks_needed && found && sum_strong && !pass.loop_hold) begin
        item.zero = settled;
        handoff_queue.push_back(item);
        t.handed_off = 1'b1;
        t.handoff_frame = frame;
      end else if (!found || !sum_strong) begin
        restart = 1'b1;
        t.sum_i = 0;
        t.sum_q = 0;
        plan.estimator = 1'b1;
      end
      $display(
          "channel %0d: frame %0d pass 36, blocks %0d, found %0d, sum %0d %0d, L %0d settled %0d",
          carriers[index].channel, frame, t.blocks, found, t.sum_i, t.sum_q, signs.locked,
          judged_settled);
    end

    // Nothing writes the union at pilot 35, nor at the first payload symbol outside a window
    plan.silent = (position == PILOTS - 1)
        || (position == FIRST_PAYLOAD && !restart && !(t.armed && blind));

    // Apply the first handoff at 47 and a re-estimate at 166
    if ((position == HANDOFF_WRITER && t.handed_off && !t.armed)
        || (position == REESTIMATE_WRITER && t.armed)) begin
      update_expect_t update;
      update.cycle = now + UPDATE_DELAY;
      update.reestimate = (position == REESTIMATE_WRITER);
      update.write = '{
          valid: 1'b1,
          channel: pass.channel,
          apply_count: pass.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS),
          value: '{kind: UPDATE_HANDOFF, payload: '0},
          increment_q: '0
      };
      update_queue.push_back(update);
    end

    // Clear the verdict bits at 164 of an armed frame that is not blind
    if (position == VERDICT_POSITION && t.armed) begin
      t.verdict_known = 1'b1;
      if (!blind) begin
        t.verdict_held = 1'b0;
        t.verdict_low  = '0;
      end
    end
    tracks[index] = t;
    return plan;
  endfunction

  function automatic bit damaged(input int index, input int frame, input int position);
    if (carriers[index].kind != MISSED_BLOCK || frame != 3) return 1'b0;
    foreach (DAMAGED_PILOTS[k]) if (DAMAGED_PILOTS[k] == position) return 1'b1;
    return 1'b0;
  endfunction

  // Controls and sign pair of one pass by the carrier's case
  function automatic void pass_controls(input int index, input int frame, input int position,
                                        inout symbol_pass_t pass, output iq_signs_t signs,
                                        output bit settled);
    carrier_t c;
    c = carriers[index];
    signs = '{
        valid: 1'b1,
        channel: pass.channel,
        locked: 1'b1,
        pair_re: iq_pair_t'($urandom_range(4) - 2),
        pair_im: iq_pair_t'($urandom_range(4) - 2)
    };
    pass.configuration.iq_enable = c.iq_enable;
    pass.configuration.iq_rate = c.iq_rate;
    pass.configuration.hierarchical = c.hierarchical;
    pass.loop_hold = (frame == c.held_frame) && (position == RESOLVE_POSITION);
    unique case (c.kind)
      CLEAN: signs.locked = $urandom_range(1);
      RATE: begin
        signs.pair_re = 3'sd2;
        signs.pair_im = -3'sd1;
      end
      INCREMENT_LIMITED: begin
        signs.pair_re = 3'sd2;
        signs.pair_im = -3'sd2;
      end
      // A pair of -4 lies outside the detector's range, and it is the only way to reach the
      // sum's limit, because 1,310 pairs of at most 3 sum to 3,930
      SUM_LIMITED: begin
        signs.pair_re = -3'sd4;
        signs.pair_im = 3'sd3;
      end
      ENABLE_OFF:
      pass.configuration.iq_enable = !((frame == 3 && position >= 16) || (frame == 4 && position < 16));
      IQ_HOLD: pass.configuration.iq_hold = (frame == 2 && position == VERDICT_POSITION);
      LOOP_HOLD_WINDOW: pass.loop_hold = (frame == 2 && position == 100);
      LOOP_HOLD_SUM: pass.loop_hold = (frame == 2 && position == 900);
      PHASE_UNLOCKED: signs.locked = !(frame == 2 && position == 700);
      LOCK_IGNORED: signs.locked = 1'b0;
      DECISION_HOLD: pass.loop_hold = (frame == 3 && position == RESOLVE_POSITION);
      default: ;
    endcase
    // A locked loop is settled, and two carriers take the judgement apart from L
    settled = signs.locked;
    if (c.kind == CLEAN) settled = $urandom_range(1);
    if (c.kind == LOCK_IGNORED) settled = frame[0];
  endfunction

  // Advance the corrector reference by one locked pass and queue what it writes
  function automatic void model_pass(input int index, input int frame, input int position,
                                     input symbol_pass_t pass, input iq_signs_t signs,
                                     input int quadrant, input int step, input int due,
                                     input union_plan_t plan);
    model_t m;
    carrier_t c;
    bit blind;
    bit armed;
    bit fail;
    bit held_read;
    int increment_re;
    int increment_im;
    field_expect_t item;
    m = models[index];
    c = carriers[index];
    blind = (c.mode == MODE_BLIND);
    armed = tracks[index].armed;

    // Count the labels that match the pilot's differential labels
    if (position == 0) m.label_matches = 0;
    else if (position < PILOTS
             && ((quadrant - m.previous_quadrant + 4) % 4
                 == (QUADRANT[PILOT_LABEL[position]] - QUADRANT[PILOT_LABEL[position-1]] + 4) % 4))
      m.label_matches++;
    m.previous_quadrant = quadrant;

    // Store a winner for the passes from 166 on, as the store pass at 165 does
    if (position >= SUM_FIRST && m.pending) begin
      if (m.pending_winner) m.class_known = 1'b1;
      m.pending = 1'b0;
    end

    held_read = m.held && (position >= STORE_POSITION);
    fail = !pass.configuration.iq_enable || pass.configuration.iq_hold || pass.loop_hold
        || (blind && !m.class_known) || held_read
        || (c.hierarchical && c.mode inside {MODE_16QAM, MODE_64QAM} && !signs.locked);

    item = '{
        cycle: due,
        index: index,
        frame: frame,
        position: position,
        action: FIELD_NONE,
        field: '0,
        estimator: plan.estimator,
        silent: plan.silent,
        check_verdict: plan.estimator && armed && tracks[index].verdict_known,
        verdict_held: tracks[index].verdict_held,
        verdict_low: tracks[index].verdict_low
    };
    if (position == SPOIL_FIRST) m.spoiled = fail;
    else if (position > SPOIL_FIRST && position < VERDICT_POSITION) m.spoiled |= fail;

    if (armed && position == VERDICT_POSITION) begin
      m.live = !m.spoiled && !fail;
      m.sum_re = 0;
      m.sum_im = 0;
      item.action = FIELD_START;
    end else if (m.live && (position >= STORE_POSITION || position < RESOLVE_POSITION)) begin
      m.live = !fail;
      if (position >= SUM_FIRST) begin
        m.sum_re = clamp(m.sum_re + int'(signs.pair_re), -SUM_LIMIT, SUM_LIMIT);
        m.sum_im = clamp(m.sum_im + int'(signs.pair_im), -SUM_LIMIT, SUM_LIMIT);
      end
      item.action = FIELD_WRITE_BACK;
    end else if (m.live && position == RESOLVE_POSITION) begin
      // The decision consumes the field
      if (!fail && m.label_matches >= CONFIRM_THRESHOLD && step == 0) begin
        update_expect_t update;
        increment_re = increment_of(m.sum_re, c.iq_rate);
        increment_im = increment_of(m.sum_im, c.iq_rate);
        update.cycle = due - 1;
        update.write = '{
            valid: 1'b1,
            channel: pass.channel,
            apply_count: pass.symbol_count + symbol_count_t'(UPDATE_LEAD_SYMBOLS),
            value: '{kind: UPDATE_INCREMENT, payload: UPDATE_PAYLOAD_WIDTH'(increment_re)},
            increment_q: iq_increment_word_t'(increment_im)
        };
        update_queue.push_back(update);
        increments_expected[index]++;
        if (increment_re != (m.sum_re >>> (2 + c.iq_rate))
            || increment_im != (m.sum_im >>> (2 + c.iq_rate)))
          limited_increments++;
        $display("channel %0d: increment %0d %0d from sums %0d %0d at frame %0d", c.channel,
                 increment_re, increment_im, m.sum_re, m.sum_im, frame);
      end else begin
        drops[index]++;
        $display("channel %0d: field dropped at frame %0d, fail %0d, %0d matches, step %0d",
                 c.channel, frame, fail, m.label_matches, step);
      end
      m.live = 1'b0;
      item.action = FIELD_WRITE_BACK;
    end else if (position == RESOLVE_POSITION && armed && frame >= 3) begin
      drops[index]++;
      $display("channel %0d: no live field at frame %0d", c.channel, frame);
    end
    item.field = '{
        live: m.live,
        sum_re: IQ_SUM_WIDTH'(m.sum_re),
        sum_im: IQ_SUM_WIDTH'(m.sum_im)
    };
    if (m.sum_re == -SUM_LIMIT || m.sum_im == -SUM_LIMIT) saturated_sums++;
    field_queue.push_back(item);
    models[index] = m;
  endfunction

  // Present one frame pass and queue what it writes
  task automatic send(input int index, input int symbol);
    symbol_pass_t pass;
    iq_signs_t signs;
    bit settled;
    union_plan_t plan;
    int position;
    int frame;
    int label;
    int quadrant;
    int amplitude;
    int step;
    flag_expect_t flag_item;
    position = symbol % FRAME_LENGTH;
    frame = symbol / FRAME_LENGTH;
    label = (position < PILOTS) ? PILOT_LABEL[position] : int'($urandom_range(3));
    quadrant = (QUADRANT[label] + (damaged(index, frame, position) ? 2 : 0)) % 4;
    amplitude = (carriers[index].kind == HELD && frame == 3 && position >= PILOTS)
        ? LOUD_AMPLITUDE : AMPLITUDE;
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channel_t'(carriers[index].channel);
    pass.sample_count = sample_count_t'(2 * symbol);
    pass.symbol_count = symbol_count_t'(symbol);
    pass.configuration = symbol_config(gained_config(CONFIG_RESET));
    pass.configuration.constellation_mode = carriers[index].mode;
    pass.symbol = point(damaged(index, frame, position) ? label ^ 2'b11 : label,
                        carriers[index].turns, amplitude);
    pass_controls(index, frame, position, pass, signs, settled);
    // Lock comes at pilot 35 of the first frame, so later frames resolve
    if (frame >= 1 && position < RESOLVE_POSITION) begin
      accumulate(index, position, pass.symbol);
    end
    pass_in <= pass;
    signs_in <= signs;
    settled_in <= settled;
    // Stamp the due cycle once the count has moved
    @(negedge clk);
    plan = track_pass(index, frame, position, quadrant, pass, signs, settled, cycle);
    step = 0;
    if (frame >= 1 && position == RESOLVE_POSITION) begin
      step = resolve(index);
      if (pass.loop_hold && step != 0) begin
        holds_met++;
      end
      if (!pass.loop_hold && step != 0) begin
        update_expect_t item;
        item.cycle = cycle + UPDATE_DELAY;
        item.write = '{
            valid: 1'b1,
            channel: pass.channel,
            apply_count: symbol_count_t'(symbol + int'(UPDATE_LEAD_SYMBOLS)),
            value: '{kind: UPDATE_PHASE_STEP, payload: UPDATE_PAYLOAD_WIDTH'(step)},
            increment_q: '0
        };
        update_queue.push_back(item);
        steps_expected++;
      end
    end
    if (frame >= 1 || position >= PILOTS) begin
      model_pass(index, frame, position, pass, signs, quadrant, step, cycle + UNION_DELAY, plan);
      flag_item = '{
          cycle: cycle + FLAG_DELAY,
          index: index,
          check_window: 1'b0,
          window: 1'b0,
          coast: 1'b0
      };
      if (carriers[index].mode == MODE_BLIND && frame >= 2 && position >= PILOTS) begin
        flag_item.check_window = 1'b1;
        flag_item.window = position < SUM_FIRST;
        flag_item.coast = position >= SUM_FIRST && models[index].held;
      end
      flag_queue.push_back(flag_item);
    end
    @(posedge clk);
  endtask

  // Feed the derotator port with the pass of ten cycles before, the sign pair at stage 12 and the
  // settled judgement at stage 14
  always @(posedge clk) begin
    settled_line[0] <= settled_in;
    for (int k = 1; k < SETTLED_DELAY; k++) begin
      settled_line[k] <= settled_line[k-1];
    end
    delay_line[0] <= pass_in;
    for (int k = 1; k < PASS_DELAY; k++) begin
      delay_line[k] <= delay_line[k-1];
    end
    signs_line[0] <= signs_in;
    for (int k = 1; k < SIGNS_DELAY; k++) begin
      signs_line[k] <= signs_line[k-1];
    end
  end

  assign signs_s12 = signs_line[SIGNS_DELAY-1];
  assign settled_s14 = settled_line[SETTLED_DELAY-1];

  assign rotated_in = '{
          valid: delay_line[PASS_DELAY-1].valid,
          drain: delay_line[PASS_DELAY-1].drain,
          strobe: delay_line[PASS_DELAY-1].strobe,
          channel: delay_line[PASS_DELAY-1].channel,
          sample_count: delay_line[PASS_DELAY-1].sample_count,
          symbol_count: delay_line[PASS_DELAY-1].symbol_count,
          loop_hold: delay_line[PASS_DELAY-1].loop_hold,
          commit_pending: delay_line[PASS_DELAY-1].commit_pending,
          configuration: rotated_config(delay_line[PASS_DELAY-1].configuration),
          symbol: delay_line[PASS_DELAY-1].symbol
      };

  function automatic int index_of(input channel_t channel);
    for (int k = 0; k < CHANNEL_COUNT; k++) if (carriers[k].channel == int'(channel)) return k;
    return -1;
  endfunction

  // Match every update write with its queue
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    if (update_queue.size() > 0 && update_queue[0].cycle == cycle) begin
      update_expect_t item;
      item = update_queue.pop_front();
      check(update_write == item.write, $sformatf(
            "update write %p, expected %p", update_write, item.write));
      if (update_write == item.write)
        unique case (item.write.value.kind)
          UPDATE_PHASE_STEP: steps_seen++;
          UPDATE_HANDOFF: begin
            if (item.reestimate) reestimate_applies++;
            else first_applies++;
          end
          default: begin
            increments_seen++;
            increments_written[index_of(item.write.channel)]++;
          end
        endcase
    end else if (rst_n) begin
      check(!update_write.valid, $sformatf("unexpected update write %p", update_write));
    end
  end

  // Match every handoff with its pass at the first payload symbol
  always @(posedge clk) begin
    if (handoff_queue.size() > 0 && handoff_queue[0].cycle == cycle) begin
      handoff_expect_t item;
      item = handoff_queue.pop_front();
      check(
          handoff.valid && int'(handoff.channel) == carriers[item.index].channel
            && (!item.zero || handoff.freq == '0),
          $sformatf(
          "channel %0d: handoff of frame %0d %p, expected %s",
          carriers[item.index].channel,
          item.frame,
          handoff,
          item.zero ? "zero" : "any value"
          ));
      handoffs_seen++;
      if (item.zero) zero_handoffs++;
    end else if (rst_n) begin
      check(!handoff.valid, $sformatf("unexpected handoff %p", handoff));
    end
  end

  // Check the corrector's union writes and the blind window and coast flags
  always @(posedge clk) begin
    if (rst_n && u_dut.union_write_s14) begin
      last_union[index_of(u_dut.info_pipe[14].channel)] <= u_dut.union_write_data_s14;
    end
    if (field_queue.size() > 0 && field_queue[0].cycle == cycle) begin
      field_expect_t item;
      union_ctx_t seen;
      union_ctx_t kept;
      item = field_queue.pop_front();
      seen = u_dut.union_write_data_s14;
      kept = last_union[item.index];
      if (item.estimator) begin
        // The estimator's own fields are not predicted here: only the bits it puts back and the
        // corrector's field that joins it are
        union_ctx_t outside;
        outside = ~estimator_bits();
        check(u_dut.union_write_s14, $sformatf(
              "channel %0d: no estimator write at frame %0d position %0d",
              carriers[item.index].channel,
              item.frame,
              item.position
              ));
        estimator_writes++;
        if (item.action == FIELD_WRITE_BACK) begin
          outside &= ~field_bits();
          check(u_dut.iq_write_s14 && seen.iq.field == item.field, $sformatf(
                "channel %0d: merged write at frame %0d position %0d, field %p, expected %p",
                carriers[item.index].channel,
                item.frame,
                item.position,
                seen.iq.field,
                item.field
                ));
          merged_writes++;
          field_writes++;
        end else begin
          check(!u_dut.iq_write_s14, $sformatf(
                "channel %0d: write-back at frame %0d position %0d without a live field",
                carriers[item.index].channel,
                item.frame,
                item.position
                ));
        end
        check(((seen ^ kept) & outside) == '0, $sformatf(
              "channel %0d: estimator write at frame %0d position %0d changes bits %h outside its fields",
              carriers[item.index].channel,
              item.frame,
              item.position,
              (seen ^ kept) & outside
              ));
        if (item.check_verdict) begin
          check(seen[119] == item.verdict_held && seen[2:0] == item.verdict_low, $sformatf(
                "channel %0d: verdict bits %b %b at frame %0d position %0d, expected %b %b",
                carriers[item.index].channel,
                seen[119],
                seen[2:0],
                item.frame,
                item.position,
                item.verdict_held,
                item.verdict_low
                ));
          verdict_checks++;
        end
      end else
        unique case (item.action)
          FIELD_START: begin
            check(u_dut.union_write_s14 && !u_dut.iq_write_s14 && seen.iq.field == item.field,
                  $sformatf(
                  "channel %0d: field start %p, expected %p",
                  carriers[item.index].channel,
                  seen.iq.field,
                  item.field
                  ));
            field_writes++;
          end
          FIELD_WRITE_BACK: begin
            kept.iq.field = item.field;
            check(
                u_dut.iq_write_s14 && seen == kept, $sformatf(
                "channel %0d: write-back %p, expected %p", carriers[item.index].channel, seen, kept
                ));
            field_writes++;
          end
          default:
          check(!u_dut.iq_write_s14, $sformatf(
                "channel %0d: write-back of field %p not expected",
                carriers[item.index].channel,
                seen.iq.field
                ));
        endcase
      if (item.silent)
        check(!u_dut.union_write_s14, $sformatf(
              "channel %0d: union write at frame %0d position %0d",
              carriers[item.index].channel,
              item.frame,
              item.position
              ));
    end else if (rst_n) begin
      check(!u_dut.iq_write_s14, "write-back outside a frame pass");
    end
    if (flag_queue.size() > 0 && flag_queue[0].cycle == cycle) begin
      flag_expect_t item;
      item = flag_queue.pop_front();
      if (item.check_window)
        check(flags.class_window == item.window && flags.coast == item.coast, $sformatf(
              "channel %0d: window %0d coast %0d at position %0d, expected %0d %0d",
              carriers[item.index].channel,
              flags.class_window,
              flags.coast,
              flags.frame_position,
              item.window,
              item.coast
              ));
      else check(!flags.coast, "coast flag outside a blind payload");
    end
  end

  // Take the verdicts of the blind carriers from the class events
  always @(posedge clk) begin
    if (rst_n && class_event.valid) begin
      int index;
      index = index_of(class_event.channel);
      models[index].pending = 1'b1;
      models[index].pending_winner = !class_event.ambiguous;
      // Only the loud window of the held carrier fails the level ceiling
      models[index].held = class_event.ambiguous && models[index].class_known;
      tracks[index].verdict_held = models[index].held;
      tracks[index].verdict_low = {!class_event.ambiguous, 2'(class_event.constellation)};
      if (models[index].held) held_frames++;
      $display("channel %0d: verdict %0d ambiguous %0d", class_event.channel,
               class_event.constellation, class_event.ambiguous);
    end
  end

  function automatic void add_carrier(input int index, input int channel, input case_e kind,
                                      input constellation_mode_e mode);
    carriers[index] = '{
        channel: channel,
        turns: (kind == NONZERO_STEP) ? 1 : 0,
        held_frame: -1,
        kind: kind,
        mode: mode,
        hierarchical: (kind == PHASE_UNLOCKED),
        iq_enable: 1'b1,
        iq_rate: (kind == RATE) ? 3 : (kind == SUM_LIMITED) ? 1 : 0
    };
  endfunction

  // Increments each corrector carrier must write in frames 3 and 4
  function automatic int planned_increments(input case_e kind);
    unique case (kind)
      CLEAN, RATE, INCREMENT_LIMITED, SUM_LIMITED, LOCK_IGNORED: return 2;
      STEP_ONLY, ENABLE_OFF, HELD, NONZERO_STEP: return 0;
      default: return 1;
    endcase
  endfunction

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    steps_seen = 0;
    steps_expected = 0;
    first_applies = 0;
    reestimate_applies = 0;
    handoffs_seen = 0;
    zero_handoffs = 0;
    estimator_writes = 0;
    merged_writes = 0;
    verdict_checks = 0;
    increments_seen = 0;
    holds_met = 0;
    field_writes = 0;
    saturated_sums = 0;
    limited_increments = 0;
    held_frames = 0;
    // Turn three carriers without the corrector by 90, 270 and 0 degrees, each held at one resolve
    carriers[0] = '{
        channel: 3,
        turns: 1,
        held_frame: 1,
        kind: STEP_ONLY,
        mode: MODE_QPSK,
        hierarchical: 1'b0,
        iq_enable: 1'b0,
        iq_rate: 0
    };
    carriers[1] = '{
        channel: 7,
        turns: 3,
        held_frame: 2,
        kind: STEP_ONLY,
        mode: MODE_QPSK,
        hierarchical: 1'b0,
        iq_enable: 1'b0,
        iq_rate: 0
    };
    carriers[2] = '{
        channel: 11,
        turns: 0,
        held_frame: 1,
        kind: STEP_ONLY,
        mode: MODE_QPSK,
        hierarchical: 1'b0,
        iq_enable: 1'b0,
        iq_rate: 0
    };
    add_carrier(3, 20, CLEAN, MODE_QPSK);
    add_carrier(4, 21, RATE, MODE_QPSK);
    add_carrier(5, 22, INCREMENT_LIMITED, MODE_QPSK);
    add_carrier(6, 23, SUM_LIMITED, MODE_QPSK);
    add_carrier(7, 24, ENABLE_OFF, MODE_QPSK);
    add_carrier(8, 25, IQ_HOLD, MODE_QPSK);
    add_carrier(9, 26, LOOP_HOLD_WINDOW, MODE_QPSK);
    add_carrier(10, 27, LOOP_HOLD_SUM, MODE_QPSK);
    add_carrier(11, 28, PHASE_UNLOCKED, MODE_16QAM);
    add_carrier(12, 29, LOCK_IGNORED, MODE_64QAM);
    add_carrier(13, 30, BLIND, MODE_BLIND);
    add_carrier(14, 31, HELD, MODE_BLIND);
    add_carrier(15, 32, MISSED_BLOCK, MODE_QPSK);
    add_carrier(16, 33, NONZERO_STEP, MODE_QPSK);
    add_carrier(17, 34, DECISION_HOLD, MODE_QPSK);
    for (int k = 0; k < CHANNEL_COUNT; k++) begin
      models[k] = '{default: 0};
      tracks[k] = '{default: 0};
      tracks[k].handoff_frame = -1;
      increments_expected[k] = 0;
      increments_written[k] = 0;
      drops[k] = 0;
    end
    rst_n = 1'b0;
    pass_in = '0;
    signs_in = '0;
    settled_in = 1'b0;
    clear = '0;
    for (int k = 0; k < PASS_DELAY; k++) begin
      delay_line[k] = '0;
    end
    for (int k = 0; k < SIGNS_DELAY; k++) begin
      signs_line[k] = '0;
    end
    for (int k = 0; k < SETTLED_DELAY; k++) begin
      settled_line[k] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_frame_step: waiting %0d cycles for the bank sweep", SWEEP_HOLD_CYCLES);
    repeat (SWEEP_HOLD_CYCLES) @(posedge clk);

    // Issue the carriers in turn, one idle cycle per round
    $display("tb_frame_step: lock, hand off in frame 1, adapt in frames 2 to 4 of %0d carriers",
             CHANNEL_COUNT);
    for (
        int symbol = 0; symbol < (FRAMES - 1) * FRAME_LENGTH + RESOLVE_POSITION + 4; symbol++
    ) begin
      for (int index = 0; index < CHANNEL_COUNT; index++) begin
        send(index, symbol);
      end
      pass_in <= '0;
      signs_in <= '0;
      settled_in <= 1'b0;
      @(posedge clk);
      if (symbol % FRAME_LENGTH == 0 && symbol > 0) begin
        $display("tb_frame_step: frame %0d begins at cycle %0d, %0d checks, %0d failed",
                 symbol / FRAME_LENGTH, cycle, checks, errors);
      end
    end
    repeat (UNION_DELAY + 4) @(posedge clk);

    check(update_queue.size() == 0, $sformatf("%0d update writes never came", update_queue.size()));
    check(steps_seen == steps_expected && steps_expected == 10, $sformatf(
          "%0d step writes, expected %0d of 10 planned", steps_seen, steps_expected));
    check(holds_met == 2, $sformatf("%0d held resolves with a step, expected 2", holds_met));
    check(handoff_queue.size() == 0, $sformatf("%0d handoffs never came", handoff_queue.size()));
    check(first_applies == CHANNEL_COUNT, $sformatf(
          "%0d first handoff applies, expected %0d", first_applies, CHANNEL_COUNT));
    check(reestimate_applies == 2 * CHANNEL_COUNT, $sformatf(
          "%0d re-estimate applies, expected %0d", reestimate_applies, 2 * CHANNEL_COUNT));
    check(handoffs_seen == 3 * CHANNEL_COUNT && zero_handoffs > 2 * CHANNEL_COUNT, $sformatf(
          "%0d handoffs, %0d of them zero, expected %0d",
          handoffs_seen,
          zero_handoffs,
          3 * CHANNEL_COUNT
          ));
    check(merged_writes > 0 && verdict_checks > 0, $sformatf(
          "%0d merged writes, %0d verdict checks", merged_writes, verdict_checks));
    for (int k = 0; k < CHANNEL_COUNT; k++) begin
      $display("channel %0d: %s, %0d increments, %0d drops", carriers[k].channel,
               carriers[k].kind.name(), increments_written[k], drops[k]);
      // The handoff at position 36 of frame 1 leaves frames 2 to 4 armed
      check(tracks[k].handoff_frame == 1 && tracks[k].armed_frames == FRAMES - 2, $sformatf(
            "channel %0d: handoff in frame %0d and %0d armed frames, expected frame 1 and %0d",
            carriers[k].channel,
            tracks[k].handoff_frame,
            tracks[k].armed_frames,
            FRAMES - 2
            ));
      check(increments_expected[k] == planned_increments(carriers[k].kind
            ) && increments_written[k] == increments_expected[k], $sformatf(
            "channel %0d: %0d increments written, %0d expected by the reference, %0d planned",
            carriers[k].channel,
            increments_written[k],
            increments_expected[k],
            planned_increments(
                carriers[k].kind
            )
            ));
    end
    check(saturated_sums > 0, "no sum reached its limit");
    check(limited_increments >= 4, $sformatf("%0d limited increments", limited_increments));
    check(held_frames == 1, $sformatf("%0d held frames, expected 1", held_frames));
    $display(
        "tb_frame_step: %0d step writes, %0d first and %0d re-estimate applies, %0d increments",
        steps_seen, first_applies, reestimate_applies, increments_seen);
    $display("tb_frame_step: %0d handoffs, %0d of them zero", handoffs_seen, zero_handoffs);
    $display("tb_frame_step: %0d estimator writes, %0d merged, %0d verdict checks",
             estimator_writes, merged_writes, verdict_checks);
    $display("tb_frame_step: %0d field writes, %0d passes at the sum limit", field_writes,
             saturated_sums);
    $display("tb_frame_step: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
