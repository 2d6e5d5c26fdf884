// Gain control pending step testbench
module tb_agc_slot;
  import jd_pkg::*;

  localparam int LATENCY = AGC_LATENCY;
  localparam int LOG_MIN = -512;
  localparam int LOG_MAX = 511;
  localparam int FIRST_CHANNEL = 5;
  localparam int SECOND_CHANNEL = 40;
  localparam int SETTLE_CYCLES = 12;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int APPLY_RANGE = 32;
  localparam int SWEEP_HOLD_CYCLES = NUM_CHANNELS + 4;
  localparam logic [15:0] UNIT_GAIN = 16'h1000;
  localparam logic [15:0] RESTART_GAIN = 16'h16a1;
  localparam int RESTART_SAMPLES = 40;

  typedef struct {
    int               cycle;
    int               channel;
    sample_count_t    count;
    int               gain;
    complex_t sample;
  } expect_t;

  logic clk;
  logic rst_n;
  issue_pass_t pass_in;
  gained_pass_t pass_out;
  agc_status_t status;
  power_measure_t measure;
  channel_clear_t clear;

  int log_table[128];
  int exp_table[128];

  // Reference state per channel
  bit model_fresh[NUM_CHANNELS];
  int model_log_gain[NUM_CHANNELS];
  bit model_pending[NUM_CHANNELS];
  int model_step[NUM_CHANNELS];
  int model_apply[NUM_CHANNELS];
  int model_count[NUM_CHANNELS];
  longint model_sum[NUM_CHANNELS];
  int due_frozen;
  int due_applied;
  int fresh_passes;
  logic [15:0] initial_gain;

  expect_t expect_queue[$];
  int cycle;
  int checks;
  int errors;

  jd_agc u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ingress_agc_pass_s0(pass_in),
      .agc_timing_pass_s6 (pass_out),
      .agc_regs_status_s6 (status),
      .snr_agc_power_p0   (measure),
      .ingress_ctx_clear  (clear)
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

  function automatic int clamp(input longint value, input longint low, input longint high);
    if (value < low) return int'(low);
    if (value > high) return int'(high);
    return int'(value);
  endfunction

  // Build both tables from their definitions, round(a) = floor(a + 1/2)
  function automatic void build_tables();
    for (int m = 0; m < 128; m++) begin
      log_table[m] = int'($floor(128.0 * $ln(1.0 + real'(m) / 128.0) / $ln(2.0) + 0.5));
      exp_table[m] = int'($floor(32768.0 * (2.0 ** (real'(m) / 128.0)) + 0.5));
    end
  endfunction

  // Base-two logarithm of a positive word of the given width, Q.7
  function automatic int logarithm(input longint value, input int width);
    int top;
    int mantissa;
    top = 0;
    for (int k = 0; k < width; k++) begin
      if (value[k]) top = k;
    end
    mantissa = int'(((value << (width - 1 - top)) >> (width - 8)) % 128);
    return 128 * top + log_table[mantissa];
  endfunction

  // Linear gain of a log gain, Q4.12
  function automatic int linear_gain(input int log_gain);
    int fraction;
    int octave;
    fraction = log_gain & 127;
    octave   = log_gain >>> 7;
    return exp_table[fraction] >> (3 - octave);
  endfunction

  function automatic int scaled(input int value, input int gain);
    longint product;
    product = longint'(value) * longint'(gain >> 1);
    return clamp((product + 8192) >>> 14, -32768, 32767);
  endfunction

  function automatic chan_config_t configuration(input bit freeze);
    chan_config_t value;
    value = CONFIG_RESET;
    value.gain_initial = initial_gain;
    value.gain_freeze = freeze;
    value.gain_block_code = 3'd0;
    value.gain_target = 8'd0;
    return value;
  endfunction

  // Issue one sample pass and queue its expected output
  task automatic send_sample(input int channel, input int count, input bit freeze);
    expect_t item;
    issue_pass_t pass;
    chan_config_t value;
    int log_gain;
    value = configuration(freeze);
    pass = '0;
    pass.valid = 1'b1;
    pass.channel = channel_t'(channel);
    pass.sample_count = sample_count_t'(count);
    pass.fresh = model_fresh[channel];
    pass.configuration = value;
    pass.sample.i = sample_word_t'($urandom);
    pass.sample.q = sample_word_t'($urandom);
    pass_in <= pass;
    @(negedge clk);
    // Take the initial log gain on a fresh pass, else the stored one
    if (pass.fresh) begin
      log_gain = clamp(logarithm(value.gain_initial, 16) - 128 * 12, LOG_MIN, LOG_MAX);
      fresh_passes++;
    end else begin
      log_gain = model_log_gain[channel];
    end
    // Apply a due step unless the pass is frozen, and retire it either way
    if (model_pending[channel] && (count % APPLY_RANGE) == model_apply[channel]) begin
      model_pending[channel] = 1'b0;
      if (freeze) begin
        due_frozen++;
      end else begin
        log_gain = clamp(log_gain + model_step[channel], LOG_MIN, LOG_MAX);
        due_applied++;
      end
    end
    model_fresh[channel] = 1'b0;
    model_log_gain[channel] = log_gain;
    item.cycle = cycle + LATENCY;
    item.channel = channel;
    item.count = sample_count_t'(count);
    item.gain = linear_gain(log_gain);
    item.sample.i = signal_t'(scaled(int'(pass.sample.i), item.gain));
    item.sample.q = signal_t'(scaled(int'(pass.sample.q), item.gain));
    expect_queue.push_back(item);
    @(posedge clk);
    pass_in <= '0;
  endtask

  // Send one power measure and model the block end
  task automatic send_measure(input int channel, input int count, input int power);
    int rounded;
    int log_power;
    int difference;
    power_measure_t value;
    // Leave freeze, target and block code at zero, blocks of 16
    value = '0;
    value.valid = 1'b1;
    value.channel = channel_t'(channel);
    value.sample_count = sample_count_t'(count);
    value.power = POWER_WIDTH'(power);
    measure <= value;
    rounded = (power + 4) >> 3;
    if (rounded > 2047) rounded = 2047;
    model_sum[channel] += rounded;
    if (model_count[channel] >= 15) begin
      if (model_sum[channel] == 0) begin
        log_power = -128 * 11;
      end else begin
        log_power = logarithm(model_sum[channel], 22) - 128 * 11;
      end
      difference = 0 - log_power;
      model_pending[channel] = 1'b1;
      model_step[channel] = clamp((difference + 4) >>> 3, -32, 31);
      model_apply[channel] = (count + int'(GAIN_LEAD_SAMPLES)) % APPLY_RANGE;
      model_count[channel] = 0;
      model_sum[channel] = 0;
    end else begin
      model_count[channel]++;
    end
    @(posedge clk);
    measure <= '0;
    repeat (3) @(posedge clk);
  endtask

  // Close a block of sixteen equal powers
  task automatic send_block(input int channel, input int last_count, input int power);
    for (int k = 0; k < 16; k++) begin
      send_measure(channel, last_count - 15 + k, power);
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // Issue a run of counts on both channels, four cycles apart per channel
  task automatic send_run(input int first, input int last, input int frozen_first,
                          input int frozen_second);
    for (int count = first; count <= last; count++) begin
      send_sample(FIRST_CHANNEL, count, (count % APPLY_RANGE) == frozen_first);
      @(posedge clk);
      send_sample(SECOND_CHANNEL, count, (count % APPLY_RANGE) == frozen_second);
      @(posedge clk);
    end
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // Clear a quiet channel in a cycle without a pass and start its reference again
  task automatic clear_channel(input int channel);
    clear <= '{valid: 1'b1, channel: channel_t'(channel)};
    @(posedge clk);
    clear <= '0;
    model_fresh[channel] = 1'b1;
    model_log_gain[channel] = 0;
    model_pending[channel] = 1'b0;
    model_count[channel] = 0;
    model_sum[channel] = 0;
    repeat (MIN_SPACING) @(posedge clk);
  endtask

  // Count cycles and compare the outputs with the queue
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
      check(
          pass_out.valid && !pass_out.drain && pass_out.channel == channel_t'(item.channel)
            && pass_out.sample_count == item.count,
          $sformatf("channel %0d count %0d: pass missing at the output", item.channel, item.count));
      check(pass_out.sample == item.sample, $sformatf(
            "channel %0d count %0d: sample (%0d, %0d), expected (%0d, %0d)",
            item.channel,
            item.count,
            pass_out.sample.i,
            pass_out.sample.q,
            item.sample.i,
            item.sample.q
            ));
      check(
          status.valid && status.channel == channel_t'(item.channel)
            && status.gain == gain_t'(item.gain),
          $sformatf(
          "channel %0d count %0d: gain %0d, expected %0d",
          item.channel,
          item.count,
          status.gain,
          item.gain
          ));
    end else if (rst_n) begin
      check(!pass_out.valid && !status.valid, "output without a pass");
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    due_frozen = 0;
    due_applied = 0;
    fresh_passes = 0;
    initial_gain = UNIT_GAIN;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_fresh[channel] = 1'b1;
      model_log_gain[channel] = 0;
      model_pending[channel] = 1'b0;
      model_count[channel] = 0;
      model_sum[channel] = 0;
    end
    build_tables();
    rst_n   = 1'b0;
    pass_in = '0;
    measure = '0;
    clear   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Keep off the banks while they sweep their rows
    repeat (SWEEP_HOLD_CYCLES) @(posedge clk);

    // Start both channels at unit gain
    $display("tb_agc_slot: unit gain from gain_initial");
    send_run(0, 7, -1, -1);

    // Meet a due step with a frozen pass, on the first channel only
    $display("tb_agc_slot: a due step meets a frozen pass and is discarded");
    send_block(FIRST_CHANNEL, 4, 4096);
    send_block(SECOND_CHANNEL, 6, 4096);
    send_run(8, 40, 20, -1);
    check(!model_pending[FIRST_CHANNEL], "the frozen due pass was not issued");

    // Pass the same count a lap later, with nothing pending
    $display("tb_agc_slot: the discarded step stays discarded a lap later");
    send_run(41, 90, -1, -1);

    // Apply an unfrozen step on both channels
    // A block ends at a count already read, as in the pipeline, because the
    // 5-bit apply count takes a lead of at most 16 over the last read.
    $display("tb_agc_slot: a due step applies when the pass is not frozen");
    send_block(FIRST_CHANNEL, 90, 256);
    send_block(SECOND_CHANNEL, 90, 1024);
    send_run(91, 130, -1, -1);

    // Freeze the second channel at its due count
    $display("tb_agc_slot: a frozen due pass on the second channel");
    send_block(SECOND_CHANNEL, 130, 64);
    send_run(131, 170, -1, (130 + 16) % APPLY_RANGE);

    // Clear the first channel with a step pending, and restart it at another initial gain
    $display("tb_agc_slot: a clear discards the pending step and restarts at gain_initial");
    send_block(FIRST_CHANNEL, 170, 256);
    check(model_pending[FIRST_CHANNEL], "no step pending ahead of the clear");
    clear_channel(FIRST_CHANNEL);
    initial_gain = RESTART_GAIN;
    for (int count = 0; count < RESTART_SAMPLES; count++) begin
      send_sample(FIRST_CHANNEL, count, 1'b0);
      repeat (MIN_SPACING - 1) @(posedge clk);
    end
    repeat (LATENCY + 2) @(posedge clk);

    check(expect_queue.size() == 0, $sformatf("%0d passes never left", expect_queue.size()));
    check(due_frozen == 2, $sformatf("%0d frozen due passes, expected 2", due_frozen));
    check(due_applied >= 2, $sformatf("%0d applied steps, expected at least 2", due_applied));
    check(fresh_passes == 3, $sformatf("%0d fresh passes, expected 3", fresh_passes));
    $display("tb_agc_slot: %0d due steps discarded, %0d applied", due_frozen, due_applied);
    $display("tb_agc_slot: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
