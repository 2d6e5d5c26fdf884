// Constellation classifier testbench
module tb_classifier;
  import jd_pkg::*;

  localparam int WINDOW = 128;
  localparam int CANDIDATES = 4;
  localparam int CHANNELS = 4;
  localparam int LATENCY = 4;
  localparam int SUM_BITS = 13;
  localparam int SQUARE_BITS = 17;
  localparam int LANE_BITS = SUM_BITS + SQUARE_BITS;
  localparam int UNION_BITS = 120;
  localparam longint WATCHDOG_CYCLES = 400000;
  // 8PSK candidate and the first square sum above the level ceiling of the classifier chapter
  localparam int LEVEL_CANDIDATE = 1;
  localparam int LEVEL_SQUARE_LIMIT = 23296;
  localparam int CHANNEL_NUMBERS[CHANNELS] = '{0, 21, 42, 63};

  typedef enum int {
    PASS_IDLE,
    PASS_OTHER,
    PASS_WINDOW,
    PASS_VERDICT
  } pass_kind_e;

  // One window of the vector file
  typedef struct {
    int kept;
    int known;
    int winner;
    int constellation;
    int ambiguous;
    int change;
    int sums[CANDIDATES];
    int squares[CANDIDATES];
    int symbol_i[WINDOW];
    int symbol_q[WINDOW];
    int errors[WINDOW][CANDIDATES];
  } window_t;

  // A pass on its way to stage s14
  typedef struct {
    longint cycle;
    pass_kind_e kind;
    int channel;
    logic [UNION_BITS-1:0] union_word;
    int constellation;
    int ambiguous;
    int change;
  } expect_t;

  logic clk;
  logic rst_n;
  rotated_pass_t derotator_class_pass_s10;
  logic frame_class_window_s10;
  logic frame_class_first_s10;
  logic frame_class_verdict_s10;
  constellation_e frame_class_kept_s10;
  logic frame_class_known_s10;
  union_classifier_t bank_class_data_s10;
  logic class_bank_write_s14;
  union_classifier_t class_bank_data_s14;
  class_event_t class_regs_event_s14;

  jd_classifier u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .derotator_class_pass_s10(derotator_class_pass_s10),
      .frame_class_window_s10  (frame_class_window_s10),
      .frame_class_first_s10   (frame_class_first_s10),
      .frame_class_verdict_s10 (frame_class_verdict_s10),
      .frame_class_kept_s10    (frame_class_kept_s10),
      .frame_class_known_s10   (frame_class_known_s10),
      .bank_class_data_s10     (bank_class_data_s10),
      .class_bank_write_s14    (class_bank_write_s14),
      .class_bank_data_s14     (class_bank_data_s14),
      .class_regs_event_s14    (class_regs_event_s14)
  );

  `include "tb_classifier_coverage.svh"

  initial clk = 1'b0;
  always #1 clk = ~clk;

  window_t windows[$];
  expect_t in_flight[$];
  logic [UNION_BITS-1:0] union_store[64];
  int next_window[CHANNELS];
  int symbol_index[CHANNELS];
  int other_left[CHANNELS];
  longint last_issue[CHANNELS];
  int running_sums[CHANNELS][CANDIDATES];
  int running_squares[CHANNELS][CANDIDATES];
  int channel_windows[CHANNELS][$];
  longint cycle = 0;
  int errors = 0;
  int writes_checked = 0;
  int events_checked = 0;
  int winners_seen[5];
  int changes_seen = 0;
  int held_seen = 0;
  int issued_channel = -1;
  int stage_channel[LATENCY+1] = '{default: -1};

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // Read the windows of the vector file
  task automatic read_vectors(input string name);
    int file;
    int count;
    string line;
    string kind;
    window_t window;
    int n;
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "TEST FAILED: cannot read %s", name);
    n = -1;
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "F") begin
        if (n >= 0) windows.push_back(window);
        count = $sscanf(
            line,
            "F %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            window.kept,
            window.known,
            window.winner,
            window.constellation,
            window.ambiguous,
            window.change,
            window.sums[0],
            window.sums[1],
            window.sums[2],
            window.sums[3],
            window.squares[0],
            window.squares[1],
            window.squares[2],
            window.squares[3]
        );
        if (count != 14) $fatal(1, "TEST FAILED: cannot parse %s", line);
        n = 0;
      end else if (line[0] == "S") begin
        if (n < 0 || n >= WINDOW) $fatal(1, "TEST FAILED: symbol line out of place: %s", line);
        count = $sscanf(
            line,
            "S %d %d %d %d %d %d",
            window.symbol_i[n],
            window.symbol_q[n],
            window.errors[n][0],
            window.errors[n][1],
            window.errors[n][2],
            window.errors[n][3]
        );
        if (count != 6) $fatal(1, "TEST FAILED: cannot parse %s", line);
        n++;
      end else begin
        $fatal(1, "TEST FAILED: cannot parse %s", line);
      end
    end
    if (n == WINDOW) windows.push_back(window);
    else if (n >= 0) $fatal(1, "TEST FAILED: the last window of %s is short", name);
    $fclose(file);
  endtask

  // Union word of running sums, one lane of sum over square per candidate
  function automatic logic [UNION_BITS-1:0] sums_word(input int sums[CANDIDATES],
                                                      input int squares[CANDIDATES]);
    logic [UNION_BITS-1:0] word;
    word = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      word[LANE_BITS*k+:SQUARE_BITS] = SQUARE_BITS'(squares[k]);
      word[LANE_BITS*k+SQUARE_BITS+:SUM_BITS] = SUM_BITS'(sums[k]);
    end
    return word;
  endfunction

  // A window without a winner is held when it fails the level ceiling and the class is known
  function automatic logic [UNION_BITS-1:0] verdict_word(input window_t window);
    logic [UNION_BITS-1:0] word;
    word = '0;
    word[1:0] = 2'(window.constellation);
    word[2] = window.winner >= 0;
    word[UNION_BITS-1] = window.winner < 0 && window.known != 0
        && window.squares[LEVEL_CANDIDATE] >= LEVEL_SQUARE_LIMIT;
    if (word[UNION_BITS-1]) held_seen++;
    return word;
  endfunction

  // Random junk in every field the classifier does not read
  function automatic rotated_pass_t make_pass(input int channel, input int symbol_i,
                                              input int symbol_q);
    rotated_pass_t pass;
    pass = rotated_pass_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    pass.valid = 1'b1;
    pass.drain = 1'b0;
    pass.strobe = 1'b1;
    pass.channel = channel_t'(channel);
    pass.configuration.constellation_mode = MODE_BLIND;
    pass.symbol.i = signal_t'(symbol_i);
    pass.symbol.q = signal_t'(symbol_q);
    return pass;
  endfunction

  // Choose the next pass of a channel and what it must give four cycles later
  function automatic expect_t next_pass(input int lane, output rotated_pass_t pass,
                                        output logic window, output logic first,
                                        output logic verdict, output int kept, output logic known);
    expect_t item;
    window_t current;
    int channel;
    int n;
    channel = CHANNEL_NUMBERS[lane];
    current = windows[channel_windows[lane][next_window[lane]]];
    item.cycle = cycle;
    item.channel = channel;
    window = 1'b0;
    first = 1'b0;
    verdict = 1'b0;
    kept = $urandom_range(3);
    known = 1'($urandom_range(1));
    if (other_left[lane] > 0) begin
      other_left[lane]--;
      item.kind = PASS_OTHER;
      pass = make_pass(channel, $urandom_range(65535) - 32768, $urandom_range(65535) - 32768);
      return item;
    end
    n = symbol_index[lane];
    if (n < WINDOW) begin
      item.kind = PASS_WINDOW;
      window = 1'b1;
      first = n == 0;
      for (int k = 0; k < CANDIDATES; k++) begin
        if (n == 0) begin
          running_sums[lane][k] = 0;
          running_squares[lane][k] = 0;
        end
        running_sums[lane][k] += current.errors[n][k];
        running_squares[lane][k] += current.errors[n][k] * current.errors[n][k];
      end
      item.union_word = sums_word(running_sums[lane], running_squares[lane]);
      pass = make_pass(channel, current.symbol_i[n], current.symbol_q[n]);
      symbol_index[lane]++;
      return item;
    end

    // Verdict pass, after a check that the vector file adds up
    for (int k = 0; k < CANDIDATES; k++) begin
      if (running_sums[lane][k] != current.sums[k] || running_squares[lane][k] != current.squares[k])
        $fatal(
            1,
            "TEST FAILED: window %0d of the vector file does not add up",
            channel_windows[lane][next_window[lane]]
        );
    end
    item.kind = PASS_VERDICT;
    verdict = 1'b1;
    kept = current.kept;
    known = 1'(current.known);
    item.union_word = verdict_word(current);
    item.constellation = current.constellation;
    item.ambiguous = current.ambiguous;
    item.change = current.change;
    winners_seen[current.winner<0?4 : current.winner]++;
    cover_verdict(current);
    changes_seen += current.change;
    pass = make_pass(channel, $urandom_range(65535) - 32768, $urandom_range(65535) - 32768);
    symbol_index[lane] = 0;
    next_window[lane]++;
    other_left[lane] = $urandom_range(3);
    return item;
  endfunction

  function automatic bit lane_done(input int lane);
    return next_window[lane] >= channel_windows[lane].size();
  endfunction

  // Drive one pass or an idle cycle, at least four cycles apart per channel
  task automatic drive_cycle();
    rotated_pass_t pass;
    logic window;
    logic first;
    logic verdict;
    int kept;
    logic known;
    int lane;
    int candidates[$];
    expect_t item;
    for (int l = 0; l < CHANNELS; l++) begin
      if (!lane_done(l) && cycle - last_issue[l] >= 4) candidates.push_back(l);
    end
    frame_class_window_s10 <= 1'b0;
    frame_class_first_s10 <= 1'b0;
    frame_class_verdict_s10 <= 1'b0;
    frame_class_kept_s10 <= constellation_e'($urandom_range(3));
    frame_class_known_s10 <= 1'($urandom_range(1));
    derotator_class_pass_s10 <= make_pass(
        $urandom_range(63), $urandom_range(65535) - 32768, $urandom_range(65535) - 32768
    );
    derotator_class_pass_s10.valid <= 1'b0;
    issued_channel <= -1;
    if (candidates.size() == 0 || $urandom_range(9) == 0) return;
    lane = candidates[$urandom_range(candidates.size()-1)];
    item = next_pass(lane, pass, window, first, verdict, kept, known);
    last_issue[lane] = cycle;
    issued_channel <= CHANNEL_NUMBERS[lane];
    derotator_class_pass_s10 <= pass;
    frame_class_window_s10 <= window;
    frame_class_first_s10 <= first;
    frame_class_verdict_s10 <= verdict;
    frame_class_kept_s10 <= constellation_e'(kept);
    frame_class_known_s10 <= known;
    in_flight.push_back(item);
  endtask

  // Give the bank word of the pass now at s10, with the write of this cycle forwarded
  always @* begin
    bank_class_data_s10 = union_classifier_t'(union_store[derotator_class_pass_s10.channel]);
    if (class_bank_write_s14 === 1'b1 && stage_channel[LATENCY] == int'(derotator_class_pass_s10.channel))
      bank_class_data_s10 = class_bank_data_s14;
  end

  // Keep the channel of each stage and the bank words the classifier writes
  always @(posedge clk) begin
    if (class_bank_write_s14 === 1'b1 && stage_channel[LATENCY] >= 0)
      union_store[stage_channel[LATENCY]] <= UNION_BITS'(class_bank_data_s14);
    stage_channel[1] <= issued_channel;
    for (int s = LATENCY; s > 1; s--) stage_channel[s] <= stage_channel[s-1];
  end

  // Check the writes and events of the pass issued four cycles ago
  task automatic check_outputs();
    expect_t item;
    bit due;
    logic [UNION_BITS-1:0] written;
    due = in_flight.size() > 0 && in_flight[0].cycle == cycle - longint'(LATENCY);
    if (due) item = in_flight.pop_front();
    else item.kind = PASS_IDLE;
    written = UNION_BITS'(class_bank_data_s14);
    if ($isunknown(class_bank_write_s14) || $isunknown(class_regs_event_s14.valid))
      fail("write or event strobe unknown");
    if (item.kind == PASS_WINDOW || item.kind == PASS_VERDICT) begin
      if (class_bank_write_s14 !== 1'b1)
        fail($sformatf("channel %0d: no union write four cycles after its pass", item.channel));
      else if (written !== item.union_word)
        fail(
            $sformatf(
            "channel %0d: union write %030x, expected %030x", item.channel, written, item.union_word
            ));
      else writes_checked++;
    end else if (class_bank_write_s14 !== 1'b0) begin
      fail("union write without a window or verdict pass four cycles before");
    end
    if (item.kind == PASS_VERDICT) begin
      if (class_regs_event_s14.valid !== 1'b1)
        fail($sformatf("channel %0d: no class event", item.channel));
      else if (int'(class_regs_event_s14.channel) != item.channel
               || int'(class_regs_event_s14.constellation) != item.constellation
               || int'(class_regs_event_s14.ambiguous) != item.ambiguous
               || int'(class_regs_event_s14.change) != item.change)
        fail($sformatf(
             "channel %0d: event channel %0d constellation %0d ambiguous %0d change %0d, expected constellation %0d ambiguous %0d change %0d",
             item.channel,
             class_regs_event_s14.channel,
             class_regs_event_s14.constellation,
             class_regs_event_s14.ambiguous,
             class_regs_event_s14.change,
             item.constellation,
             item.ambiguous,
             item.change
             ));
      else events_checked++;
    end else if (class_regs_event_s14.valid !== 1'b0) begin
      fail("class event without a verdict pass four cycles before");
    end
  endtask

  initial begin
    string vector_file;
    if (!$value$plusargs("vectors=%s", vector_file)) vector_file = "dv/unit/classifier/vectors.txt";
    read_vectors(vector_file);
    $display("classifier: %0d windows read from %s", windows.size(), vector_file);
    if (windows.size() == 0) $fatal(1, "TEST FAILED: no window in %s", vector_file);

    // Deal the windows to the channels and fill the union with junk
    foreach (windows[i]) channel_windows[i%CHANNELS].push_back(i);
    for (int c = 0; c < 64; c++)
    union_store[c] = UNION_BITS'({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int l = 0; l < CHANNELS; l++) begin
      next_window[l]  = 0;
      symbol_index[l] = 0;
      other_left[l]   = $urandom_range(3);
      last_issue[l]   = -100;
    end
    foreach (winners_seen[i]) winners_seen[i] = 0;

    // Reset with no pass
    rst_n = 1'b0;
    frame_class_window_s10 = 1'b0;
    frame_class_first_s10 = 1'b0;
    frame_class_verdict_s10 = 1'b0;
    frame_class_kept_s10 = CONST_QPSK;
    frame_class_known_s10 = 1'b0;
    derotator_class_pass_s10 = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) begin
      @(negedge clk);
      if (class_bank_write_s14 !== 1'b0 || class_regs_event_s14.valid !== 1'b0)
        fail("write or event after reset without a pass");
    end

    // Run every window on its channel, driving at the rising edge and checking at the falling one
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      @(negedge clk);
      check_outputs();
      if (cycle % 10000 == 0)
        $display(
            "classifier: cycle %0d, %0d writes and %0d events checked",
            cycle,
            writes_checked,
            events_checked
        );
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: no end within %0d cycles", WATCHDOG_CYCLES));
        break;
      end
      if (in_flight.size() == 0 && lane_done(0) && lane_done(1) && lane_done(2) && lane_done(3))
        break;
    end
    repeat (LATENCY + 2) begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      @(negedge clk);
      check_outputs();
    end

    $display(
        "classifier: %0d union writes and %0d events checked, winners QPSK %0d, 8PSK %0d, 16-QAM %0d, 64-QAM %0d, none %0d, %0d changes",
        writes_checked, events_checked, winners_seen[0], winners_seen[1], winners_seen[2],
        winners_seen[3], winners_seen[4], changes_seen);
    $display("classifier: %0d held verdict words", held_seen);
    if (held_seen == 0) fail("no window was held");
    if (events_checked != windows.size())
      fail($sformatf("%0d events checked for %0d windows", events_checked, windows.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
