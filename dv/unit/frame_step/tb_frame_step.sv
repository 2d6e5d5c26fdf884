// Frame sync phase step testbench
module tb_frame_step;
  import jd_pkg::*;

  localparam int FRAME_LENGTH = 1476;
  localparam int PILOTS = 36;
  localparam int RESOLVE_POSITION = 32;
  localparam int STEP_DELAY = 13;
  localparam int PASS_DELAY = 10;
  localparam int AMPLITUDE = 2896;
  localparam int CHANNEL_COUNT = 3;
  localparam int FRAMES = 3;
  localparam int WATCHDOG_CYCLES = 40000;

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

  typedef struct {
    int channel;
    int turns;
    int held_frame;
  } carrier_t;

  typedef struct {
    int                cycle;
    phase_step_write_t write;
  } expect_t;

  logic clk;
  logic rst_n;
  symbol_pass_t pass_in;
  rotated_pass_t rotated_in;
  channel_clear_t clear;
  frame_flags_t flags;
  commit_request_t commit;
  phase_step_write_t step_write;
  freq_handoff_write_t handoff;
  frame_status_t status;

  carrier_t carriers[CHANNEL_COUNT];
  symbol_pass_t delay_line[PASS_DELAY];
  int sum_i[CHANNEL_COUNT];
  int sum_q[CHANNEL_COUNT];
  expect_t expect_queue[$];
  int cycle;
  int checks;
  int errors;
  int writes_seen;
  int holds_met;

  class_event_t class_event;

  jd_frame_sync u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timing_frame_pass_s0      (pass_in),
      .derotator_frame_pass_s10  (rotated_in),
      .ingress_ctx_clear         (clear),
      .frame_symbol_flags_s10    (flags),
      .frame_timing_hold_s10     (),
      .frame_ingress_commit_s10  (commit),
      .frame_derotator_step_s13  (step_write),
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
      if (errors <= 20) begin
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
  function automatic complex_t point(input int label, input int turns);
    int i;
    int q;
    int swap;
    i = label[0] ? -AMPLITUDE : AMPLITUDE;
    q = label[1] ? -AMPLITUDE : AMPLITUDE;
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

  // QPSK rotation step of the finished sum, written in units of 11.25 degrees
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

  // Present one frame pass and queue its step write
  task automatic send(input int index, input int symbol);
    symbol_pass_t pass;
    int position;
    int frame;
    int label;
    int step;
    position = symbol % FRAME_LENGTH;
    frame = symbol / FRAME_LENGTH;
    label = (position < PILOTS) ? PILOT_LABEL[position] : int'($urandom_range(3));
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channel_t'(carriers[index].channel);
    pass.sample_count = sample_count_t'(2 * symbol);
    pass.symbol_count = symbol_count_t'(symbol);
    pass.loop_hold = (frame == carriers[index].held_frame) && (position == RESOLVE_POSITION);
    pass.configuration = symbol_config(gained_config(CONFIG_RESET));
    pass.configuration.constellation_mode = MODE_QPSK;
    pass.symbol = point(label, carriers[index].turns);
    // Lock comes at pilot 35 of the first frame, so later frames resolve
    if (frame >= 1 && position < RESOLVE_POSITION) begin
      accumulate(index, position, pass.symbol);
    end
    pass_in <= pass;
    // Stamp the due cycle once the count has moved
    @(negedge clk);
    if (frame >= 1 && position == RESOLVE_POSITION) begin
      step = resolve(index);
      if (pass.loop_hold && step != 0) begin
        holds_met++;
      end
      if (!pass.loop_hold && step != 0) begin
        expect_t item;
        item.cycle = cycle + STEP_DELAY;
        item.write.valid = 1'b1;
        item.write.channel = pass.channel;
        item.write.apply_count = symbol_count_t'(symbol + int'(STEP_LEAD_SYMBOLS));
        item.write.step = PHASE_STEP_WIDTH'(step);
        expect_queue.push_back(item);
      end
    end
    @(posedge clk);
  endtask

  // Feed the derotator port with the pass of ten cycles before
  always @(posedge clk) begin
    delay_line[0] <= pass_in;
    for (int k = 1; k < PASS_DELAY; k++) begin
      delay_line[k] <= delay_line[k-1];
    end
  end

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

  // Count cycles and match every step write with the queue
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    if (expect_queue.size() > 0 && expect_queue[0].cycle == cycle) begin
      expect_t item;
      item = expect_queue.pop_front();
      check(step_write == item.write, $sformatf("step write %p, expected %p", step_write, item.write
            ));
      writes_seen++;
    end else if (rst_n) begin
      check(!step_write.valid, $sformatf("unexpected step write %p", step_write));
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    writes_seen = 0;
    holds_met = 0;
    // Turn the carriers by 90, 270 and 0 degrees, each held at one resolve
    carriers[0] = '{channel: 3, turns: 1, held_frame: 1};
    carriers[1] = '{channel: 7, turns: 3, held_frame: 2};
    carriers[2] = '{channel: 11, turns: 0, held_frame: 1};
    rst_n = 1'b0;
    pass_in = '0;
    clear = '0;
    for (int k = 0; k < PASS_DELAY; k++) begin
      delay_line[k] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Issue the three carriers in turn, one idle cycle per round
    $display("tb_frame_step: lock, then resolve frames 1 and 2 of three carriers");
    for (
        int symbol = 0; symbol < (FRAMES - 1) * FRAME_LENGTH + RESOLVE_POSITION + 4; symbol++
    ) begin
      for (int index = 0; index < CHANNEL_COUNT; index++) begin
        send(index, symbol);
      end
      pass_in <= '0;
      @(posedge clk);
      if (symbol % FRAME_LENGTH == 0 && symbol > 0) begin
        $display("tb_frame_step: frame %0d begins at cycle %0d", symbol / FRAME_LENGTH, cycle);
      end
    end
    repeat (STEP_DELAY + 4) @(posedge clk);

    check(expect_queue.size() == 0, $sformatf("%0d step writes never came", expect_queue.size()));
    check(writes_seen == 2, $sformatf("%0d step writes, expected 2", writes_seen));
    check(holds_met == 2, $sformatf("%0d held resolves with a step, expected 2", holds_met));
    $display("tb_frame_step: %0d step writes, %0d held resolves", writes_seen, holds_met);
    $display("tb_frame_step: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
