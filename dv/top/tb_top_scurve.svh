// S-curve measurement through the loop hold

localparam logic [13:0] SCURVE_SUM_OFFSET = 14'h14;
localparam logic [13:0] SCURVE_COUNT_OFFSET = 14'h18;
localparam logic [31:0] CTRL_LOOP_HOLD = 32'h002;
localparam int SCURVE_DETECTORS = 5;
localparam longint SCURVE_QUIET_CYCLES = 400;

int scurve_file = 0;

// Parse a comma-separated list of phase offsets in degrees
function automatic void parse_offsets(input string text, ref real offsets[$]);
  int  start;
  real value;
  offsets.delete();
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > start && $sscanf(text.substr(start, i - 1), "%f", value) == 1)
        offsets.push_back(value);
      else fail($sformatf("cannot read the offset list '%s'", text));
      start = i + 1;
    end
  end
endfunction

// Stop every S-curve carrier and wait until its reports have reached the registers
task automatic scurve_pause(input int channels);
  for (int c = 0; c < channels; c++) u_channelizer.schedule.paused[c] = 1;
  while (chz_dmd_tvalid && int'(chz_dmd_tdest) < channels) @(posedge clk);
  wait_cycles(SCURVE_QUIET_CYCLES);
endtask

task automatic scurve_resume(input int channels);
  for (int c = 0; c < channels; c++) u_channelizer.schedule.paused[c] = 0;
endtask

// Read SCURVE_SUM and SCURVE_COUNT of every carrier, noting the cycle before the reads
task automatic scurve_read(input int channels, output longint read_cycle,
                           output logic [31:0] sums[SCURVE_DETECTORS],
                           output logic [31:0] counts[SCURVE_DETECTORS]);
  read_cycle = cycle;
  for (int c = 0; c < channels; c++) begin
    read_register(channel_address(c, SCURVE_SUM_OFFSET), sums[c]);
    read_register(channel_address(c, SCURVE_COUNT_OFFSET), counts[c]);
  end
endtask

// Hold one carrier per detector at a list of phase offsets and read the detector means
task automatic scenario_scurve();
  tb_carrier carrier;
  string offset_text;
  real offsets[$];
  int mode;
  int hierarchical_on;
  int settle_symbols;
  int window_symbols;
  longint target;
  longint start_cycle;
  longint end_cycle;
  logic [31:0] start_sums[SCURVE_DETECTORS];
  logic [31:0] start_counts[SCURVE_DETECTORS];
  logic [31:0] end_sums[SCURVE_DETECTORS];
  logic [31:0] end_counts[SCURVE_DETECTORS];
  logic [31:0] mode_value;
  logic [31:0] status;
  int sum;
  int count;
  real mean;

  if (!$value$plusargs("offsets=%s", offset_text)) offset_text = "-30,-10,-3,0,3,10,30";
  parse_offsets(offset_text, offsets);
  mode = constellation + 1;
  hierarchical_on = hierarchical;
  settle_symbols = plusarg_int("settle", 32);
  window_symbols = plusarg_int("window", 2000);
  scurve_file = $fopen({run_dir, "/scurve.txt"}, "w");
  $fdisplay(scurve_file,
            "# channel detector mode hierarchical esn0 offset_deg start_cycle end_cycle sum count");

  // Hold the loops before the first sample, so the derotator stays at zero phase
  for (int c = 0; c < SCURVE_DETECTORS; c++) begin
    carrier = make_carrier(c, 400.0 / real'(SCURVE_DETECTORS), constellation);
    carrier.freq_offset = 0.0;
    carrier.phase_noise_variance = 0.0;
    carrier.clock_offset_ppm = 0.0;
    carrier.timing_offset = 0.0;
    carrier.initial_phase = offsets[0] * PI / 180.0;
    mode_value = 32'(mode) | (32'(c) << 4) | (32'(hierarchical_on) << 8) | (32'd3 << 9)
        | (32'd1 << 16);
    write_register(channel_address(c, CFG_MODE_OFFSET), mode_value);
    write_register(channel_address(c, CFG_GAIN_OFFSET), 32'h0200_0000 | 32'(initial_gain));
    write_register(channel_address(c, CTRL_OFFSET), CTRL_LOOP_HOLD | CTRL_COMMIT);
    write_register(channel_address(c, CTRL_OFFSET), CTRL_LOOP_HOLD | CTRL_ENABLE);
    enabled[c] = 1;
    ever_enabled[c] = 1;
    count_checked[c] = 1;
  end
  $display("scurve: %s%s at %0.1f dB, detectors e1 to e5 on channels 0 to 4, offsets %s",
           constellation_name(constellation), hierarchical_on != 0 ? " hierarchical" : "", esn0_db,
           offset_text);

  // Let frame sync lock, so pilot symbols count with a zero error
  u_channelizer.running = 1;
  wait_samples(0, 4 * longint'(FRAME_LENGTH));
  for (int c = 0; c < SCURVE_DETECTORS; c++) begin
    read_register(channel_address(c, STATUS_OFFSET), status);
    if (status[1] !== 1'b1)
      fail($sformatf("channel %0d: no frame lock after two frames, STATUS %08x", c, status));
  end

  foreach (offsets[k]) begin
    // Turn every carrier while no sample is on the way
    scurve_pause(SCURVE_DETECTORS);
    for (int c = 0; c < SCURVE_DETECTORS; c++)
    u_channelizer.carriers[c].initial_phase = offsets[k] * PI / 180.0;

    // Skip the symbols whose interpolation spans the turn
    scurve_resume(SCURVE_DETECTORS);
    target = u_channelizer.accepted[0] + 2 * settle_symbols;
    wait_samples(0, target);
    scurve_pause(SCURVE_DETECTORS);
    scurve_read(SCURVE_DETECTORS, start_cycle, start_sums, start_counts);

    // Measure the window
    scurve_resume(SCURVE_DETECTORS);
    target = u_channelizer.accepted[0] + 2 * window_symbols;
    wait_samples(0, target);
    scurve_pause(SCURVE_DETECTORS);
    scurve_read(SCURVE_DETECTORS, end_cycle, end_sums, end_counts);

    for (int c = 0; c < SCURVE_DETECTORS; c++) begin
      sum   = int'(end_sums[c] - start_sums[c]);
      count = int'(end_counts[c] - start_counts[c]);
      mean  = count > 0 ? real'(sum) / 128.0 / real'(count) : 0.0;
      $display("scurve: offset %6.2f deg, e%0d: %0d errors, sum %0d, mean %8.5f", offsets[k],
               c + 1, count, sum, mean);
      $fdisplay(scurve_file, "%0d %0d %0d %0d %0.2f %0.3f %0d %0d %0d %0d", c, c, mode,
                hierarchical_on, esn0_db, offsets[k], start_cycle, end_cycle, sum, count);

      // Every symbol of the window gives one report, within the spread of the timing NCO
      if (count < window_symbols - window_symbols / 50 || count > window_symbols + window_symbols / 50 + 8)
        fail(
            $sformatf(
            "channel %0d: SCURVE_COUNT grew by %0d over about %0d symbols", c, count, window_symbols
            ));

      // A small offset must give a restoring mean, before the model is consulted
      if (offsets[k] >= 1.0 && offsets[k] <= 6.0 && sum <= 0)
        fail($sformatf("e%0d: mean %0.5f at %0.2f deg does not pull back", c + 1, mean, offsets[k]
             ));
      if (offsets[k] <= -1.0 && offsets[k] >= -6.0 && sum >= 0)
        fail($sformatf("e%0d: mean %0.5f at %0.2f deg does not pull back", c + 1, mean, offsets[k]
             ));
    end
    scurve_resume(SCURVE_DETECTORS);
  end
  $fclose(scurve_file);
  check_counts();
endtask
