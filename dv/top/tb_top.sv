// Demodulator top-level testbench
module tb_top;
  import tb_plant_pkg::*;

  localparam int NUM_CHANNELS = jd_pkg::NUM_CHANNELS;
  localparam int HOLD_DEPTH = jd_pkg::HOLD_DEPTH;
  localparam int DRAIN_ALLOWANCE = HOLD_DEPTH + 96;
  localparam real CORDIC_GAIN = 1.6468;
  localparam real FREQ_TOLERANCE = 1.0e-3;
  localparam longint PROGRESS_CYCLES = 20000;

  // Frames after frame lock whose pilots may still precede the frequency handoff and quadrant step
  localparam int ACQUISITION_FRAMES = 2;

  // Global registers
  localparam logic [13:0] ID_ADDRESS = 14'h000;
  localparam logic [13:0] CAPABILITY_ADDRESS = 14'h004;
  localparam logic [13:0] IRQ_STATUS_ADDRESS = 14'h010;
  localparam logic [13:0] IRQ_ENABLE_ADDRESS = 14'h014;
  localparam logic [13:0] IRQ_CHANNEL_LO_ADDRESS = 14'h018;
  localparam logic [13:0] IRQ_CHANNEL_HI_ADDRESS = 14'h01C;
  localparam logic [13:0] DISCARD_COUNT_ADDRESS = 14'h020;
  localparam logic [13:0] INPUT_COUNT_ADDRESS = 14'h024;
  localparam logic [13:0] OUTPUT_COUNT_ADDRESS = 14'h028;
  localparam logic [31:0] ID_VALUE = 32'h4A44_0300;

  // Channel registers
  localparam logic [13:0] CHANNEL_BASE = 14'h1000;
  localparam logic [13:0] CHANNEL_STRIDE = 14'h040;
  localparam logic [13:0] CTRL_OFFSET = 14'h00;
  localparam logic [13:0] CFG_MODE_OFFSET = 14'h04;
  localparam logic [13:0] CFG_PHASE_LOOP_OFFSET = 14'h08;
  localparam logic [13:0] CFG_TIMING_LOOP_OFFSET = 14'h0C;
  localparam logic [13:0] CFG_GAIN_OFFSET = 14'h10;
  localparam logic [13:0] STATUS_OFFSET = 14'h20;
  localparam logic [13:0] FREQ_OFFSET = 14'h28;
  localparam logic [13:0] GAIN_OFFSET = 14'h2C;
  localparam logic [13:0] SYMBOL_COUNT_OFFSET = 14'h30;
  localparam logic [13:0] LOCK_COUNT_OFFSET = 14'h34;
  localparam logic [13:0] EVENT_OFFSET = 14'h38;
  localparam logic [13:0] EVENT_MASK_OFFSET = 14'h3C;
  localparam logic [31:0] CTRL_ENABLE = 32'h001;
  localparam logic [31:0] CTRL_COMMIT = 32'h100;
  localparam logic [31:0] CTRL_RESTART = 32'h200;
  localparam logic [31:0] CTRL_DRAIN = 32'h400;

  // Corrector fields of CFG_MODE and its coefficient readback, one word a channel
  localparam logic [31:0] MODE_IQ_ENABLE = 32'h0010_0000;
  localparam logic [31:0] MODE_IQ_HOLD = 32'h0020_0000;
  localparam int MODE_IQ_RATE_LSB = 22;
  localparam logic [13:0] IQ_COEFF_BASE = 14'h2000;

  localparam logic [13:0] UNMAPPED_ADDRESSES[4] = '{14'h008, 14'h02C, 14'h0FFC, 14'h2100};

  // Configuration modes
  localparam int MODE_BLIND = 0;
  localparam int DETECTOR_E3 = 2;

  logic        clk;
  logic        rst_n;
  logic [31:0] chz_dmd_tdata;
  logic [ 5:0] chz_dmd_tdest;
  logic        chz_dmd_tvalid;
  logic        dmd_chz_tready;
  logic [47:0] dmd_dec_tdata;
  logic [ 8:0] dmd_dec_tuser;
  logic [ 5:0] dmd_dec_tdest;
  logic        dmd_dec_tvalid;
  logic        dec_dmd_tready;
  logic [13:0] host_dmd_awaddr;
  logic [ 2:0] host_dmd_awprot;
  logic        host_dmd_awvalid;
  logic        dmd_host_awready;
  logic [31:0] host_dmd_wdata;
  logic [ 3:0] host_dmd_wstrb;
  logic        host_dmd_wvalid;
  logic        dmd_host_wready;
  logic [ 1:0] dmd_host_bresp;
  logic        dmd_host_bvalid;
  logic        host_dmd_bready;
  logic [13:0] host_dmd_araddr;
  logic [ 2:0] host_dmd_arprot;
  logic        host_dmd_arvalid;
  logic        dmd_host_arready;
  logic [31:0] dmd_host_rdata;
  logic [ 1:0] dmd_host_rresp;
  logic        dmd_host_rvalid;
  logic        host_dmd_rready;
  logic        dmd_host_irq;

  // Take the block at its default size, the only one that a netlist has
  jd_demod_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .chz_dmd_tdata   (chz_dmd_tdata),
      .chz_dmd_tdest   (chz_dmd_tdest),
      .chz_dmd_tvalid  (chz_dmd_tvalid),
      .dmd_chz_tready  (dmd_chz_tready),
      .dmd_dec_tdata   (dmd_dec_tdata),
      .dmd_dec_tuser   (dmd_dec_tuser),
      .dmd_dec_tdest   (dmd_dec_tdest),
      .dmd_dec_tvalid  (dmd_dec_tvalid),
      .dec_dmd_tready  (dec_dmd_tready),
      .host_dmd_awaddr (host_dmd_awaddr),
      .host_dmd_awprot (host_dmd_awprot),
      .host_dmd_awvalid(host_dmd_awvalid),
      .dmd_host_awready(dmd_host_awready),
      .host_dmd_wdata  (host_dmd_wdata),
      .host_dmd_wstrb  (host_dmd_wstrb),
      .host_dmd_wvalid (host_dmd_wvalid),
      .dmd_host_wready (dmd_host_wready),
      .dmd_host_bresp  (dmd_host_bresp),
      .dmd_host_bvalid (dmd_host_bvalid),
      .host_dmd_bready (host_dmd_bready),
      .host_dmd_araddr (host_dmd_araddr),
      .host_dmd_arprot (host_dmd_arprot),
      .host_dmd_arvalid(host_dmd_arvalid),
      .dmd_host_arready(dmd_host_arready),
      .dmd_host_rdata  (dmd_host_rdata),
      .dmd_host_rresp  (dmd_host_rresp),
      .dmd_host_rvalid (dmd_host_rvalid),
      .host_dmd_rready (host_dmd_rready),
      .dmd_host_irq    (dmd_host_irq)
  );

  bind jd_demod_top tb_stream_checker u_stream_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .chz_dmd_tdata   (chz_dmd_tdata),
      .chz_dmd_tdest   (chz_dmd_tdest),
      .chz_dmd_tvalid  (chz_dmd_tvalid),
      .dmd_chz_tready  (dmd_chz_tready),
      .dmd_dec_tdata   (dmd_dec_tdata),
      .dmd_dec_tuser   (dmd_dec_tuser),
      .dmd_dec_tdest   (dmd_dec_tdest),
      .dmd_dec_tvalid  (dmd_dec_tvalid),
      .dec_dmd_tready  (dec_dmd_tready),
      .host_dmd_awaddr (host_dmd_awaddr),
      .host_dmd_awvalid(host_dmd_awvalid),
      .dmd_host_awready(dmd_host_awready),
      .host_dmd_wdata  (host_dmd_wdata),
      .host_dmd_wvalid (host_dmd_wvalid),
      .dmd_host_wready (dmd_host_wready),
      .dmd_host_bresp  (dmd_host_bresp),
      .dmd_host_bvalid (dmd_host_bvalid),
      .host_dmd_bready (host_dmd_bready),
      .host_dmd_araddr (host_dmd_araddr),
      .host_dmd_arvalid(host_dmd_arvalid),
      .dmd_host_arready(dmd_host_arready),
      .dmd_host_rdata  (dmd_host_rdata),
      .dmd_host_rresp  (dmd_host_rresp),
      .dmd_host_rvalid (dmd_host_rvalid),
      .host_dmd_rready (host_dmd_rready),
      .dmd_host_irq    (dmd_host_irq)
  );

  tb_channelizer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_channelizer (
      .clk           (clk),
      .chz_dmd_tdata (chz_dmd_tdata),
      .chz_dmd_tdest (chz_dmd_tdest),
      .chz_dmd_tvalid(chz_dmd_tvalid),
      .dmd_chz_tready(dmd_chz_tready)
  );

  tb_decoder u_decoder (
      .clk           (clk),
      .dmd_dec_tvalid(dmd_dec_tvalid),
      .dec_dmd_tready(dec_dmd_tready)
  );

  tb_axil_if u_host (.clk(clk));

  `include "tb_axil_connect.svh"

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Settings
  string test_name;
  string run_dir;
  string pilot_file;
  longint unsigned seed;
  longint run_cycles;
  int host_delay;
  longint watchdog_cycles;
  real esn0_db;
  real ser_limit;
  int constellation;
  int hierarchical;
  real amplitude;
  int initial_gain;
  real iq_gain_db;
  real iq_phase_deg;

  // Logs
  int inputs_log;
  int outputs_log;
  int host_log;
  int symbols_log = 0;
  int error_count = 0;
  int error_limit = 30;
  longint cycle = 0;
  longint reset_cycles[$];

  // Set by a scenario whose sink is always ready and which drains no channel, so the model
  // can place every status report in its cycle
  bit status_reads_exact = 0;

  // Further key=value lines of meta.txt that a scenario gives the model
  string meta_lines[$];

  // Channel state seen by the testbench
  bit enabled[NUM_CHANNELS];
  bit ever_enabled[NUM_CHANNELS];
  bit count_checked[NUM_CHANNELS];
  int drain_left[NUM_CHANNELS];
  longint beats[NUM_CHANNELS];
  longint beats_base[NUM_CHANNELS];
  longint symbol_base[NUM_CHANNELS];
  bit discards_expected = 0;
  longint beats_at_reset = 0;
  longint input_base[NUM_CHANNELS];
  longint since_frame_start[NUM_CHANNELS];
  bit previous_start_locked[NUM_CHANNELS];
  int frame_starts_locked[NUM_CHANNELS];
  int spacing_errors[NUM_CHANNELS];
  int slip_reports[NUM_CHANNELS];
  int slip_steps[NUM_CHANNELS];
  bit phase_lock_seen[NUM_CHANNELS];
  int phase_lock_drops[NUM_CHANNELS];
  int sign_errors[NUM_CHANNELS];
  int field_errors[NUM_CHANNELS];
  longint accepted_at_reset[NUM_CHANNELS];
  longint beats_total = 0;

  // Frame being collected for the decision check
  bit collecting[NUM_CHANNELS];
  byte unsigned frame_labels[NUM_CHANNELS][$];
  byte unsigned frame_constellations[NUM_CHANNELS][$];
  int frames_checked[NUM_CHANNELS];
  longint symbols_checked[NUM_CHANNELS];
  longint symbol_errors[NUM_CHANNELS];
  int constellation_misses[NUM_CHANNELS];
  int frames_unmatched[NUM_CHANNELS];
  int skip_frames[NUM_CHANNELS];
  int first_failure_reported[NUM_CHANNELS];
  bit frame_phase_locks[NUM_CHANNELS][$];
  longint frame_start_index[NUM_CHANNELS];

  // Matched frames, one entry a frame
  bit frame_report[NUM_CHANNELS];
  longint matched_frames[NUM_CHANNELS][$];
  int matched_constellations[NUM_CHANNELS][$];
  int matched_errors[NUM_CHANNELS][$];
  int matched_mismatches[NUM_CHANNELS][$];
  int matched_unlocked[NUM_CHANNELS][$];
  int matched_reported[NUM_CHANNELS][$];
  int matched_order[NUM_CHANNELS][$];
  longint unmatched_starts[NUM_CHANNELS][$];
  int unmatched_reported[NUM_CHANNELS][$];
  longint symbol_shift[NUM_CHANNELS];
  bit symbol_shift_known[NUM_CHANNELS];
  int frame_lock_drops[NUM_CHANNELS];
  bit frame_lock_seen[NUM_CHANNELS];
  longint locked_starts[NUM_CHANNELS][$];

  // Labels ahead of the first collected frame, judged over the last lead_length symbols when
  // lead_length is set
  int lead_length = 0;
  byte unsigned lead_labels[NUM_CHANNELS][$];
  bit lead_closed[NUM_CHANNELS];
  longint lead_end_index[NUM_CHANNELS];
  int lead_errors[NUM_CHANNELS];
  int lead_quarter[NUM_CHANNELS];
  longint lead_frame[NUM_CHANNELS];

  // Strobe rhythm read from the beat spacing of a channel with evenly spaced samples
  real rhythm_period[NUM_CHANNELS];
  longint last_beat_cycle[NUM_CHANNELS];
  longint rhythm_symbols[NUM_CHANNELS][$];
  int rhythm_gaps[NUM_CHANNELS][$];
  int rhythm_irregular[NUM_CHANNELS];

  // Report a failure, and only count it past the limit
  function automatic void fail(input string text);
    error_count++;
    if (error_count <= error_limit) $display("ERROR: cycle %0d: %s", cycle, text);
    if (error_count == error_limit)
      $display("ERROR: %0d errors, further ones are counted only", error_limit);
  endfunction

  function automatic logic [13:0] channel_address(input int channel, input logic [13:0] offset);
    return CHANNEL_BASE + CHANNEL_STRIDE * 14'(channel) + offset;
  endfunction

  // Write a register and expect OKAY
  task automatic write_register(input logic [13:0] address, input logic [31:0] data);
    logic [1:0] response;
    u_host.write(address, data, response);
    if (response !== 2'b00)
      fail($sformatf("write of %08x to %04x answered %0d", data, address, response));
  endtask

  // Read a register and expect OKAY
  task automatic read_register(input logic [13:0] address, output logic [31:0] data);
    logic [1:0] response;
    u_host.read(address, data, response);
    if (response !== 2'b00) fail($sformatf("read of %04x answered %0d", address, response));
    if ($isunknown(data)) fail($sformatf("read of %04x gave unknown bits %08x", address, data));
  endtask

  function automatic logic [31:0] mode_word(input int mode, input int hierarchical_on);
    return 32'(mode) | (32'(DETECTOR_E3) << 4) | (32'(hierarchical_on) << 8) | (32'd3 << 9);
  endfunction

  function automatic logic [31:0] iq_mode_bits(input bit enable, input bit hold, input int rate);
    return (enable ? MODE_IQ_ENABLE : 32'h0) | (hold ? MODE_IQ_HOLD : 32'h0) |
        (32'(rate) << MODE_IQ_RATE_LSB);
  endfunction

  // Commit a channel's configuration while disabled, then enable it
  task automatic start_channel(input int channel, input int mode, input int hierarchical_on);
    start_channel_word(channel, mode_word(mode, hierarchical_on));
  endtask

  task automatic start_channel_word(input int channel, input logic [31:0] mode_value);
    start_channel_gain(channel, mode_value, 32'h0200_0000 | 32'(initial_gain));
  endtask

  task automatic start_channel_gain(input int channel, input logic [31:0] mode_value,
                                    input logic [31:0] gain_value);
    write_register(channel_address(channel, CFG_MODE_OFFSET), mode_value);
    write_register(channel_address(channel, CFG_GAIN_OFFSET), gain_value);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_COMMIT);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE);
    enabled[channel] = 1;
    ever_enabled[channel] = 1;
    count_checked[channel] = 1;
    input_base[channel] = u_channelizer.accepted[channel];
    beats_base[channel] = beats[channel];
    u_channelizer.schedule.paused[channel] = 0;
  endtask

  // Hold a carrier back until none of its samples is on the way
  task automatic pause_channel(input int channel);
    u_channelizer.schedule.paused[channel] = 1;
    while (chz_dmd_tvalid && chz_dmd_tdest == 6'(channel)) @(posedge clk);
    wait_cycles(16);
  endtask

  // Poll CTRL until RESTART and DRAIN read 0
  task automatic wait_clear(input int channel);
    logic [31:0] value;
    for (int attempt = 0; attempt < 200; attempt++) begin
      read_register(channel_address(channel, CTRL_OFFSET), value);
      if ((value & (CTRL_RESTART | CTRL_DRAIN)) == 0) return;
      wait_cycles(32);
    end
    fail($sformatf("channel %0d: RESTART or DRAIN still reads 1 after 200 polls", channel));
  endtask

  // Disable a channel, which drains and clears it
  task automatic stop_channel(input int channel);
    logic [31:0] value;
    pause_channel(channel);
    write_register(channel_address(channel, CTRL_OFFSET), 32'h0);
    enabled[channel] = 0;
    drain_left[channel] = DRAIN_ALLOWANCE;
    count_checked[channel] = 0;
    wait_clear(channel);
    read_register(channel_address(channel, SYMBOL_COUNT_OFFSET), value);
    symbol_base[channel] = longint'(value);
  endtask

  // Restart a channel with its samples held back until the clear
  task automatic restart_channel(input int channel);
    logic [31:0] value;
    pause_channel(channel);
    write_register(channel_address(channel, CTRL_OFFSET), CTRL_ENABLE | CTRL_RESTART);
    collecting[channel] = 0;
    since_frame_start[channel] = -1;
    previous_start_locked[channel] = 0;
    phase_lock_seen[channel] = 0;
    frame_lock_seen[channel] = 0;
    wait_clear(channel);
    wait_cycles(64);

    // Count symbols and beats afresh, because SYMBOL_COUNT survives the restart
    read_register(channel_address(channel, SYMBOL_COUNT_OFFSET), value);
    symbol_base[channel] = longint'(value);
    input_base[channel] = u_channelizer.accepted[channel];
    beats_base[channel] = beats[channel];
    u_channelizer.schedule.paused[channel] = 0;
  endtask

  // Make a carrier with the common impairments
  function automatic tb_carrier make_carrier(input int channel, input real rate,
                                             input int first_constellation);
    tb_carrier carrier;
    carrier = u_channelizer.make_carrier(channel, seed);
    carrier.constellation_sequence.push_back(first_constellation);
    carrier.esn0_db = esn0_db;
    carrier.amplitude = amplitude;
    carrier.initial_phase = 2.0 * PI * carrier.data_rng.uniform();
    carrier.timing_offset = carrier.data_rng.uniform();
    carrier.frame_offset = carrier.data_rng.below(FRAME_LENGTH);
    carrier.freq_offset = 0.004 * (carrier.data_rng.uniform() - 0.5);
    carrier.clock_offset_ppm = 100.0 * (carrier.data_rng.uniform() - 0.5);
    carrier.phase_noise_variance = 1.0e-6;
    carrier.iq_gain_db = iq_gain_db;
    carrier.iq_phase_deg = iq_phase_deg;
    carrier.symbol_log = symbols_log;
    u_channelizer.schedule.add(channel, rate, real'(channel % 4));
    return carrier;
  endfunction

  // Record every carrier's settings for later measurements
  task automatic write_carriers();
    int file;
    tb_carrier carrier;
    file = $fopen({run_dir, "/carriers.txt"}, "w");
    $fdisplay(
        file,
        "# channel esn0_db freq_offset initial_phase phase_noise timing_offset clock_offset_ppm rolloff amplitude frame_offset iq_gain_db iq_phase_deg");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      carrier = u_channelizer.carriers[c];
      if (carrier == null) continue;
      $fdisplay(file, "%0d %0.3f %0.9f %0.9f %0.3e %0.9f %0.3f %0.3f %0.4f %0d %0.3f %0.3f", c,
                carrier.esn0_db, carrier.freq_offset, carrier.initial_phase,
                carrier.phase_noise_variance, carrier.timing_offset, carrier.clock_offset_ppm,
                carrier.rolloff, carrier.amplitude, carrier.frame_offset, carrier.iq_gain_db,
                carrier.iq_phase_deg);
    end
    $fclose(file);
  endtask

  // Log and check every beat
  always @(posedge clk) begin
    cycle = edge_index($time);
    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog: no end within %0d cycles", watchdog_cycles));
      finish_test();
    end
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("progress: cycle %0d, %0d samples in, %0d beats out, %0d errors", cycle,
               u_channelizer.accepted_total, beats_total, error_count);
    end
    if (rst_n && chz_dmd_tvalid && dmd_chz_tready) begin
      $fdisplay(inputs_log, "%0d %02x %08x", cycle, chz_dmd_tdest, chz_dmd_tdata);
    end
    if (rst_n && dmd_dec_tvalid && dec_dmd_tready) begin
      $fdisplay(outputs_log, "%0d %02x %012x %03x", cycle, dmd_dec_tdest, dmd_dec_tdata,
                dmd_dec_tuser);
      check_beat(int'(dmd_dec_tdest), dmd_dec_tdata, dmd_dec_tuser);
    end
  end

  function automatic int llr_value(input logic [47:0] data, input int index);
    logic signed [5:0] field;
    field = data[6*index+:6];
    return int'(field);
  endfunction

  // Check one output beat against the rules of the interface
  function automatic void check_beat(input int channel, input logic [47:0] data,
                                     input logic [8:0] user);
    int beat_constellation;
    int hard;
    int count;
    bit frame_start;
    bit pilot;
    bit phase_lock;
    bit frame_lock;
    int slip;
    int llr;
    longint index;
    beats[channel]++;
    beats_total++;
    index = beats[channel] - beats_base[channel] - 1;
    frame_start = user[0];
    pilot = user[1];
    beat_constellation = int'(user[3:2]);
    phase_lock = user[4];
    frame_lock = user[5];
    slip = int'(user[8:6]);
    hard = int'(data[41:36]);
    count = bits_per_symbol(beat_constellation);

    // Channel must be enabled or draining
    if (!ever_enabled[channel])
      fail($sformatf("beat on channel %0d, which was never enabled", channel));
    else if (!enabled[channel]) begin
      drain_left[channel]--;
      if (drain_left[channel] < 0)
        fail($sformatf("beat %0d on disabled channel %0d past its drain", beats[channel], channel));
    end

    // Fields unused by the constellation are zero and LLR signs agree with the decision
    if (hard >= (1 << count)) begin
      field_errors[channel]++;
      if (field_errors[channel] <= 3)
        fail($sformatf(
             "channel %0d beat %0d: label %0d too wide for %s",
             channel,
             beats[channel],
             hard,
             constellation_name(
                 beat_constellation
             )
             ));
    end
    for (int k = 0; k < 6; k++) begin
      llr = llr_value(data, k);
      if (k >= count && llr != 0) begin
        field_errors[channel]++;
        if (field_errors[channel] <= 3)
          fail($sformatf(
               "channel %0d beat %0d: unused LLR %0d is %0d", channel, beats[channel], k, llr));
      end
      if (llr == -32) begin
        field_errors[channel]++;
        if (field_errors[channel] <= 3)
          fail($sformatf(
               "channel %0d beat %0d: LLR %0d is -32, past the saturation",
               channel,
               beats[channel],
               k
               ));
      end
      if (k < count && ((llr > 0 && ((hard >> k) & 1) != 0) || (llr < 0 && ((hard >> k) & 1) == 0))) begin
        sign_errors[channel]++;
        if (sign_errors[channel] <= 3)
          fail($sformatf(
               "channel %0d beat %0d: LLR %0d is %0d but label bit is %0d",
               channel,
               beats[channel],
               k,
               llr,
               (hard >> k) & 1
               ));
      end
    end

    if (rhythm_period[channel] > 0.0) note_rhythm(channel, index);

    // Frame lock once seen should hold
    if (frame_lock) frame_lock_seen[channel] = 1;
    else if (frame_lock_seen[channel]) begin
      frame_lock_drops[channel]++;
      frame_lock_seen[channel] = 0;
    end

    // Phase lock once seen should hold
    if (phase_lock) phase_lock_seen[channel] = 1;
    else if (phase_lock_seen[channel]) begin
      phase_lock_drops[channel]++;
      phase_lock_seen[channel] = 0;
    end

    if (slip != 0 && !frame_start) begin
      field_errors[channel]++;
      if (field_errors[channel] <= 3)
        fail($sformatf(
             "channel %0d beat %0d: slip %0d off a frame start", channel, beats[channel], slip));
    end

    // Keep the latest labels ahead of the first frame start under frame lock
    if (lead_length > 0 && !lead_closed[channel]) begin
      if (frame_start && frame_lock) begin
        lead_closed[channel] = 1;
        lead_end_index[channel] = index;
      end else begin
        lead_labels[channel].push_back(byte'(hard));
        if (lead_labels[channel].size() > FRAME_LENGTH) void'(lead_labels[channel].pop_front());
      end
    end

    // Frame structure under frame lock, forgotten when the lock drops
    if (!frame_lock) begin
      previous_start_locked[channel] = 0;
      collecting[channel] = 0;
      since_frame_start[channel] = -1;
    end
    if (frame_start) begin
      if (!pilot)
        fail($sformatf(
             "channel %0d beat %0d: frame start without the pilot flag", channel, beats[channel]));
      if (slip != 0) begin
        slip_reports[channel]++;
        slip_steps[channel] += slip;
      end
      if (frame_lock && previous_start_locked[channel] && since_frame_start[channel] != FRAME_LENGTH) begin
        spacing_errors[channel]++;
        fail($sformatf(
             "channel %0d beat %0d: frame starts %0d symbols apart, expected %0d",
             channel,
             beats[channel],
             since_frame_start[channel],
             FRAME_LENGTH
             ));
      end
      if (collecting[channel]) finish_frame(channel);
      previous_start_locked[channel] = frame_lock;
      frame_starts_locked[channel] += frame_lock ? 1 : 0;
      if (frame_lock) locked_starts[channel].push_back(index);
      since_frame_start[channel] = 0;
      collecting[channel] = frame_lock;
      frame_start_index[channel] = index;
      frame_labels[channel].delete();
      frame_constellations[channel].delete();
      frame_phase_locks[channel].delete();
    end
    if (since_frame_start[channel] >= 0) begin
      if (frame_lock && previous_start_locked[channel] && since_frame_start[channel] < FRAME_LENGTH) begin
        if (pilot != (since_frame_start[channel] < PILOT_LENGTH)) begin
          fail($sformatf(
               "channel %0d beat %0d: pilot flag %0d at frame position %0d",
               channel,
               beats[channel],
               pilot,
               since_frame_start[channel]
               ));
        end
        if (pilot && beat_constellation != CONST_QPSK) begin
          fail($sformatf(
               "channel %0d beat %0d: pilot reported as %s",
               channel,
               beats[channel],
               constellation_name(
                   beat_constellation
               )
               ));
        end
      end
      since_frame_start[channel]++;
    end
    if (collecting[channel]) begin
      frame_labels[channel].push_back(byte'(hard));
      frame_constellations[channel].push_back(byte'(beat_constellation));
      frame_phase_locks[channel].push_back(phase_lock);
      if (frame_labels[channel].size() == FRAME_LENGTH) finish_frame(channel);
    end
  endfunction

  // Read a skip or stuff from the spacing of a channel's beats
  function automatic void note_rhythm(input int channel, input longint index);
    int gap;
    if (last_beat_cycle[channel] >= 0) begin
      gap = int'(real'(cycle - last_beat_cycle[channel]) / rhythm_period[channel]);
      if (gap == 1 || gap == 3) begin
        rhythm_symbols[channel].push_back(index + HOLD_DEPTH);
        rhythm_gaps[channel].push_back(gap);
      end else if (gap != 2) begin
        rhythm_irregular[channel]++;
      end
    end
    last_beat_cycle[channel] = cycle;
  endfunction

  // Label of a point turned counterclockwise by a number of quarter turns
  function automatic int rotated_label(input int constellation, input int label,
                                       input int quarters);
    real re;
    real im;
    real turned;
    real point_re;
    real point_im;
    real distance;
    real best_distance;
    int  best;
    map_label(constellation, label, re, im);
    for (int q = 0; q < quarters; q++) begin
      turned = re;
      re = -im;
      im = turned;
    end
    best = label;
    best_distance = -1.0;
    for (int candidate = 0; candidate < (1 << bits_per_symbol(constellation)); candidate++) begin
      map_label(constellation, candidate, point_re, point_im);
      distance = (point_re - re) * (point_re - re) + (point_im - im) * (point_im - im);
      if (best_distance < 0.0 || distance < best_distance) begin
        best = candidate;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  // Match a received frame to the transmitted frame it is closest to
  function automatic void finish_frame(input int channel);
    tb_carrier carrier;
    longint first;
    longint best_first;
    int best_errors;
    int errors;
    longint lead_start;
    bit lead_ready;
    int expected;
    int payload_constellation;
    int reported;
    int payload_errors;
    int mismatches;
    int unlocked;
    collecting[channel] = 0;
    carrier = u_channelizer.carriers[channel];
    if (carrier == null || frame_labels[channel].size() != FRAME_LENGTH) return;
    if (skip_frames[channel] > 0) begin
      skip_frames[channel]--;
      return;
    end
    best_errors = FRAME_LENGTH + 1;
    best_first = -1;
    first = (FRAME_LENGTH - longint'(carrier.frame_offset)) % FRAME_LENGTH;
    while (first + FRAME_LENGTH <= carrier.symbols_sent()) begin
      errors = 0;
      for (int i = 0; i < FRAME_LENGTH && errors < best_errors; i++) begin
        if (carrier.label_at(first + i) != int'(frame_labels[channel][i])) errors++;
      end
      if (errors < best_errors) begin
        best_errors = errors;
        best_first  = first;
      end
      first += FRAME_LENGTH;
    end
    frames_checked[channel]++;
    if (best_first < 0 || best_errors > FRAME_LENGTH / 4) begin
      frames_unmatched[channel]++;
      unmatched_starts[channel].push_back(frame_start_index[channel]);
      unmatched_reported[channel].push_back(int'(frame_constellations[channel][FRAME_LENGTH-1]));
      if (first_failure_reported[channel] < 3) begin
        first_failure_reported[channel]++;
        $display(
            "note: channel %0d frame %0d matches no transmitted frame (%0d label differences at best)",
            channel, frames_checked[channel], best_errors);
      end
      return;
    end
    payload_constellation = carrier.constellation_at(best_first + PILOT_LENGTH);
    reported = int'(frame_constellations[channel][FRAME_LENGTH-1]);
    if (reported != payload_constellation) constellation_misses[channel]++;
    // Count payload errors only, because the pilots of a block are decided before its quadrant step
    symbols_checked[channel] += PAYLOAD_LENGTH;
    payload_errors = 0;
    mismatches = 0;
    unlocked = 0;
    for (int i = 0; i < FRAME_LENGTH; i++) begin
      if (!frame_phase_locks[channel][i]) unlocked++;
      if (i < PILOT_LENGTH) continue;
      if (carrier.label_at(best_first + i) != int'(frame_labels[channel][i])) payload_errors++;
      if (carrier.constellation_at(best_first + i) != int'(frame_constellations[channel][i]))
        mismatches++;
    end
    symbol_errors[channel] += payload_errors;
    matched_frames[channel].push_back(carrier.frame_number(best_first));
    matched_constellations[channel].push_back(payload_constellation);
    matched_errors[channel].push_back(payload_errors);
    matched_mismatches[channel].push_back(mismatches);
    matched_unlocked[channel].push_back(unlocked);
    matched_reported[channel].push_back(reported);
    matched_order[channel].push_back(frames_checked[channel]);
    symbol_shift[channel] = best_first - frame_start_index[channel];
    symbol_shift_known[channel] = 1;

    // Judge the payload symbols just ahead of the first collected frame by the symbol shift of
    // the first matched one, which need not be the same frame. They precede the first pilot
    // block that resolves the rotation, so take the best quadrant.
    lead_start = lead_end_index[channel] + symbol_shift[channel];
    lead_ready = lead_length > 0 && lead_errors[channel] < 0 && lead_closed[channel] &&
        matched_frames[channel].size() == 1 && lead_labels[channel].size() >= lead_length &&
        lead_start >= longint'(lead_length);
    if (lead_ready && carrier.frame_position(lead_start) == 0) begin
      for (int quarter = 0; quarter < 4; quarter++) begin
        errors = 0;
        for (int k = 1; k <= lead_length; k++) begin
          expected = rotated_label(carrier.constellation_at(lead_start - k),
                                   carrier.label_at(lead_start - k), quarter);
          if (expected != int'(lead_labels[channel][lead_labels[channel].size()-k])) errors++;
        end
        if (lead_errors[channel] < 0 || errors < lead_errors[channel]) begin
          lead_errors[channel]  = errors;
          lead_quarter[channel] = quarter;
        end
      end
      lead_frame[channel] = carrier.frame_number(lead_start) - 1;
    end
    if (frame_report[channel]) begin
      $display(
          "frame: channel %0d transmitted frame %0d (%s), %0d payload label errors, %0d beats in another constellation, %0d beats without phase lock",
          channel, carrier.frame_number(best_first), constellation_name(payload_constellation),
          payload_errors, mismatches, unlocked);
    end
    if (best_errors > 0 && first_failure_reported[channel] < 3) begin
      first_failure_reported[channel]++;
      for (int i = 0; i < FRAME_LENGTH; i++) begin
        if (carrier.label_at(best_first + i) != int'(frame_labels[channel][i])) begin
          $display(
              "note: seed %0d channel %0d transmitted symbol %0d: label expected %0d, seen %0d (%0d differences in the frame)",
              seed, channel, best_first + i, carrier.label_at(best_first + i),
              frame_labels[channel][i], best_errors);
          break;
        end
      end
    end
  endfunction

  // Wait for a channel's accepted sample count
  task automatic wait_samples(input int channel, input longint count);
    while (u_channelizer.accepted[channel] < count) @(posedge clk);
  endtask

  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  // Apply reset for a number of cycles, asserted and released between edges
  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    reset_cycles.push_back(edge_index($time + CLOCK_PERIOD / 2));
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    reset_cycles.push_back(edge_index($time + CLOCK_PERIOD / 2));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      enabled[c] = 0;
      count_checked[c] = 0;
      collecting[c] = 0;
      since_frame_start[c] = -1;
      previous_start_locked[c] = 0;
      phase_lock_seen[c] = 0;
      frame_lock_seen[c] = 0;
      accepted_at_reset[c] = u_channelizer.accepted[c];
      symbol_base[c] = 0;
    end
    beats_at_reset = beats_total;
  endtask

  // Stop the source and let the pipeline and the egress empty
  task automatic settle();
    u_channelizer.running = 0;
    u_decoder.ready_per_mille = 1000;
    while (u_channelizer.chz_dmd_tvalid) @(posedge clk);
    wait_cycles(4 * jd_pkg::PASS_LATENCY + 4 * jd_pkg::EGRESS_DEPTH);
  endtask

  // Check symbol counts, input counts and the beats of every channel
  task automatic check_counts();
    logic [31:0] value;
    longint samples;
    longint symbols;
    longint expected_beats;
    settle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (count_checked[c]) begin
        read_register(channel_address(c, SYMBOL_COUNT_OFFSET), value);
        symbols = (longint'(value) - symbol_base[c]) & 64'hFFFF_FFFF;
        samples = u_channelizer.accepted[c] - input_base[c];
        expected_beats = symbols > HOLD_DEPTH ? symbols - HOLD_DEPTH : 0;
        $display("counts: channel %0d took %0d samples, SYMBOL_COUNT %0d, %0d beats out", c,
                 samples, symbols, beats[c] - beats_base[c]);
        if (beats[c] - beats_base[c] != expected_beats) begin
          fail($sformatf(
               "channel %0d: %0d beats out, but SYMBOL_COUNT %0d less the hold depth %0d gives %0d",
               c,
               beats[c] - beats_base[c],
               symbols,
               HOLD_DEPTH,
               expected_beats
               ));
        end
        if (symbols * 2 > samples + samples / 50 + 8 || symbols * 2 < samples - samples / 50 - 8) begin
          fail($sformatf(
               "channel %0d: SYMBOL_COUNT %0d is not about half of %0d samples", c, symbols, samples
               ));
        end
      end
    end
    read_register(INPUT_COUNT_ADDRESS, value);
    $display("counts: INPUT_COUNT %0d, testbench accepted %0d since the last reset", value,
             u_channelizer.accepted_total - total_at_reset());
    if (longint'(value) != (u_channelizer.accepted_total - total_at_reset()) % (64'd1 << 32)) begin
      fail($sformatf(
           "INPUT_COUNT %0d, but %0d samples were accepted",
           value,
           u_channelizer.accepted_total - total_at_reset()
           ));
    end
    read_register(OUTPUT_COUNT_ADDRESS, value);
    $display("counts: OUTPUT_COUNT %0d, testbench took %0d beats since the last reset", value,
             beats_total - beats_at_reset);
    if (longint'(value) != (beats_total - beats_at_reset) % (64'd1 << 32)) begin
      fail($sformatf(
           "OUTPUT_COUNT %0d, but %0d beats were taken", value, beats_total - beats_at_reset));
    end
    read_register(DISCARD_COUNT_ADDRESS, value);
    $display("counts: DISCARD_COUNT %0d", value);
    if (!discards_expected && value !== 32'h0)
      fail($sformatf("DISCARD_COUNT %0d, but every sample went to an enabled channel", value));
  endtask

  // Check identification, capability and unmapped addresses
  task automatic check_register_map();
    logic [31:0] value;
    logic [ 1:0] response;
    read_register(ID_ADDRESS, value);
    if (value !== ID_VALUE) fail($sformatf("ID reads %08x, expected %08x", value, ID_VALUE));
    read_register(CAPABILITY_ADDRESS, value);
    if (value !== {16'(HOLD_DEPTH), 8'd3, 8'(NUM_CHANNELS)})
      fail($sformatf("CAPABILITY reads %08x", value));
    foreach (UNMAPPED_ADDRESSES[i]) begin
      u_host.read(UNMAPPED_ADDRESSES[i], value, response);
      if (response !== 2'b10 || value !== 32'h0)
        fail($sformatf(
             "read of unmapped %04x gave %08x answered %0d", UNMAPPED_ADDRESSES[i], value, response
             ));
      u_host.write(UNMAPPED_ADDRESSES[i], 32'hFFFF_FFFF, response);
      if (response !== 2'b10)
        fail($sformatf("write to unmapped %04x answered %0d", UNMAPPED_ADDRESSES[i], response));
    end
    read_register(channel_address(5, CFG_MODE_OFFSET), value);
    if (value !== 32'h0000_0621)
      fail($sformatf("CFG_MODE of channel 5 reads %08x after reset", value));
    read_register(channel_address(5, CFG_PHASE_LOOP_OFFSET), value);
    if (value !== 32'h0000_2E26)
      fail($sformatf("CFG_PHASE_LOOP of channel 5 reads %08x after reset", value));
  endtask

  function automatic longint total_at_reset();
    longint total;
    total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) total += accepted_at_reset[c];
    return total;
  endfunction

  // Summarize the decision checks of every channel that was enabled
  function automatic void report_channels();
    real rate;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ever_enabled[c] && (beats[c] > 0 || frames_checked[c] > 0)) begin
        rate = symbols_checked[c] == 0 ? 0.0 : real'(symbol_errors[c]) / real'(symbols_checked[c]);
        $display(
            "channel %0d: %0d beats, %0d locked frame starts, %0d frames checked, symbol error rate %0.2e, %0d unmatched, %0d constellation misses, %0d slips reported, %0d phase-lock drops",
            c, beats[c], frame_starts_locked[c], frames_checked[c], rate, frames_unmatched[c],
            constellation_misses[c], slip_reports[c], phase_lock_drops[c]);
      end
    end
  endfunction

  // Require decisions on a channel to be good over its locked frames
  function automatic void expect_decisions(input int channel, input int frames_needed,
                                           input real limit, input int unmatched_allowed,
                                           input int misses_allowed);
    real rate;
    if (frames_checked[channel] - frames_unmatched[channel] < frames_needed) begin
      fail($sformatf(
           "channel %0d: %0d frames checked under frame lock, %0d needed",
           channel,
           frames_checked[channel] - frames_unmatched[channel],
           frames_needed
           ));
      return;
    end
    rate = real'(symbol_errors[channel]) / real'(symbols_checked[channel]);
    if (rate > limit)
      fail($sformatf(
           "channel %0d: symbol error rate %0.2e over the limit %0.2e", channel, rate, limit));
    if (frames_unmatched[channel] > unmatched_allowed)
      fail($sformatf(
           "channel %0d: %0d locked frames match no transmitted frame",
           channel,
           frames_unmatched[channel]
           ));
    if (constellation_misses[channel] > misses_allowed)
      fail($sformatf(
           "channel %0d: %0d frames reported with the wrong constellation",
           channel,
           constellation_misses[channel]
           ));
  endfunction

  // Compare a locked channel's status with what its carrier was given
  task automatic check_channel_status(input int channel, input int expected_constellation);
    logic [31:0] status;
    logic [31:0] freq;
    logic [31:0] gain;
    real measured_freq;
    real ideal_gain;
    tb_carrier carrier;
    carrier = u_channelizer.carriers[channel];
    read_register(channel_address(channel, STATUS_OFFSET), status);
    read_register(channel_address(channel, FREQ_OFFSET), freq);
    read_register(channel_address(channel, GAIN_OFFSET), gain);
    measured_freq = real'($signed(freq)) / 2147483648.0;
    ideal_gain = 4096.0 / (carrier.level_at(carrier.symbols_sent() - 1) * CORDIC_GAIN);
    $display(
        "status: channel %0d STATUS %08x, FREQ %0.6f cycle a symbol (set %0.6f), GAIN %0d (ideal %0.0f)",
        channel, status, measured_freq, carrier.freq_offset, gain[15:0], ideal_gain);
    if (status[0] !== 1'b1 || status[1] !== 1'b1 || status[11] !== 1'b1) begin
      fail($sformatf(
           "channel %0d: STATUS %08x lacks enable, frame lock or a filled hold buffer",
           channel,
           status
           ));
    end
    if (expected_constellation >= 0 && int'(status[4:3]) != expected_constellation) begin
      fail($sformatf(
           "channel %0d: STATUS reports %s, the carrier sends %s",
           channel,
           constellation_name(
               int'(status[4:3])
           ),
           constellation_name(
               expected_constellation
           )
           ));
    end
    if (measured_freq - carrier.freq_offset > FREQ_TOLERANCE || carrier.freq_offset - measured_freq > FREQ_TOLERANCE) begin
      fail($sformatf(
           "channel %0d: FREQ gives %0.6f cycle a symbol, the offset is %0.6f",
           channel,
           measured_freq,
           carrier.freq_offset
           ));
    end
    if (real'(gain[15:0]) > 1.1 * ideal_gain || real'(gain[15:0]) < 0.9 * ideal_gain) begin
      fail($sformatf(
           "channel %0d: GAIN %0d is not within 10 %% of %0.0f, which gives unit symbol energy",
           channel,
           gain[15:0],
           ideal_gain
           ));
    end
  endtask

  // Write the run description for the model
  task automatic write_meta();
    int meta;
    meta = $fopen({run_dir, "/meta.txt"}, "w");
    $fdisplay(meta, "test=%s", test_name);
    $fdisplay(meta, "seed=%0d", seed);
    $fdisplay(meta, "channels=%0d", NUM_CHANNELS);
    $fdisplay(meta, "hold_depth=%0d", HOLD_DEPTH);
    $fdisplay(meta, "pilot_file=%s", pilot_file);
    $fdisplay(meta, "cycles=%0d", cycle);
    $fdisplay(meta, "reset_cycles=%s", reset_text());
    $fdisplay(meta, "input_beats=%0d", u_channelizer.accepted_total);
    $fdisplay(meta, "output_beats=%0d", beats_total);
    if (status_reads_exact) $fdisplay(meta, "status_reads=exact");
    foreach (meta_lines[i]) $fdisplay(meta, "%s", meta_lines[i]);
    $fclose(meta);
  endtask

  function automatic string reset_text();
    string text;
    text = "";
    foreach (reset_cycles[i]) text = {text, i == 0 ? "" : ",", $sformatf("%0d", reset_cycles[i])};
    return text;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_test();
    report_channels();
    $display(
        "summary: %0d cycles, %0d samples in, %0d beats out, %0d input stall cycles, %0d output stall cycles",
        cycle, u_channelizer.accepted_total, beats_total, u_channelizer.stall_cycles,
        u_decoder.stall_cycles);
    write_meta();
    write_carriers();
    if (symbols_log != 0) $fclose(symbols_log);
    $fclose(inputs_log);
    $fclose(outputs_log);
    $fclose(host_log);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", error_count);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  `include "tb_top_coverage.svh"
  `include "tb_top_scenarios.svh"

  initial begin
    // Assert reset by a clear edge before the first clock edge, so a random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_cycles.push_back(1);
    if (!$value$plusargs("test=%s", test_name)) test_name = "single";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", run_dir)) run_dir = "build/tb/top";
    if (!$value$plusargs("pilot_file=%s", pilot_file))
      pilot_file = "dv/tests/cases/pilot_sequence.hex";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 60000;
    if (!$value$plusargs("host_delay=%d", host_delay)) host_delay = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = run_cycles * 2 + 50000;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 25.0;
    if (!$value$plusargs("ser=%f", ser_limit)) ser_limit = 1.0e-3;
    if (!$value$plusargs("errors_shown=%d", error_limit)) error_limit = 30;
    if (!$value$plusargs("constellation=%d", constellation)) constellation = CONST_QPSK;
    if (!$value$plusargs("hierarchical=%d", hierarchical)) hierarchical = 0;
    if (!$value$plusargs("amplitude=%f", amplitude)) amplitude = 0.25;
    if (!$value$plusargs("iq_gain_db=%f", iq_gain_db)) iq_gain_db = 0.0;
    if (!$value$plusargs("iq_phase_deg=%f", iq_phase_deg)) iq_phase_deg = 0.0;

    // Start the gain where the derotated symbols have unit energy, CORDIC gain included
    if (!$value$plusargs("gain=%h", initial_gain))
      initial_gain = int'(4096.0 / (amplitude * CORDIC_GAIN));
    load_pilots(pilot_file);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      enabled[c] = 0;
      ever_enabled[c] = 0;
      count_checked[c] = 0;
      drain_left[c] = 0;
      beats[c] = 0;
      beats_base[c] = 0;
      input_base[c] = 0;
      since_frame_start[c] = -1;
      previous_start_locked[c] = 0;
      frame_starts_locked[c] = 0;
      collecting[c] = 0;
      accepted_at_reset[c] = 0;
      symbol_base[c] = 0;
      frame_report[c] = 0;
      frame_start_index[c] = 0;
      symbol_shift[c] = 0;
      symbol_shift_known[c] = 0;
      frame_lock_drops[c] = 0;
      frame_lock_seen[c] = 0;
      lead_closed[c] = 0;
      lead_end_index[c] = -1;
      lead_errors[c] = -1;
      lead_quarter[c] = 0;
      lead_frame[c] = -1;
      rhythm_period[c] = 0.0;
      last_beat_cycle[c] = -1;
      rhythm_irregular[c] = 0;
    end
    inputs_log = $fopen({run_dir, "/inputs.log"}, "w");
    outputs_log = $fopen({run_dir, "/outputs.log"}, "w");
    host_log = $fopen({run_dir, "/host.log"}, "w");
    if (inputs_log == 0 || outputs_log == 0 || host_log == 0)
      $fatal(1, "cannot write the logs into %s", run_dir);
    if ($test$plusargs("symbols")) symbols_log = $fopen({run_dir, "/symbols.log"}, "w");
    u_host.log_file = host_log;
    u_channelizer.schedule = new(seed);
    u_decoder.configure(seed, 1000);
    u_host.configure(seed, host_delay);
    $display("top: test %s, seed %0d, %0d cycles, logs in %s", test_name, seed, run_cycles,
             run_dir);

    // Leave reset between edges
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    reset_cycles.push_back(edge_index($time + CLOCK_PERIOD / 2));
    check_register_map();
    run_scenario();
    finish_test();
  end

endmodule
