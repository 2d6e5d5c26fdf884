// Classifier smoke testbench
module tb_classifier_smoke;
  import jd_pkg::*;
  import tb_frame_pkg::constellation_point;

  localparam int CHANNELS = 8;
  localparam int FRAMES = 4;
  localparam int WINDOW = 128;
  localparam int WRITE_DELAY = 4;
  localparam int CHECK = WRITE_DELAY - 1;
  localparam int NOISE = 150;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int RANDOM_VERDICTS = 4000;
  localparam int SUM_MAX = 31 * 128;
  localparam int SQUARE_MAX = 31 * 31 * 128;

  // First square sums that fail the ceilings, from the classifier chapter
  localparam int QUIET_BOUND[4] = '{33280, 16640, 16640, 4928};
  localparam int LEVEL_BOUND = 23296;
  localparam int QUIET_SUM_MAX = 300;
  localparam real PI = 3.14159265358979;

  // Transmitted constellation and residual phase of each channel. Channel 6 sits
  // 9 degrees clockwise, where every candidate's error is negative, and channel 7
  // changes between 16-QAM and 64-QAM every frame.
  localparam int SENT[CHANNELS] = '{0, 1, 2, 3, 2, 0, 0, 2};
  localparam real RESIDUAL_DEGREES[CHANNELS] = '{0.0, 0.0, 0.0, 0.0, 0.0, -20.0, -9.0, 0.0};
  localparam int AMBIGUOUS_CHANNEL = 6;
  localparam int CHANGING_CHANNEL = 7;

  typedef struct {
    int total[4];
    int energy[4];
  } sums_t;

  typedef struct {
    bit valid;
    int channel;
    bit winner;
    int constellation;
    bit change;
  } verdict_t;

  logic clk;
  logic rst_n;
  rotated_pass_t pass_s10;
  logic window_s10;
  logic first_s10;
  logic verdict_s10;
  constellation_e kept_s10;
  logic known_s10;
  union_classifier_t bank_s10;
  logic bank_write_s14;
  union_classifier_t bank_data_s14;
  class_event_t class_event;

  jd_classifier u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .derotator_class_pass_s10(pass_s10),
      .frame_class_window_s10  (window_s10),
      .frame_class_first_s10   (first_s10),
      .frame_class_verdict_s10 (verdict_s10),
      .frame_class_kept_s10    (kept_s10),
      .frame_class_known_s10   (known_s10),
      .bank_class_data_s10     (bank_s10),
      .class_bank_write_s14    (bank_write_s14),
      .class_bank_data_s14     (bank_data_s14),
      .class_regs_event_s14    (class_event)
  );

  union_classifier_t bank[CHANNELS];
  sums_t model[CHANNELS];
  int kept[CHANNELS];
  bit known[CHANNELS];
  int position[CHANNELS];
  int frames_done[CHANNELS];
  sums_t expected_sums[WRITE_DELAY+1];
  bit expected_window[WRITE_DELAY+1];
  int expected_channel[WRITE_DELAY+1];
  verdict_t expected_verdict[WRITE_DELAY+1];
  int log_table[64];
  int errors;
  int writes_checked;
  int events_checked;
  int ambiguous;
  int changes;
  int random_checked;
  int random_ties;
  int random_confirmed;
  sums_t directed[$];
  bit directed_winner[$];
  int cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string text);
    errors++;
    $display("error: %s", text);
  endtask

  // Reference arithmetic, written from the classifier chapter
  function automatic int floor_shift(longint value, int shift);
    return int'(value >>> shift);
  endfunction

  function automatic int sgn(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic void decide(input int k, input int i, input int q, output int di,
                                 output int dq);
    int a;
    int b;
    int level_i;
    int level_q;
    a = (i < 0) ? -i : i;
    b = (q < 0) ? -q : q;
    case (k)
      0: begin
        level_i = 2896;
        level_q = 2896;
      end
      1: begin
        if (128 * b < 53 * a) begin
          level_i = 4096;
          level_q = 0;
        end else if (128 * a < 53 * b) begin
          level_i = 0;
          level_q = 4096;
        end else begin
          level_i = 2896;
          level_q = 2896;
        end
      end
      2: begin
        level_i = (a < 2591) ? 1295 : 3886;
        level_q = (b < 2591) ? 1295 : 3886;
      end
      default: begin
        level_i = (a < 1264) ? 632 : (a < 2528) ? 1896 : (a < 3792) ? 3160 : 4424;
        level_q = (b < 1264) ? 632 : (b < 2528) ? 1896 : (b < 3792) ? 3160 : 4424;
      end
    endcase
    di = (i < 0) ? -level_i : level_i;
    dq = (q < 0) ? -level_q : level_q;
  endfunction

  function automatic int error_of(int k, int i, int q);
    int turned_i;
    int turned_q;
    int di;
    int dq;
    int numerator;
    turned_i = clamp(floor_shift(longint'(4074) * i - longint'(428) * q + 2048, 12), -32768, 32767);
    turned_q = clamp(floor_shift(longint'(428) * i + longint'(4074) * q + 2048, 12), -32768, 32767);
    decide(k, turned_i, turned_q, di, dq);
    numerator = sgn(turned_i) * (turned_q - dq) - sgn(turned_q) * (turned_i - di);
    return clamp(floor_shift(numerator + 64, 7), -31, 31);
  endfunction

  function automatic int log_value(int value);
    int exponent;
    int mantissa;
    exponent = 0;
    for (int b = 0; b < 31; b++) if ((value >> b) & 1) exponent = b;
    mantissa = (int'((longint'(value) << 6) >> exponent)) & 63;
    return 256 * exponent + log_table[mantissa];
  endfunction

  function automatic verdict_t score(sums_t sums, int channel_kept, bit channel_known);
    verdict_t result;
    int best;
    int best_score;
    int value;
    best = -1;
    best_score = 0;
    for (int k = 0; k < 4; k++) begin
      if (sums.total[k] > 0) begin
        value = 2 * log_value(sums.total[k]) - log_value(sums.energy[k]) - 64 * k;
        if (best < 0 || value > best_score) begin
          best = k;
          best_score = value;
        end
      end
    end
    result.valid = 1'b1;
    result.winner = (best >= 0) && (sums.energy[best] < QUIET_BOUND[best])
        && (sums.energy[1] < LEVEL_BOUND);
    result.constellation = result.winner ? best : channel_kept;
    result.change = result.winner && channel_known && (best != channel_kept);
    return result;
  endfunction

  function automatic int sent_of(int channel);
    if (channel == CHANGING_CHANNEL) return (frames_done[channel] % 2 == 0) ? 2 : 3;
    return SENT[channel];
  endfunction

  // Draw sums whose scores lie near each other's margin, with exact ties now and then
  function automatic sums_t random_sums();
    sums_t sums;
    real base;
    real target;
    int pair;
    int scale;
    int limit;
    int low;

    // Keep half of the draws under the ceilings, so that their winners show
    limit = $urandom_range(1) ? QUIET_SUM_MAX : SUM_MAX;
    sums.total[0] = $urandom_range(1, limit);
    low = (sums.total[0] * sums.total[0] + 127) / 128;
    sums.energy[0] = $urandom_range(low, (limit == SUM_MAX) ? SQUARE_MAX : low * 16);
    base = real'(sums.total[0]) * real'(sums.total[0]) / real'(sums.energy[0]);
    for (int k = 1; k < 4; k++) begin
      target = base * $pow(2.0, 0.25 * k) * (0.95 + 0.1 * (real'($urandom_range(1000)) / 1000.0));
      sums.total[k] = $urandom_range(1, limit);
      sums.energy[k] =
          clamp($rtoi(real'(sums.total[k]) * real'(sums.total[k]) / target + 0.5), 1, SQUARE_MAX);
    end
    for (int k = 0; k < 4; k++) begin
      if ($urandom_range(5) == 0) sums.total[k] = -int'($urandom_range(0, SUM_MAX));
    end

    // Mantissas 1 and 7 differ by 32 in the table, which cancels one step of margin
    if ($urandom_range(7) == 0) begin
      pair = $urandom_range(2);
      scale = $urandom_range(5);
      sums.total[pair] = 65 << scale;
      sums.total[pair+1] = 71 << scale;
      sums.energy[pair+1] = sums.energy[pair];
      random_ties++;
    end
    return sums;
  endfunction

  // Add one directed verdict with the outcome the chapter gives it
  function automatic void add_directed(int total[4], int energy[4], bit winner);
    sums_t sums;
    sums.total  = total;
    sums.energy = energy;
    directed.push_back(sums);
    directed_winner.push_back(winner);
  endfunction

  // Place every candidate on both sides of its ceiling and of the level ceiling
  function automatic void build_directed();
    int total [4];
    int energy[4];
    for (int w = 0; w < 4; w++) begin
      for (int side = 0; side < 2; side++) begin
        for (int level_side = 0; level_side < 2; level_side++) begin
          if (w == 1 && level_side == 1) continue;
          total = '{-7, -7, -7, -7};
          energy = '{900, 900, 900, 900};
          total[w] = 200;
          energy[w] = QUIET_BOUND[w] - 1 + side;
          if (w != 1) energy[1] = LEVEL_BOUND - 1 + level_side;
          add_directed(total, energy, side == 0 && level_side == 0);
        end
      end
    end

    // Reject a winner whose log square sum reaches 4,096 or more
    total  = '{2900, -7, -7, -7};
    energy = '{70000, 900, 900, 900};
    add_directed(total, energy, 1'b0);

    // Tie of 16-QAM and 64-QAM: the lower order wins above its ceiling
    total  = '{-5, -5, 456, 210};
    energy = '{1000, 20000, 16640, 3000};
    add_directed(total, energy, 1'b0);
    total = '{-5, -5, -5, 210};
    add_directed(total, energy, 1'b1);
  endfunction

  // Draw a symbol of the channel's constellation with its residual phase
  function automatic complex_t symbol_of(int channel);
    real i;
    real q;
    real angle;
    real level;
    int label;
    complex_t symbol;
    label = int'($urandom % 64);
    constellation_point(sent_of(channel), label, i, q, level);
    angle = RESIDUAL_DEGREES[channel] * PI / 180.0;
    symbol.i = signal_t'($rtoi(4096.0 * level * (i * $cos(angle) - q * $sin(angle))) +
                         int'($urandom % (2 * NOISE + 1)) - NOISE);
    symbol.q = signal_t'($rtoi(4096.0 * level * (i * $sin(angle) + q * $cos(angle))) +
                         int'($urandom % (2 * NOISE + 1)) - NOISE);
    return symbol;
  endfunction

  // Drive one pass per cycle, channels in turn with idle cycles between
  initial begin
    int channel;
    complex_t symbol;
    sums_t next;
    verdict_t verdict;
    int e;
    bit busy;
    int drain;

    errors = 0;
    writes_checked = 0;
    events_checked = 0;
    ambiguous = 0;
    changes = 0;
    for (int m = 0; m < 64; m++)
    log_table[m] = $rtoi($floor(256.0 * $ln(1.0 + m / 64.0) / $ln(2.0) + 0.5));
    for (int c = 0; c < CHANNELS; c++) begin
      kept[c] = 0;
      known[c] = 1'b0;
      position[c] = 0;
      frames_done[c] = 0;
    end
    for (int d = 0; d <= WRITE_DELAY; d++) begin
      expected_window[d] = 1'b0;
      expected_verdict[d].valid = 1'b0;
    end

    rst_n = 1'b0;
    pass_s10 = '0;
    window_s10 = 1'b0;
    first_s10 = 1'b0;
    verdict_s10 = 1'b0;
    kept_s10 = CONST_QPSK;
    known_s10 = 1'b0;
    bank_s10 = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("classifier smoke: %0d channels, %0d frames each", CHANNELS, FRAMES);

    channel = 0;
    cycle = 0;
    busy = 1'b1;
    drain = CHECK + 1;
    while ((busy || drain > 0) && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      cycle++;

      // Shift the expected writes toward stage 14
      for (int d = CHECK; d > 0; d--) begin
        expected_window[d] = expected_window[d-1];
        expected_sums[d] = expected_sums[d-1];
        expected_channel[d] = expected_channel[d-1];
        expected_verdict[d] = expected_verdict[d-1];
      end
      expected_window[0] = 1'b0;
      expected_verdict[0].valid = 1'b0;

      pass_s10 = '0;
      window_s10 = 1'b0;
      first_s10 = 1'b0;
      verdict_s10 = 1'b0;

      // Leave a cycle idle now and then
      if (($urandom % 8) != 0 && frames_done[channel] < FRAMES) begin
        symbol = symbol_of(channel);
        pass_s10.valid = 1'b1;
        pass_s10.strobe = 1'b1;
        pass_s10.channel = channel_t'(channel);
        pass_s10.symbol = symbol;
        kept_s10 = constellation_e'(kept[channel]);
        known_s10 = known[channel];
        bank_s10 = bank[channel];

        if (position[channel] < WINDOW) begin
          window_s10 = 1'b1;
          first_s10 = (position[channel] == 0);
          next = model[channel];
          for (int k = 0; k < 4; k++) begin
            e = error_of(k, symbol.i, symbol.q);
            if (position[channel] == 0) begin
              next.total[k]  = 0;
              next.energy[k] = 0;
            end
            next.total[k] += e;
            next.energy[k] += e * e;
          end
          model[channel] = next;
          expected_window[0] = 1'b1;
          expected_sums[0] = next;
          expected_channel[0] = channel;
          position[channel]++;
        end else begin
          verdict_s10 = 1'b1;
          verdict = score(model[channel], kept[channel], known[channel]);
          verdict.channel = channel;
          expected_verdict[0] = verdict;
          if (verdict.winner != (channel != AMBIGUOUS_CHANNEL))
            fail($sformatf("channel %0d: the reference gives winner %0d", channel, verdict.winner));
          if (RESIDUAL_DEGREES[channel] == 0.0 && verdict.constellation != sent_of(channel))
            fail($sformatf(
                 "channel %0d: sent %0d, reference verdict %0d",
                 channel,
                 sent_of(
                     channel
                 ),
                 verdict.constellation
                 ));
          if (verdict.change) changes++;
          expected_channel[0] = channel;
          if (verdict.winner) begin
            kept[channel]  = verdict.constellation;
            known[channel] = 1'b1;
          end
          position[channel] = 0;
          frames_done[channel]++;
        end
      end

      // Check the union write and the event of the pass four cycles back
      @(posedge clk);
      #1;
      if (expected_window[CHECK]) begin
        writes_checked++;
        if (!bank_write_s14) fail($sformatf("cycle %0d: window pass wrote no sums", cycle));
        for (int k = 0; k < 4; k++) begin
          if (int'(bank_data_s14.sums[k].error_sum) != expected_sums[CHECK].total[k]
              || int'(bank_data_s14.sums[k].square_sum) != expected_sums[CHECK].energy[k])
            fail($sformatf(
                 "cycle %0d: channel %0d candidate %0d sums %0d %0d, expected %0d %0d",
                 cycle,
                 expected_channel[CHECK],
                 k,
                 bank_data_s14.sums[k].error_sum,
                 bank_data_s14.sums[k].square_sum,
                 expected_sums[CHECK].total[k],
                 expected_sums[CHECK].energy[k]
                 ));
        end
      end else if (expected_verdict[CHECK].valid) begin
        events_checked++;
        verdict = expected_verdict[CHECK];
        if (!class_event.valid || int'(class_event.channel) != verdict.channel
            || class_event.ambiguous != !verdict.winner
            || int'(class_event.constellation) != verdict.constellation
            || class_event.change != verdict.change)
          fail($sformatf(
               "cycle %0d: event %p, expected channel %0d winner %0d constellation %0d change %0d",
               cycle,
               class_event,
               verdict.channel,
               verdict.winner,
               verdict.constellation,
               verdict.change
               ));
        if (!bank_write_s14 || bank_data_s14.verdict.winner != verdict.winner
            || int'(bank_data_s14.verdict.constellation) != verdict.constellation)
          fail($sformatf("cycle %0d: verdict word %p", cycle, bank_data_s14.verdict));
        if (!verdict.winner) ambiguous++;
        $display("cycle %0d: channel %0d verdict %s %0d", cycle, verdict.channel,
                 verdict.winner ? "winner" : "ambiguous", verdict.constellation);
      end else if (bank_write_s14 || class_event.valid) begin
        fail($sformatf("cycle %0d: write or event without a pass", cycle));
      end
      if (bank_write_s14) bank[expected_channel[CHECK]] = bank_data_s14;

      channel = (channel + 1) % CHANNELS;
      busy = 1'b0;
      for (int c = 0; c < CHANNELS; c++) if (frames_done[c] < FRAMES) busy = 1'b1;
      if (!busy) drain--;
    end

    // Score random sums on verdict passes in consecutive cycles
    build_directed();
    $display("classifier smoke: %0d directed verdicts at the ceilings, then %0d on random sums",
             directed.size(), RANDOM_VERDICTS - directed.size());
    random_checked = 0;
    random_ties = 0;
    random_confirmed = 0;
    for (int n = 0; n < RANDOM_VERDICTS + CHECK; n++) begin
      @(negedge clk);
      for (int d = CHECK; d > 0; d--) expected_verdict[d] = expected_verdict[d-1];
      expected_verdict[0].valid = 1'b0;
      pass_s10 = '0;
      window_s10 = 1'b0;
      first_s10 = 1'b0;
      verdict_s10 = 1'b0;
      if (n < RANDOM_VERDICTS) begin
        next = (n < directed.size()) ? directed[n] : random_sums();
        for (int k = 0; k < 4; k++) begin
          bank_s10.sums[k].error_sum  = CLASS_SUM_WIDTH'(next.total[k]);
          bank_s10.sums[k].square_sum = CLASS_SQUARE_WIDTH'(next.energy[k]);
        end
        kept_s10 = constellation_e'($urandom_range(3));
        known_s10 = 1'($urandom_range(1));
        pass_s10.valid = 1'b1;
        pass_s10.strobe = 1'b1;
        pass_s10.channel = channel_t'(n % CHANNELS);
        verdict_s10 = 1'b1;
        verdict = score(next, int'(kept_s10), known_s10);
        verdict.channel = n % CHANNELS;
        if (n < directed.size() && verdict.winner != directed_winner[n])
          fail($sformatf("directed verdict %0d: reference winner %0d", n, verdict.winner));
        if (verdict.winner) random_confirmed++;
        expected_verdict[0] = verdict;
      end
      @(posedge clk);
      #1;
      if (expected_verdict[CHECK].valid) begin
        random_checked++;
        verdict = expected_verdict[CHECK];
        if (!class_event.valid || int'(class_event.channel) != verdict.channel
            || class_event.ambiguous != !verdict.winner
            || int'(class_event.constellation) != verdict.constellation
            || class_event.change != verdict.change || !bank_write_s14
            || bank_data_s14.verdict.winner != verdict.winner
            || int'(bank_data_s14.verdict.constellation) != verdict.constellation)
          fail($sformatf(
               "random verdict %0d: event %p, expected winner %0d constellation %0d change %0d",
               n - CHECK,
               class_event,
               verdict.winner,
               verdict.constellation,
               verdict.change
               ));
      end else if (bank_write_s14 || class_event.valid) begin
        fail($sformatf("random verdict %0d: write or event without a pass", n - CHECK));
      end
    end
    $display("%0d verdicts checked, %0d confirmed, %0d with a forced tie", random_checked,
             random_confirmed, random_ties);
    if (random_checked != RANDOM_VERDICTS) fail("a random verdict is missing");

    repeat (WRITE_DELAY + 2) @(posedge clk);
    if (busy) fail("watchdog: the run did not finish");
    $display("%0d sum writes and %0d events checked, %0d ambiguous, %0d changes", writes_checked,
             events_checked, ambiguous, changes);
    if (events_checked != CHANNELS * FRAMES) fail("an event is missing");
    if (ambiguous != FRAMES || changes != FRAMES - 1) fail("ambiguous or change count differs");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
