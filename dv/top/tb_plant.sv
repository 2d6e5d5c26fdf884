// Plant self-test
module tb_plant;
  import tb_plant_pkg::*;

  localparam int NUM_CHANNELS = 64;

  logic        clk;
  logic [31:0] chz_dmd_tdata;
  logic [ 5:0] chz_dmd_tdest;
  logic        chz_dmd_tvalid;
  logic        dmd_chz_tready;

  tb_channelizer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_channelizer (
      .clk           (clk),
      .chz_dmd_tdata (chz_dmd_tdata),
      .chz_dmd_tdest (chz_dmd_tdest),
      .chz_dmd_tvalid(chz_dmd_tvalid),
      .dmd_chz_tready(dmd_chz_tready)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  string run_dir;
  string pilot_file;
  longint unsigned seed;
  longint cycles;
  int inputs_log;
  int symbols_log;
  int samples_log;
  int settings_log;
  tb_rng ready_rng;

  // Accept with a random stall now and then
  always @(posedge clk) dmd_chz_tready <= ready_rng.below(100) < 90;

  always @(posedge clk) begin
    if (chz_dmd_tvalid && dmd_chz_tready) begin
      $fdisplay(inputs_log, "%0d %02x %08x", edge_index($time), chz_dmd_tdest, chz_dmd_tdata);
    end
  end

  // Record one carrier's settings for the checker
  function automatic void record(input tb_carrier carrier, input real rate, input string kind);
    $fdisplay(settings_log,
              "%0d %s %0.3f %0.3f %0.9f %0.9f %0.9f %0.9f %0.3f %0.3f %0.4f %0d %0d %0.3f %0.3f %s",
              carrier.channel, kind, rate, carrier.esn0_db, carrier.freq_offset,
              carrier.initial_phase, carrier.phase_noise_variance, carrier.timing_offset,
              carrier.clock_offset_ppm, carrier.rolloff, carrier.amplitude, carrier.frame_offset,
              carrier.noise_off, carrier.iq_gain_db, carrier.iq_phase_deg, sequence_text(carrier));
  endfunction

  function automatic string sequence_text(input tb_carrier carrier);
    string text;
    text = carrier.random_constellations != 0 ? $sformatf("r%0d", carrier.random_constellations) :
        "";
    foreach (carrier.constellation_sequence[i])
    text = {text, $sformatf("%0d", carrier.constellation_sequence[i])};
    return text;
  endfunction

  // Configure one carrier and its slot in the schedule
  function automatic tb_carrier add_carrier(input int channel, input real rate, input string kind,
                                            input int constellation);
    tb_carrier carrier;
    carrier = u_channelizer.make_carrier(channel, seed);
    carrier.constellation_sequence.push_back(constellation);
    carrier.noise_off = 1;
    carrier.initial_phase = 2.0 * PI * carrier.data_rng.uniform();
    carrier.timing_offset = carrier.data_rng.uniform();
    carrier.frame_offset = carrier.data_rng.below(FRAME_LENGTH);
    carrier.symbol_log = symbols_log;
    carrier.sample_log = samples_log;
    u_channelizer.schedule.add(channel, rate, real'(channel % 4));
    if (kind == "jitter") u_channelizer.schedule.set_jitter(channel);
    if (kind == "burst") u_channelizer.schedule.set_burst(channel, 4);
    return carrier;
  endfunction

  initial begin
    tb_carrier carrier;
    real rate_left;
    if (!$value$plusargs("out=%s", run_dir)) run_dir = "build/tb/plant";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    ready_rng = new(seed + 99);
    if (!$value$plusargs("pilot_file=%s", pilot_file))
      pilot_file = "dv/tests/cases/pilot_sequence.hex";
    load_pilots(pilot_file);
    inputs_log   = $fopen({run_dir, "/inputs.log"}, "w");
    symbols_log  = $fopen({run_dir, "/symbols.log"}, "w");
    samples_log  = $fopen({run_dir, "/samples.log"}, "w");
    settings_log = $fopen({run_dir, "/settings.log"}, "w");
    if (inputs_log == 0 || symbols_log == 0 || samples_log == 0 || settings_log == 0) begin
      $fatal(1, "cannot write into %s", run_dir);
    end
    u_channelizer.schedule = new(seed);
    $display("plant: seed %0d, %0d cycles, output in %s", seed, cycles, run_dir);

    // Clean carriers of every constellation with large offsets
    carrier = add_carrier(0, 25.0, "plain", CONST_QPSK);
    carrier.freq_offset = 0.05;
    carrier.clock_offset_ppm = 200.0;
    record(carrier, 25.0, "plain");
    carrier = add_carrier(1, 25.0, "plain", CONST_8PSK);
    carrier.freq_offset = -0.031;
    carrier.clock_offset_ppm = -300.0;
    record(carrier, 25.0, "plain");
    carrier = add_carrier(2, 25.0, "plain", CONST_16QAM);
    carrier.freq_offset = 0.0125;
    carrier.iq_gain_db = 2.0;
    carrier.iq_phase_deg = -10.0;
    record(carrier, 25.0, "plain");
    carrier = add_carrier(3, 25.0, "plain", CONST_64QAM);
    carrier.freq_offset = -0.05;
    carrier.clock_offset_ppm = 1000.0;
    record(carrier, 25.0, "plain");

    // Constellation changes at every frame boundary
    carrier = add_carrier(4, 25.0, "plain", CONST_QPSK);
    carrier.constellation_sequence.push_back(CONST_8PSK);
    carrier.constellation_sequence.push_back(CONST_16QAM);
    carrier.constellation_sequence.push_back(CONST_64QAM);
    carrier.frame_offset = 1400;
    record(carrier, 25.0, "plain");

    // Forced slip in mid payload
    carrier = add_carrier(5, 25.0, "slip", CONST_QPSK);
    carrier.frame_offset = 0;
    carrier.slip_symbols.push_back(700);
    carrier.slip_symbols.push_back(2300);
    record(carrier, 25.0, "slip");

    // Noise at a set Es/N0 and phase noise alone
    carrier = add_carrier(6, 25.0, "noise", CONST_16QAM);
    carrier.noise_off = 0;
    carrier.esn0_db = 15.0;
    record(carrier, 25.0, "noise");
    carrier = add_carrier(7, 25.0, "phasenoise", CONST_QPSK);
    carrier.phase_noise_variance = 1.0e-4;
    record(carrier, 25.0, "phasenoise");

    // Jittered fast carrier and a bursty one
    carrier = add_carrier(8, 20.0, "burst", CONST_QPSK);
    record(carrier, 20.0, "burst");
    carrier = add_carrier(9, 100.0, "jitter", CONST_QPSK);
    record(carrier, 100.0, "jitter");

    // Fill the rest of the stream with slow carriers
    rate_left = 400.0 - 25.0 * 8.0 - 20.0 - 100.0;
    for (int c = 10; c < NUM_CHANNELS; c++) begin
      carrier = add_carrier(c, rate_left / 54.0, "fill", c % 4);
      carrier.symbol_log = 0;
      carrier.sample_log = 0;
      record(carrier, rate_left / 54.0, "fill");
    end

    // Run the stream
    u_channelizer.running = 1;
    u_channelizer.window_open = 1;
    repeat (cycles) @(posedge clk);
    $display(
        "plant: %0d beats accepted, %0d idle slots, %0d stall cycles, largest source backlog %0d",
        u_channelizer.accepted_total, u_channelizer.schedule.idle_slots,
        u_channelizer.stall_cycles, u_channelizer.schedule.max_backlog);
    for (int c = 0; c < 10; c++) begin
      $display("plant: channel %0d sent %0d samples, %0d symbols, %0d clipped", c,
               u_channelizer.accepted[c], u_channelizer.carriers[c].symbols_made,
               u_channelizer.carriers[c].clipped);
    end
    $fclose(inputs_log);
    $fclose(symbols_log);
    $fclose(samples_log);
    $fclose(settings_log);
    $finish;
  end

endmodule
