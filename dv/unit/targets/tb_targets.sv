// Closed carrier loop for the accuracy targets
module tb_targets;
  import jd_pkg::*;

  localparam int unsigned DETECTOR_LATENCY = 4;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned RESET_CYCLES = 8;
  localparam longint unsigned PROGRESS_STEPS = 10;
  localparam int unsigned KIND_IDLE = 0;
  localparam int unsigned KIND_SYMBOL = 1;
  localparam int unsigned KIND_CLEAR = 2;
  localparam int unsigned CONFIG_WORD_WIDTH = 23;

  logic                clk;
  logic                rst_n;
  symbol_pass_t        timing_derotator_pass_s0;
  rotated_pass_t       derotator_symbol_pass_s10;
  freq_integrator_t    derotator_detector_freq_s10;
  phase_error_write_t  detector_derotator_error_s4;
  phase_status_t       detector_registers_status_s4;
  logic                detector_output_phase_lock_s4;
  lock_event_t         detector_registers_lock_s5;
  derotator_status_t   derotator_registers_status_s10;
  update_write_t       frame_derotator_update;
  freq_handoff_write_t freq_derotator_handoff;
  frame_flags_t        frame_detector_flags_s0;
  channel_clear_t      ingress_ctx_clear;

  string               stimulus_path;
  string               response_path;
  int                  stimulus_file;
  int                  response_file;
  longint unsigned     line_total;
  longint unsigned     symbol_total;
  longint unsigned     lines_read;
  longint unsigned     symbols_sent;
  longint unsigned     symbols_written;
  longint unsigned     queue_words_clamped;
  longint unsigned     cycle_count;
  longint unsigned     cycle_limit;
  int unsigned         failures;
  rotated_pass_t       rotated_delay                  [DETECTOR_LATENCY];
  rotated_pass_t       rotated_s4;

  // Clock
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  jd_derotator u_derotator (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .timing_derotator_pass_s0      (timing_derotator_pass_s0),
      .derotator_symbol_pass_s10     (derotator_symbol_pass_s10),
      .derotator_detector_freq_s10   (derotator_detector_freq_s10),
      .derotator_registers_status_s10(derotator_registers_status_s10),
      .detector_derotator_error      (detector_derotator_error_s4),
      .frame_derotator_update        (frame_derotator_update),
      .freq_derotator_handoff        (freq_derotator_handoff),
      .ingress_ctx_clear             (ingress_ctx_clear)
  );

  jd_phase_detector u_detector (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .derotator_detector_pass_s0   (derotator_symbol_pass_s10),
      .derotator_detector_freq_s0   (derotator_detector_freq_s10),
      .frame_detector_flags_s0      (frame_detector_flags_s0),
      .detector_derotator_error_s4  (detector_derotator_error_s4),
      .detector_registers_status_s4 (detector_registers_status_s4),
      .detector_output_phase_lock_s4(detector_output_phase_lock_s4),
      .detector_registers_lock_s5   (detector_registers_lock_s5),
      .ingress_ctx_clear            (ingress_ctx_clear)
  );

  // Unused producers of the symbol section
  assign frame_derotator_update  = '0;
  assign freq_derotator_handoff  = '0;
  assign frame_detector_flags_s0 = '0;

  task automatic fail(input string message);
    $display("ERROR: %s", message);
    failures++;
  endtask

  // Build one pass from a stimulus line
  function automatic symbol_pass_t make_pass(input int unsigned channel, input int unsigned count,
                                             input logic [CONFIG_WORD_WIDTH-1:0] config_word,
                                             input logic [31:0] symbol_word);
    symbol_pass_t pass;
    pass = '0;
    pass.valid = 1'b1;
    pass.strobe = 1'b1;
    pass.channel = channel_t'(channel);
    pass.symbol_count = symbol_count_t'(count);
    pass.sample_count = sample_count_t'(2 * count);
    pass.configuration = symbol_config(gained_config(CONFIG_RESET));
    pass.configuration.phase_beta = loop_gain_t'(config_word[7:0]);
    pass.configuration.phase_alpha = loop_gain_t'(config_word[15:8]);
    pass.configuration.detector = detector_e'(config_word[18:16]);
    pass.configuration.constellation_mode = constellation_mode_e'(config_word[21:19]);
    pass.configuration.hierarchical = config_word[22];
    pass.symbol = complex_t'(symbol_word);
    return pass;
  endfunction

  // Drive the stimulus, one line a cycle
  initial begin
    int                                      fields;
    int unsigned                             kind;
    int unsigned                             channel;
    int unsigned                             count;
    logic            [CONFIG_WORD_WIDTH-1:0] config_word;
    logic            [                 31:0] symbol_word;
    longint unsigned                         progress_step;

    failures = 0;
    lines_read = 0;
    symbols_sent = 0;
    line_total = 0;
    cycle_limit = 0;
    rst_n = 1'b0;
    timing_derotator_pass_s0 = '0;
    ingress_ctx_clear = '0;
    if (!$value$plusargs("stimulus=%s", stimulus_path))
      stimulus_path = "build/targets/stimulus.txt";
    response_file = 0;

    // Open the stimulus, and the response file if one is named
    stimulus_file = $fopen(stimulus_path, "r");
    if (stimulus_file == 0) begin
      $display("ERROR: cannot read %s, run python3 dv/targets/loop_targets.py generate first",
               stimulus_path);
      $display("TEST FAILED");
      $finish;
    end
    if ($value$plusargs("response=%s", response_path)) begin
      response_file = $fopen(response_path, "w");
      if (response_file == 0) begin
        $display("ERROR: cannot write %s", response_path);
        $display("TEST FAILED");
        $finish;
      end
    end else begin
      response_path = "no file";
    end
    fields = $fscanf(stimulus_file, "%d %d\n", line_total, symbol_total);
    if (fields != 2 || line_total == 0) begin
      $display("ERROR: %s has no header line", stimulus_path);
      $display("TEST FAILED");
      $finish;
    end
    cycle_limit   = line_total + 64'(RESET_CYCLES + 4 * DRAIN_CYCLES);
    progress_step = line_total / PROGRESS_STEPS + 1;
    $display("tb_targets: %0d cycles, %0d symbol passes from %s", line_total, symbol_total,
             stimulus_path);

    // Leave reset
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Wait for the banks' reset sweep of every row
    repeat (NUM_CHANNELS + 2) @(negedge clk);

    // Issue every line
    while (lines_read < line_total) begin
      fields = $fscanf(stimulus_file, "%h %h %h %h %h\n", kind, channel, count, config_word,
                       symbol_word);
      if (fields != 5) begin
        fail($sformatf("stimulus line %0d does not parse", lines_read + 2));
        break;
      end
      timing_derotator_pass_s0 = '0;
      ingress_ctx_clear = '0;
      case (kind)
        KIND_IDLE: ;
        KIND_SYMBOL: begin
          timing_derotator_pass_s0 = make_pass(channel, count, config_word, symbol_word);
          symbols_sent++;
        end
        KIND_CLEAR: begin
          ingress_ctx_clear.valid   = 1'b1;
          ingress_ctx_clear.channel = channel_t'(channel);
        end
        default:   fail($sformatf("stimulus line %0d has kind %0d", lines_read + 2, kind));
      endcase
      lines_read++;
      if (lines_read % progress_step == 0)
        $display(
            "tb_targets: %0d of %0d cycles issued, %0d symbols written",
            lines_read,
            line_total,
            symbols_written
        );
      @(negedge clk);
    end
    timing_derotator_pass_s0 = '0;
    ingress_ctx_clear = '0;

    // Drain the pipeline and judge
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (response_file != 0) $fclose(response_file);
    if (symbols_sent != symbol_total)
      fail($sformatf("%0d symbol passes sent, header says %0d", symbols_sent, symbol_total));
    if (symbols_written != symbols_sent)
      fail($sformatf("%0d symbols written for %0d sent", symbols_written, symbols_sent));
    $display("tb_targets: %0d symbols returned, written to %s", symbols_written, response_path);
    $display("tb_targets: %0d error words clamped in the phase loop's queue", queue_words_clamped);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Pair each error write with its rotated symbol
  always_ff @(posedge clk) begin
    rotated_delay[0] <= derotator_symbol_pass_s10;
    for (int stage = 1; stage < DETECTOR_LATENCY; stage++)
    rotated_delay[stage] <= rotated_delay[stage-1];
  end

  // Write one response line per symbol
  assign rotated_s4 = rotated_delay[DETECTOR_LATENCY-1];
  initial symbols_written = 0;
  initial queue_words_clamped = 0;
  always @(posedge clk) begin
    if (rst_n && detector_derotator_error_s4.valid) begin
      if (!rotated_s4.valid || rotated_s4.channel != detector_derotator_error_s4.channel
          || rotated_s4.symbol_count != detector_derotator_error_s4.symbol_count)
        fail($sformatf(
             "error write of channel %0d count %0d has no rotated symbol",
             detector_derotator_error_s4.channel,
             detector_derotator_error_s4.symbol_count
             ));
      if ($isunknown(
              {
                rotated_s4.symbol,
                detector_registers_status_s4.error,
                detector_derotator_error_s4.error,
                detector_output_phase_lock_s4
              }
          ))
        fail(
            $sformatf(
            "unknown symbol, error or lock flag on channel %0d", detector_derotator_error_s4.channel
            ));
      if (response_file != 0)
        $fwrite(
            response_file,
            "%02h %02h %08h %0d %03h\n",
            detector_derotator_error_s4.channel,
            detector_derotator_error_s4.symbol_count,
            rotated_s4.symbol,
            detector_output_phase_lock_s4,
            detector_registers_status_s4.error
        );

      // Count the error words that the queue clamp changes
      if (phase_error_t'(detector_derotator_error_s4.error) != detector_registers_status_s4.error)
        queue_words_clamped++;
      symbols_written++;
    end
  end

  // Watchdog
  initial cycle_count = 0;
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_limit != 0 && cycle_count > cycle_limit) begin
      $display("ERROR: watchdog after %0d cycles", cycle_count);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
