// Register block tests

localparam int ACCESS_RO = 0;
localparam int ACCESS_RW = 1;
localparam int ACCESS_RW1C = 2;
localparam int ACCESS_CTRL = 3;

// Addresses past the IQ_COEFF block
localparam logic [13:0] PAST_COEFFICIENT_ADDRESSES[2] = '{14'h2100, 14'h3FFC};

// EVENT and EVENT_MASK bits of the interface chapter
localparam logic [31:0] EVENT_ALL = 32'hFF;
localparam int EVENT_BITS = 8;
localparam int EVENT_COEFFICIENT_CLAMP = 7;

int write_lag;
int read_lag;
bit traffic_on = 0;
bit offsets_seen[string];

function automatic logic [13:0] channel_address(input int channel, input int offset);
  return 14'h1000 + 14'(channel * 'h40) + 14'(offset);
endfunction

task automatic write_register(input logic [13:0] address, input logic [31:0] data,
                              input logic [3:0] strobe = 4'hF);
  logic [1:0] response;
  u_host.write(address, data, response, strobe);
endtask

task automatic read_register(input logic [13:0] address, output logic [31:0] data);
  logic [1:0] response;
  u_host.read(address, data, response);
endtask

task automatic set_host_delays(input int valid_limit, input int ready_limit);
  u_host.valid_delay_max = valid_limit;
  u_host.ready_delay_max = ready_limit;
endtask

// Next free pass cycle for a channel, one pass a cycle
function automatic longint next_anchor(input int channel, input longint earliest);
  longint anchor;
  anchor = earliest;
  if (anchor < longint'(cycle) + 2) anchor = longint'(cycle) + 2;
  if (anchor <= last_anchor) anchor = last_anchor + 1;
  if (anchor < last_pass_cycle[channel] + SPACING) anchor = last_pass_cycle[channel] + SPACING;
  last_anchor = anchor;
  return anchor;
endfunction

function automatic pass_t quiet_pass(input int channel, input bit strobe);
  pass_t pass;
  pass = random_pass(channel, strobe);
  pass.lock_acquired = 1'b0;
  pass.lock_lost = 1'b0;
  pass.slip = 1'b0;
  pass.correction = 1'b0;
  pass.verdict_valid = 1'b0;
  pass.change = 1'b0;
  pass.ambiguous = 1'b0;
  pass.lock_event_valid = 1'b0;
  pass.phase_lock_lost = 1'b0;
  pass.clamp = 1'b0;
  return pass;
endfunction

function automatic void note_offset(input string name, input int offset);
  offsets_seen[$sformatf("%s %0d", name, offset)] = 1;
  cover_collision(name, offset);
endfunction

function automatic void require_offsets(input string name, input int low, input int high);
  for (int offset = low; offset <= high; offset++) begin
    if (!offsets_seen.exists($sformatf("%s %0d", name, offset)))
      fail($sformatf("%s: no trial at offset %0d", name, offset));
  end
endfunction

// Assert rst_n and drop the accesses and reports in flight
task automatic apply_reset(input int length);
  u_host.cancel();
  clear_schedule();
  @(negedge clk);
  rst_n = 1'b0;
  clear_schedule();
  repeat (length) @(negedge clk);
  clear_schedule();
  rst_n = 1'b1;
endtask

task automatic wait_ready();
  while (!(rst_sync_n && longint'(cycle) - release_cycle >= READY_FIRST_CYCLE && !model_in_reset))
    @(posedge clk);
endtask

// Present a write and a read in the first cycle after reset
task automatic test_first_cycles();
  logic [31:0] data;
  logic [1:0] write_response;
  logic [1:0] read_response;
  longint first_ready;
  $display("[%0d] accesses in the first cycle after reset", cycle);
  set_host_delays(0, 0);
  @(posedge rst_sync_n);
  fork
    u_host.write(channel_address(2, 'h0C), 32'h0000_5A5A, write_response);
    u_host.read(channel_address(2, 'h3C), data, read_response);
  join
  first_ready = release_cycle + READY_FIRST_CYCLE;
  check(u_host.write_accept_cycle == first_ready, $sformatf(
        "write presented at the reset release accepted in cycle %0d, first ready cycle %0d",
        u_host.write_accept_cycle,
        first_ready
        ));
  check(u_host.read_accept_cycle == first_ready, $sformatf(
        "read presented at the reset release accepted in cycle %0d, first ready cycle %0d",
        u_host.read_accept_cycle,
        first_ready
        ));
  check(write_response === RESP_OKAY && read_response === RESP_OKAY,
        "first accesses after reset refused");
endtask

// Reset again and access every port in the first cycle after the sweep
task automatic test_first_after_sweep(input int channel);
  logic [31:0] data;
  logic [1:0] write_response;
  logic [1:0] read_response;
  longint first_ready;
  longint anchor;
  pass_t pass;
  $display("[%0d] accesses in the first cycle after the sweep", cycle);
  apply_reset(3);
  set_host_delays(0, 0);
  @(posedge rst_sync_n);
  repeat (2) @(negedge clk);
  first_ready = release_cycle + READY_FIRST_CYCLE;
  schedule_config_read(first_ready, channel, 1'b0);
  pass   = random_pass(channel, 1'b1);
  anchor = next_anchor(channel, first_ready);
  check(anchor == first_ready, "first pass not placed in the first ready cycle");
  schedule_pass(pass, anchor);
  while (longint'(cycle) < first_ready - 1) @(posedge clk);
  fork
    u_host.write(channel_address(channel, 'h3C), 32'h0000_0015, write_response);
    u_host.read(channel_address(channel, 'h04), data, read_response);
  join
  check(u_host.write_accept_cycle == first_ready && u_host.read_accept_cycle == first_ready,
        $sformatf(
        "accesses presented in the first ready cycle %0d accepted in cycles %0d and %0d",
        first_ready,
        u_host.write_accept_cycle,
        u_host.read_accept_cycle
        ));
  settle();
  read_register(channel_address(channel, 'h2C), data);
  check(data == {16'h0, pass.gain}, "first pass after the sweep not in GAIN");
endtask

// Hold the context store's ready low past the sweep and keep the host port closed
task automatic test_context_ready();
  logic [31:0] data;
  logic [1:0] write_response;
  logic [1:0] read_response;
  longint ready_cycle;
  longint first_open;
  $display("[%0d] host port closed until the context store is ready", cycle);
  first_open = -1;
  ctx_ready  = 1'b0;
  apply_reset(4);
  set_host_delays(0, 0);
  @(posedge rst_sync_n);
  repeat (2) @(negedge clk);
  ready_cycle = release_cycle + READY_FIRST_CYCLE + 40;
  fork
    u_host.write(channel_address(9, 'h3C), 32'h0000_0021, write_response);
    u_host.read(channel_address(9, 'h08), data, read_response);
    begin
      while (longint'(cycle) < ready_cycle - 1) begin
        @(posedge clk);
        if ((dmd_host_awready || dmd_host_wready || dmd_host_arready) && first_open < 0)
          first_open = longint'(cycle);
      end
      ctx_ready <= 1'b1;
    end
  join
  check(first_open < 0, $sformatf(
        "host port open in cycle %0d after the reset release with the context store not ready",
        first_open - release_cycle
        ));
  check(
      u_host.write_accept_cycle >= ready_cycle && u_host.write_accept_cycle <= ready_cycle + 2
          && u_host.read_accept_cycle >= ready_cycle && u_host.read_accept_cycle <= ready_cycle + 2,
      $sformatf(
      "accesses accepted in cycles %0d and %0d, the context store ready from cycle %0d",
      u_host.write_accept_cycle,
      u_host.read_accept_cycle,
      ready_cycle
      ));
  set_host_delays(2, 2);
endtask

// Compare the software header with the register tables
task automatic test_header();
  $display("[%0d] header against the register tables", cycle);
  check(jd_map_global_count() == 13, "global register count");
  check(jd_map_channel_count() == 16, "channel register count");
  for (int i = 0; i < jd_map_global_count(); i++) begin
    check(register_value(-1, jd_map_global(i, 0)) == jd_map_global(i, 2), $sformatf(
          "model reset of global %03x differs from the header", jd_map_global(i, 0)));
  end
  for (int i = 0; i < jd_map_channel_count(); i++) begin
    int offset;
    offset = jd_map_channel(i, 0);
    check(register_value(5, offset) == jd_map_channel(i, 2), $sformatf(
          "model reset of channel offset %02x differs from the header", offset));
    if (config_offset(5, offset))
      check(jd_map_channel(i, 3) == CFG_WRITABLE[(offset>>2)-1], $sformatf(
            "header bits of channel offset %02x differ from the model", offset));
    if (offset == 'h38 || offset == 'h3C)
      check(jd_map_channel(i, 3) == EVENT_ALL, $sformatf(
            "header bits of channel offset %02x differ from the EVENT bits", offset));
  end
  check(jd_map_channel_address(63, 'h3C) == 'h1FFC, "last channel address");
  check(jd_map_constant(0) == NUM_CHANNELS, "channel count");
endtask

// Read every register of a few channels and the globals
task automatic test_reset_values();
  int channels[6] = '{0, 1, 31, 32, 62, 63};
  logic [31:0] data;
  $display("[%0d] reset values", cycle);
  for (int i = 0; i < jd_map_global_count(); i++) read_register(14'(jd_map_global(i, 0)), data);
  foreach (channels[k]) begin
    for (int i = 0; i < jd_map_channel_count(); i++)
    read_register(channel_address(channels[k], jd_map_channel(i, 0)), data);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) schedule_config_read(longint'(cycle) + 2 + c, c, 1'b0);
  repeat (NUM_CHANNELS + 4) @(posedge clk);
endtask

// Write ones and zeros to every register of a channel
task automatic test_access_types();
  int channels[3] = '{0, 21, 63};
  logic [31:0] data;
  foreach (channels[k]) begin
    $display("[%0d] access types, channel %0d", cycle, channels[k]);
    for (int i = 0; i < jd_map_global_count(); i++) begin
      write_register(14'(jd_map_global(i, 0)), 32'hFFFF_FFFF);
      read_register(14'(jd_map_global(i, 0)), data);
      write_register(14'(jd_map_global(i, 0)), 32'h0);
      read_register(14'(jd_map_global(i, 0)), data);
    end
    for (int i = 0; i < jd_map_channel_count(); i++) begin
      logic [13:0] address;
      address = channel_address(channels[k], jd_map_channel(i, 0));
      if (jd_map_channel(i, 1) == ACCESS_CTRL) continue;
      write_register(address, 32'hFFFF_FFFF);
      read_register(address, data);
      write_register(address, 32'h0);
      read_register(address, data);
      write_register(address, jd_map_channel(i, 2));
    end

    // Set ENABLE and LOOP_HOLD alone, then disable
    write_register(channel_address(channels[k], 'h00), 32'h3);
    read_register(channel_address(channels[k], 'h00), data);
    read_register(channel_address(channels[k], 'h20), data);
    write_register(channel_address(channels[k], 'h00), 32'h0);
    read_register(channel_address(channels[k], 'h00), data);
    check(data == 32'h600, $sformatf("disable reads CTRL %08x, expected DRAIN and RESTART", data));
    complete_disable(channels[k]);
    read_register(channel_address(channels[k], 'h00), data);
  end
endtask

// Play the ingress's drain and restart of a disabled channel
task automatic complete_disable(input int channel);
  busy_level[channel] = 1'b1;
  repeat (3) @(posedge clk);
  schedule_drain_done(longint'(cycle) + 2, channel);
  repeat (3) @(posedge clk);
  busy_level[channel] = 1'b0;
  schedule_clear(longint'(cycle) + 3, channel);
  repeat (5) @(posedge clk);
endtask

task automatic test_unmapped();
  int unsigned addresses[12] = '{
      'h008,
      'h00C,
      'h02C,
      'h030,
      'h200,
      'hFFC,
      'h040,
      'h3FC,
      'h2100,
      'h2104,
      'h3FFC,
      'h2FC0
  };
  logic [31:0] data;
  $display("[%0d] unmapped addresses", cycle);
  foreach (addresses[i]) begin
    read_register(14'(addresses[i]), data);
    write_register(14'(addresses[i]), 32'hFFFF_FFFF);
    read_register(14'(addresses[i] + 1), data);
  end
  read_register(channel_address(0, 'h04), data);
  read_register(channel_address(63, 'h3C), data);
endtask

// Write CFG registers with every strobe pattern
task automatic test_strobes();
  logic [31:0] data;
  $display("[%0d] CFG writes with byte strobes", cycle);
  for (int strobe = 0; strobe < 16; strobe++) begin
    int channel;
    int offset;
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    offset  = 'h04 + 4 * $urandom_range(0, 3);
    write_register(channel_address(channel, offset), $urandom, 4'(strobe));
    read_register(channel_address(channel, offset), data);
    write_register(channel_address(channel, 'h3C), $urandom, 4'(strobe));
    read_register(channel_address(channel, 'h3C), data);
  end
  for (int i = 0; i < 200; i++) begin
    int channel;
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    write_register(channel_address(channel, 'h04 + 4 * $urandom_range(0, 3)), $urandom,
                   4'($urandom));
    read_register(channel_address(channel, 'h04 + 4 * $urandom_range(0, 3)), data);
  end
endtask

// Write every register with byte strobes beyond CFG: CTRL, EVENT, EVENT_MASK and IRQ_ENABLE
task automatic test_control_strobes();
  logic [31:0] data;
  pass_t pass;
  int channel;
  $display("[%0d] CTRL, EVENT, EVENT_MASK and IRQ_ENABLE writes with byte strobes", cycle);
  for (int strobe = 0; strobe < 16; strobe++) begin
    channel = 30 + strobe % 4;
    check(
        regs_ingress_enable[channel] == 1'b0 && regs_ingress_restart_busy[channel] == 1'b0
          && regs_ingress_drain_busy[channel] == 1'b0,
        $sformatf("channel %0d is not idle and disabled before the strobe writes", channel));

    // Set ENABLE and LOOP_HOLD, which byte 0 holds
    write_register(channel_address(channel, 'h00), 32'hFFFF_F8FF, 4'(strobe));
    read_register(channel_address(channel, 'h00), data);
    check(data == (strobe[0] ? 32'h3 : 32'h0), $sformatf(
          "CTRL %08x after ENABLE and LOOP_HOLD written with strobe %04b", data, 4'(strobe)));

    // Clear ENABLE with byte 0, which sets DRAIN and RESTART whatever byte 1 holds
    write_register(channel_address(channel, 'h00), 32'h0, 4'(strobe));
    read_register(channel_address(channel, 'h00), data);
    check(data == (strobe[0] ? 32'h600 : 32'h0), $sformatf(
          "CTRL %08x after a disable written with strobe %04b", data, 4'(strobe)));
    if (strobe[0]) complete_disable(channel);

    // Request COMMIT, RESTART and DRAIN, which byte 1 holds, with ENABLE clear. Keep the channel
    // busy meanwhile, so that the engine cannot copy before the read.
    busy_level[channel] = 1'b1;
    write_register(channel_address(channel, 'h00), 32'hFFFF_FFFC, 4'(strobe));
    read_register(channel_address(channel, 'h00), data);
    check(data == (strobe[1] ? 32'h700 : 32'h0), $sformatf(
          "CTRL %08x after COMMIT, RESTART and DRAIN written with strobe %04b", data, 4'(strobe)));
    if (strobe[1]) complete_disable(channel);
    busy_level[channel] = 1'b0;
    while (regs_ingress_commit_pending[channel]) @(posedge clk);
    read_register(channel_address(channel, 'h00), data);
    check(data == 32'h0, $sformatf("CTRL %08x once the commands are done", data));

    // Clear a raised slip with byte 0 of EVENT
    write_register(channel_address(channel, 'h38), EVENT_ALL);
    pass = quiet_pass(channel, 1'b1);
    pass.slip = 1'b1;
    schedule_pass(pass, next_anchor(channel, 0));
    settle();
    write_register(channel_address(channel, 'h38), 32'hFFFF_FFFF, 4'(strobe));
    read_register(channel_address(channel, 'h38), data);
    check(data == (strobe[0] ? 32'h0 : 32'h8), $sformatf(
          "EVENT %08x after a W1C write with strobe %04b", data, 4'(strobe)));
    write_register(channel_address(channel, 'h38), EVENT_ALL);

    // Set EVENT_MASK and IRQ_ENABLE from zero, each in byte 0
    write_register(channel_address(channel, 'h3C), 32'h0);
    write_register(14'h014, 32'h0);
    write_register(channel_address(channel, 'h3C), 32'hFFFF_FFFF, 4'(strobe));
    read_register(channel_address(channel, 'h3C), data);
    check(data == (strobe[0] ? EVENT_ALL : 32'h0), $sformatf(
          "EVENT_MASK %08x after a write with strobe %04b", data, 4'(strobe)));
    write_register(channel_address(channel, 'h3C), 32'h0);
    write_register(14'h014, 32'hFFFF_FFFF, 4'(strobe));
    read_register(14'h014, data);
    check(data == 32'(strobe[0]), $sformatf(
          "IRQ_ENABLE %08x after a write with strobe %04b", data, 4'(strobe)));
    write_register(14'h014, 32'h0);

    // Write the read-only registers, which ignore the write with any strobe
    write_register(channel_address(channel, 'h30), 32'hFFFF_FFFF, 4'(strobe));
    write_register(14'h020, 32'hFFFF_FFFF, 4'(strobe));
    read_register(14'h020, data);
  end
endtask

// Commit the shadow of disabled channels through the engine
task automatic commit_disabled(input int channel);
  write_register(channel_address(channel, 'h00), 32'h100);
  while (regs_ingress_commit_pending[channel]) @(posedge clk);
endtask

// Read the active word at issue, with and without the copy flag
task automatic test_config_reads();
  logic [31:0] data;
  $display("[%0d] configuration reads at issue", cycle);
  for (int c = 0; c < NUM_CHANNELS; c += 3) commit_disabled(c);
  for (int i = 0; i < 600; i++) begin
    int channel;
    if (i % NUM_CHANNELS == 0) channel = $urandom_range(0, NUM_CHANNELS - 1);
    channel = (channel + 37) % NUM_CHANNELS;
    schedule_config_read(longint'(cycle) + 2, channel, 1'b0);
    @(posedge clk);
  end
  repeat (4) @(posedge clk);

  // Copy the shadow at issue and read the new active word at the next issue
  $display("[%0d] copy flag at issue", cycle);
  for (int trial = 0; trial < 12; trial++) begin
    int channel;
    longint issue_cycle;
    channel = 8 + trial;
    write_register(channel_address(channel, 'h00), 32'h1);
    write_register(channel_address(channel, 'h08), $urandom);
    write_register(channel_address(channel, 'h00), 32'h101);
    busy_level[channel] = 1'b1;
    issue_cycle = longint'(cycle) + 2;
    schedule_config_read(issue_cycle, channel, 1'b0);

    // A CFG write after the COMMIT write is taken by the copy
    if (trial % 2 == 1) write_register(channel_address(channel, 'h0C), $urandom);
    issue_cycle = issue_cycle + SPACING + trial % 3;
    if (issue_cycle < longint'(cycle) + 2) issue_cycle = longint'(cycle) + 2;
    schedule_config_read(issue_cycle, channel, 1'b1);
    schedule_config_read(issue_cycle + SPACING, channel, 1'b0);
    schedule_config_read(issue_cycle + 2 * SPACING, channel, 1'b0);
    wait_cycle(issue_cycle + 2 * SPACING + 2);
    busy_level[channel] = 1'b0;
    read_register(channel_address(channel, 'h00), data);
    check(!data[8], "COMMIT still set after the copy at issue");
  end
endtask

// Write the corrector fields of CFG_MODE and take them through a commit to the word at issue
task automatic test_corrector_mode();
  logic [31:0] data;
  logic [31:0] mode;
  longint issue_cycle;
  int channel;
  $display("[%0d] corrector fields of CFG_MODE", cycle);
  channel = 3;

  // Write byte 2 alone, then the reserved bits between the gain freeze and the corrector
  write_register(channel_address(channel, 'h04), 32'h0000_0621);
  write_register(channel_address(channel, 'h04), 32'hFFFF_FFFF, 4'b0100);
  read_register(channel_address(channel, 'h04), data);
  check(data == 32'h00F1_0621, $sformatf("CFG_MODE %08x after byte 2 written with ones", data));
  write_register(channel_address(channel, 'h04), 32'h000E_0621);
  read_register(channel_address(channel, 'h04), data);
  check(data == 32'h0000_0621, $sformatf(
        "CFG_MODE %08x with the reserved bits 19 to 17 written", data));

  // Commit every combination of enable, hold and rate code and read it at issue
  for (int code = 0; code < 16; code++) begin
    mode = 32'h0000_0621 | (32'(code) << 20);
    write_register(channel_address(channel, 'h04), mode);
    read_register(channel_address(channel, 'h04), data);
    check(data == mode, $sformatf("CFG_MODE %08x, written %08x", data, mode));
    commit_disabled(channel);
    issue_cycle = longint'(cycle) + 2;
    schedule_config_read(issue_cycle, channel, 1'b0);
    wait_cycle(issue_cycle + 1);
    check(
        regs_ingress_config.iq_enable == mode[20] && regs_ingress_config.iq_hold == mode[21]
          && regs_ingress_config.iq_rate == mode[23:22],
        $sformatf(
        "word at issue has enable %0d hold %0d rate %0d, committed CFG_MODE %08x",
        regs_ingress_config.iq_enable,
        regs_ingress_config.iq_hold,
        regs_ingress_config.iq_rate,
        mode
        ));
    repeat (2) @(posedge clk);
  end
  write_register(channel_address(channel, 'h04), 32'h0000_0621);
  commit_disabled(channel);
endtask

// IQ_COEFF of channels 0, 37 and 63, its aliases in the channel block, the end of the block and
// a restart that clears it
task automatic test_coefficients();
  int channels[3] = '{0, 37, 63};
  iq_coeff_t coefficients[3];
  logic [31:0] expected[3] = '{32'h0FFF_F000, 32'h0001_FFFF, 32'hF000_0FFF};
  logic [31:0] data;
  logic [31:0] kept_words[16];
  logic [1:0] response;
  longint clear_cycle;
  pass_t pass;
  $display("[%0d] IQ_COEFF reads, writes and the end of the block", cycle);
  coefficients[0] = '{q: 13'sd4095, i: -13'sd4096};
  coefficients[1] = '{q: 13'sd1, i: -13'sd1};
  coefficients[2] = '{q: -13'sd4096, i: 13'sd4095};

  // Report a coefficient from a symbol pass of each channel
  foreach (channels[k]) begin
    pass = quiet_pass(channels[k], 1'b1);
    pass.coeff = coefficients[k];
    schedule_pass(pass, next_anchor(channels[k], 0));
  end
  settle();
  foreach (channels[k]) begin
    u_host.read(14'h2000 + 14'(4 * channels[k]), data, response);
    check(response == RESP_OKAY, $sformatf(
          "IQ_COEFF of channel %0d answered %s", channels[k], response_name(response)));
    check(data == expected[k], $sformatf(
          "IQ_COEFF of channel %0d reads %08x, expected %08x", channels[k], data, expected[k]));
  end

  // Keep the coefficient through a pass without a symbol and a drain pass
  schedule_pass(quiet_pass(37, 1'b0), next_anchor(37, 0));
  schedule_pass(drain_pass(37), next_anchor(37, 0));
  settle();
  read_register(14'h2094, data);
  check(data == expected[1], $sformatf("IQ_COEFF %08x after passes without a symbol", data));

  // Write every word of the coefficient block that shares its low bits with channel 0's block
  for (int offset = 0; offset < 'h40; offset += 4) begin
    read_register(channel_address(0, offset), kept_words[offset/4]);
  end
  for (int offset = 0; offset < 'h40; offset += 4) begin
    u_host.write(14'h2000 + 14'(offset), 32'hFFFF_FFFF, response);
    check(response == RESP_OKAY, $sformatf(
          "write of IQ_COEFF at %04x answered %s", 14'h2000 + offset, response_name(response)));
  end
  for (int offset = 0; offset < 'h40; offset += 4) begin
    read_register(channel_address(0, offset), data);
    check(data == kept_words[offset/4], $sformatf(
          "channel 0 offset %02x reads %08x after IQ_COEFF writes, %08x before",
          offset,
          data,
          kept_words[offset/4]
          ));
  end
  read_register(14'h2000, data);
  check(data == expected[0], $sformatf("IQ_COEFF of channel 0 reads %08x after a write", data));

  // Answer SLVERR past the last channel
  foreach (PAST_COEFFICIENT_ADDRESSES[k]) begin
    u_host.read(PAST_COEFFICIENT_ADDRESSES[k], data, response);
    check(data == 32'h0 && response == RESP_SLVERR, $sformatf(
          "read of %04x gave %08x %s", PAST_COEFFICIENT_ADDRESSES[k], data, response_name(response)
          ));
    u_host.write(PAST_COEFFICIENT_ADDRESSES[k], 32'hFFFF_FFFF, response);
    check(response == RESP_SLVERR, $sformatf(
          "write of %04x answered %s", PAST_COEFFICIENT_ADDRESSES[k], response_name(response)));
  end

  // Clear the coefficient with a restart, then take a new one
  $display("[%0d] restart clearing IQ_COEFF", cycle);
  write_register(channel_address(37, 'h00), 32'h200);
  clear_cycle = longint'(cycle) + 3;
  schedule_clear(clear_cycle, 37);
  wait_cycle(clear_cycle + 1);
  read_register(14'h2094, data);
  check(data == 32'h0, $sformatf("IQ_COEFF %08x after the restart", data));
  schedule_pass(quiet_pass(37, 1'b0), next_anchor(37, 0));
  settle();
  read_register(14'h2094, data);
  check(data == 32'h0, $sformatf("IQ_COEFF %08x after a pass without a symbol", data));
  pass = quiet_pass(37, 1'b1);
  pass.coeff = '{q: -13'sd7, i: 13'sd5};
  schedule_pass(pass, next_anchor(37, 0));
  settle();
  read_register(14'h2094, data);
  check(data == 32'hFFF9_0005, $sformatf("IQ_COEFF %08x after the first symbol pass", data));
endtask

// Calibrate the write cycle and read sample cycle of a host access started after an edge
task automatic calibrate();
  logic [31:0] data;
  longint start;
  set_host_delays(0, 0);
  @(posedge clk);
  start = longint'(cycle);
  write_register(channel_address(1, 'h3C), 32'h0);
  write_lag = int'(u_host.write_response_cycle - start);
  @(posedge clk);
  start = longint'(cycle);
  read_register(channel_address(1, 'h3C), data);
  read_lag = int'(u_host.read_accept_cycle + READ_SAMPLE_DELAY - start);
  $display("[%0d] host write cycle %0d cycles and read sample %0d cycles after the start", cycle,
           write_lag, read_lag);
endtask

// Back-to-back host accesses with the ready signals held high
task automatic test_host_rate();
  logic [31:0] data;
  longint write_cycles[$];
  longint read_cycles[$];
  $display("[%0d] host access rate", cycle);
  set_host_delays(0, 0);
  fork
    for (int i = 0; i < 8; i++) begin
      write_register(channel_address(i, 'h3C), 32'(i));
      write_cycles.push_back(u_host.write_response_cycle);
    end
    for (int i = 0; i < 8; i++) begin
      read_register(channel_address(i, 'h24), data);
      read_cycles.push_back(u_host.read_accept_cycle);
    end
  join
  for (int i = 1; i < 8; i++) begin
    check(write_cycles[i] - write_cycles[i-1] == 3, $sformatf(
          "write cycles %0d and %0d of back-to-back writes", write_cycles[i-1], write_cycles[i]));
    check(read_cycles[i] - read_cycles[i-1] == 4, $sformatf(
          "read handshakes %0d and %0d of back-to-back reads", read_cycles[i-1], read_cycles[i]));
  end
  for (int i = 0; i < 8; i++) write_register(channel_address(i, 'h3C), 32'h0);
  set_host_delays(2, 2);
endtask

// A host CFG or COMMIT write whose write cycle is near the copy cycle of a copy at issue
task automatic test_copy_against_cfg_write();
  longint start;
  longint issue_cycle;
  int channel;
  $display("[%0d] host CFG and COMMIT writes against a copy at issue", cycle);
  set_host_delays(0, 0);
  channel = 40;
  write_register(channel_address(channel, 'h00), 32'h1);
  busy_level[channel] = 1'b1;
  for (int trial = 0; trial < 28; trial++) begin
    int offset;
    bit commit_write;
    offset = trial % 7 - 3;
    commit_write = trial >= 14;
    write_register(channel_address(channel, 'h10), $urandom);
    write_register(channel_address(channel, 'h00), 32'h101);
    start = longint'(cycle) + 10;
    issue_cycle = start + write_lag + offset;
    schedule_config_read(issue_cycle, channel, 1'b1);
    schedule_config_read(issue_cycle + SPACING, channel, 1'b0);
    wait_cycle(start);
    if (commit_write) begin
      write_register(channel_address(channel, 'h00), 32'h101);
      note_offset("COMMIT write against copy", int'(u_host.write_response_cycle - issue_cycle));
    end else begin
      write_register(channel_address(channel, 'h10), $urandom, 4'($urandom_range(1, 15)));
      note_offset("CFG write against copy", int'(u_host.write_response_cycle - issue_cycle));
    end
    wait_cycle(issue_cycle + SPACING + 2);

    // Apply a request left pending by a second copy
    if (regs_ingress_commit_pending[channel]) begin
      schedule_config_read(longint'(cycle) + 2, channel, 1'b1);
      schedule_config_read(longint'(cycle) + 2 + SPACING, channel, 1'b0);
      repeat (SPACING + 4) @(posedge clk);
    end
  end
  busy_level[channel] = 1'b0;
  require_offsets("CFG write against copy", -3, 3);
  require_offsets("COMMIT write against copy", -3, 3);
  set_host_delays(2, 2);
endtask

// Copy at the channel clear, with and without a pending commit
task automatic test_clear_copy();
  logic [31:0] data;
  longint clear_cycle;
  $display("[%0d] copy at the channel clear", cycle);
  for (int trial = 0; trial < 8; trial++) begin
    int channel;
    channel = 24 + trial;
    write_register(channel_address(channel, 'h00), 32'h1);
    write_register(channel_address(channel, 'h04), $urandom);
    write_register(channel_address(channel, 'h10), $urandom);
    if (trial % 2 == 0) write_register(channel_address(channel, 'h00), 32'h101);
    write_register(channel_address(channel, 'h00), 32'h201);
    busy_level[channel] = 1'b1;
    repeat (4) @(posedge clk);
    busy_level[channel] = 1'b0;
    clear_cycle = longint'(cycle) + 3;
    schedule_clear(clear_cycle, channel);
    schedule_config_read(clear_cycle + 2, channel, 1'b0);
    schedule_config_read(clear_cycle + 2 + SPACING, channel, 1'b0);
    if (trial >= 4) schedule_config_read(clear_cycle, (channel + 1) % NUM_CHANNELS, 1'b0);
    wait_cycle(clear_cycle + SPACING + 4);
    read_register(channel_address(channel, 'h00), data);
    read_register(channel_address(channel, 'h20), data);
  end
endtask

// Engine copies of disabled channels, held off by busy channels and by the shadow port
task automatic test_engine_copy();
  logic [31:0] data;
  longint start;
  int channels[6] = '{50, 51, 52, 53, 54, 55};
  $display("[%0d] engine copies of disabled channels", cycle);
  foreach (channels[k]) begin
    write_register(channel_address(channels[k], 'h04), $urandom);
    write_register(channel_address(channels[k], 'h08), $urandom);
  end

  // Hold every channel busy, then free them in reverse order
  foreach (channels[k]) busy_level[channels[k]] = 1'b1;
  repeat (2) @(posedge clk);
  foreach (channels[k]) write_register(channel_address(channels[k], 'h00), 32'h100);
  repeat (20) @(posedge clk);
  foreach (channels[k]) begin
    check(regs_ingress_commit_pending[channels[k]], $sformatf(
          "channel %0d copied by the engine while busy", channels[k]));
  end
  for (int k = 5; k >= 0; k--) begin
    busy_level[channels[k]] = 1'b0;
    repeat (k % 3) @(posedge clk);
  end
  repeat (30) @(posedge clk);

  // Keep the shadow port busy with copies at issue while the engine waits
  $display("[%0d] engine copies against copies at issue and host CFG reads", cycle);
  foreach (channels[k]) busy_level[channels[k]] = 1'b1;
  for (int c = 40; c < 48; c++) begin
    write_register(channel_address(c, 'h00), 32'h101);
    busy_level[c] = 1'b1;
  end
  foreach (channels[k]) begin
    write_register(channel_address(channels[k], 'h0C), $urandom);
    write_register(channel_address(channels[k], 'h00), 32'h100);
  end
  start = longint'(cycle) + 4;
  for (int i = 0; i < 8; i++) schedule_config_read(start + i, 40 + i, 1'b1);
  wait_cycle(start - 2);
  foreach (channels[k]) busy_level[channels[k]] = 1'b0;
  fork
    for (int i = 0; i < 12; i++) read_register(channel_address(channels[i%6], 'h0C), data);
  join
  wait_cycle(start + 30);
  for (int c = 40; c < 48; c++) busy_level[c] = 1'b0;
  foreach (channels[k]) begin
    check(!regs_ingress_commit_pending[channels[k]], $sformatf(
          "channel %0d not copied by the engine", channels[k]));
    schedule_config_read(longint'(cycle) + 2 + k, channels[k], 1'b0);
  end
  repeat (10) @(posedge clk);

  // Disable under a pending commit, then drain and restart
  $display("[%0d] disable with a commit pending", cycle);
  write_register(channel_address(56, 'h00), 32'h1);
  write_register(channel_address(56, 'h10), $urandom);
  write_register(channel_address(56, 'h00), 32'h101);
  write_register(channel_address(56, 'h00), 32'h0);
  while (regs_ingress_commit_pending[56]) @(posedge clk);
  complete_disable(56);
  schedule_config_read(longint'(cycle) + 2, 56, 1'b0);
  repeat (4) @(posedge clk);
  read_register(channel_address(56, 'h00), data);
endtask

// A CFG read held back by copies at issue sees a CFG write made while it waits
task automatic test_cfg_read_behind_copies();
  logic [31:0] data;
  longint start;
  $display("[%0d] CFG read waiting behind copies against a CFG write", cycle);
  set_host_delays(0, 0);
  for (int trial = 0; trial < 9; trial++) begin
    for (int c = 0; c < 6; c++) begin
      write_register(channel_address(40 + c, 'h00), 32'h101);
      busy_level[40+c] = 1'b1;
    end
    start = longint'(cycle) + 8;
    for (int c = 0; c < 6; c++) schedule_config_read(start + c, 40 + c, 1'b1);
    wait_cycle(start - read_lag);
    fork
      read_register(channel_address(50, 'h10), data);
      begin
        repeat (trial) @(posedge clk);
        write_register(channel_address(50, 'h10), $urandom);
      end
    join
    note_offset("CFG read behind copies", int'(u_host.write_response_cycle - start));
    for (int c = 0; c < 6; c++) busy_level[40+c] = 1'b0;
    repeat (4) @(posedge clk);
  end
  require_offsets("CFG read behind copies", 1, 9);
  set_host_delays(2, 2);
endtask

// Raise every event, clear them, and drive the interrupt through the mask
task automatic test_events();
  logic [31:0] data;
  pass_t pass;
  $display("[%0d] events, EVENT_MASK and the interrupt", cycle);
  for (int bit_index = 0; bit_index < EVENT_BITS; bit_index++) begin
    int channel;
    channel = 12 + bit_index;
    pass = quiet_pass(channel, 1'b1);
    case (bit_index)
      EVENT_FRAME_LOCK_ACQUIRED: pass.lock_acquired = 1'b1;
      EVENT_FRAME_LOCK_LOST: pass.lock_lost = 1'b1;
      EVENT_PHASE_LOCK_LOST: begin
        pass.lock_event_valid = 1'b1;
        pass.phase_lock_lost  = 1'b1;
      end
      EVENT_SLIP: pass.slip = 1'b1;
      EVENT_CONSTELLATION_CHANGE: begin
        pass.verdict_valid = 1'b1;
        pass.change = 1'b1;
      end
      6: pass.correction = 1'b1;
      EVENT_COEFFICIENT_CLAMP: pass.clamp = 1'b1;
      default: begin
        pass.verdict_valid = 1'b1;
        pass.ambiguous = 1'b1;
      end
    endcase
    schedule_pass(pass, next_anchor(channel, 0));
  end
  settle();
  for (int bit_index = 0; bit_index < EVENT_BITS; bit_index++) begin
    read_register(channel_address(12 + bit_index, 'h38), data);
    check(data == (32'd1 << bit_index), $sformatf(
          "channel %0d EVENT %08x, expected bit %0d", 12 + bit_index, data, bit_index));
  end

  // Mask in one channel at a time and watch IRQ_STATUS, IRQ_CHANNEL and the pin
  write_register(14'h014, 32'h1);
  for (int bit_index = 0; bit_index < EVENT_BITS; bit_index++) begin
    write_register(channel_address(12 + bit_index, 'h3C), EVENT_ALL & ~(32'd1 << bit_index));
    read_register(14'h010, data);
    write_register(channel_address(12 + bit_index, 'h3C), 32'd1 << bit_index);
    read_register(14'h010, data);
    read_register(14'h018, data);
    check(data[12+bit_index], "IRQ_CHANNEL_LO misses a masked-in event");
    write_register(14'h014, 32'h0);
    repeat (3) @(posedge clk);
    write_register(14'h014, 32'h1);
    write_register(channel_address(12 + bit_index, 'h38), 32'd1 << bit_index);
    read_register(14'h010, data);
    write_register(channel_address(12 + bit_index, 'h3C), 32'h0);
  end

  // Events of a high channel in IRQ_CHANNEL_HI
  pass = quiet_pass(45, 1'b1);
  pass.slip = 1'b1;
  schedule_pass(pass, next_anchor(45, 0));
  write_register(channel_address(45, 'h3C), 32'h8);
  settle();
  read_register(14'h01C, data);
  check(data == 32'h0000_2000, $sformatf("IRQ_CHANNEL_HI %08x with channel 45 raised", data));
  write_register(channel_address(45, 'h38), EVENT_ALL);
  write_register(channel_address(45, 'h3C), 32'h0);
  write_register(14'h014, 32'h0);
endtask

// W1C write of an EVENT bit against a raise of the same bit near its write cycle
task automatic test_w1c_race();
  logic [31:0] data;
  longint start;
  longint anchor;
  pass_t pass;
  int channel;
  $display("[%0d] W1C write against a raise of the same bit", cycle);
  channel = 47;
  set_host_delays(0, 0);
  for (int trial = 0; trial < 24; trial++) begin
    int offset;
    int bit_index;
    offset = trial % 8 - 4;
    bit_index = trial % 2 == 0 ? EVENT_SLIP : EVENT_FRAME_LOCK_ACQUIRED;

    // Raise the bit first so that the write has something to clear
    pass = quiet_pass(channel, 1'b1);
    pass.slip = 1'b1;
    pass.lock_acquired = 1'b1;
    schedule_pass(pass, next_anchor(channel, 0));
    settle();

    // Write 1 to clear while another pass raises the bit near the write cycle
    start  = longint'(cycle) + UPDATE_READ_OFFSET + UPDATE_WRITE_DELAY + 10;
    anchor = start + write_lag + offset - UPDATE_READ_OFFSET - UPDATE_WRITE_DELAY;
    pass   = quiet_pass(channel, 1'b1);
    if (bit_index == EVENT_SLIP) pass.slip = 1'b1;
    else pass.lock_acquired = 1'b1;
    check(next_anchor(channel, anchor) == anchor, "raise not placed where planned");
    schedule_pass(pass, anchor);
    wait_cycle(start);
    write_register(channel_address(channel, 'h38), 32'd1 << bit_index);
    note_offset("raise against W1C", int'(update_write_cycle(anchor
                ) - u_host.write_response_cycle));
    settle();
    read_register(channel_address(channel, 'h38), data);
    write_register(channel_address(channel, 'h38), EVENT_ALL);
  end
  require_offsets("raise against W1C", -2, 1);
  set_host_delays(2, 2);
endtask

// Every channel reports in consecutive cycles, each count checked exactly
task automatic test_counters_all_channels();
  logic [31:0] data;
  longint anchor;
  int symbols[NUM_CHANNELS];
  int slips[NUM_CHANNELS];
  int corrections[NUM_CHANNELS];
  int losses[NUM_CHANNELS];
  int changes[NUM_CHANNELS];
  int ambiguous[NUM_CHANNELS];
  int rounds;
  pass_t pass;
  $display("[%0d] counters with every channel reporting in consecutive cycles", cycle);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    read_register(channel_address(c, 'h30), data);
    symbols[c] = int'(data);
    read_register(channel_address(c, 'h34), data);
    slips[c]  = int'(data[15:0]);
    losses[c] = int'(data[31:16]);
    read_register(14'h100 + 14'(4 * c), data);
    corrections[c] = int'(data[15:0]);
    read_register(channel_address(c, 'h1C), data);
    changes[c]   = int'(data[15:0]);
    ambiguous[c] = int'(data[31:16]);
  end
  rounds = 40;
  anchor = longint'(cycle) + 4;
  for (int round = 0; round < rounds; round++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      pass = random_pass(c, (round + c) % 3 != 0);
      check(next_anchor(c, anchor) == anchor, "pass not placed in consecutive cycles");
      schedule_pass(pass, anchor);
      schedule_samples(anchor, 1'b1, c % 5 == 0, 1'b0);
      anchor++;
      symbols[c] += pass.strobe;
      if (pass.strobe) begin
        slips[c] += pass.slip;
        corrections[c] += pass.correction;
        losses[c] += pass.lock_lost;
        changes[c] += pass.change;
        ambiguous[c] += pass.ambiguous;
      end
    end
    wait_cycle(anchor - 120);
  end
  wait_cycle(anchor);
  settle();
  read_register(14'h020, data);
  read_register(14'h024, data);
  read_register(14'h028, data);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    read_register(channel_address(c, 'h30), data);
    check(data == 32'(symbols[c]), $sformatf(
          "channel %0d SYMBOL_COUNT %0d, counted %0d", c, data, symbols[c]));
    read_register(channel_address(c, 'h34), data);
    check(data == {16'(losses[c]), 16'(slips[c])}, $sformatf(
          "channel %0d LOCK_COUNT %08x, counted %0d losses and %0d slips",
          c,
          data,
          losses[c],
          slips[c]
          ));
    read_register(14'h100 + 14'(4 * c), data);
    check(data == 32'(corrections[c]), $sformatf(
          "CORRECTION_COUNT of channel %0d %08x, counted %0d", c, data, corrections[c]));
    read_register(channel_address(c, 'h1C), data);
    check(data == {16'(ambiguous[c]), 16'(changes[c])}, $sformatf(
          "channel %0d CLASS_COUNT %08x, counted %0d ambiguous and %0d changes",
          c,
          data,
          ambiguous[c],
          changes[c]
          ));
    read_register(channel_address(c, 'h14), data);
    read_register(channel_address(c, 'h18), data);
    read_register(channel_address(c, 'h20), data);
    read_register(channel_address(c, 'h24), data);
    read_register(channel_address(c, 'h28), data);
    read_register(channel_address(c, 'h38), data);
    write_register(channel_address(c, 'h38), EVENT_ALL);
  end
endtask

// Host reads of a status word around the cycle of the update that writes it
task automatic test_status_read_race();
  logic [31:0] data;
  longint start;
  longint anchor;
  pass_t pass;
  int channel;
  $display("[%0d] host reads against the update of the same word", cycle);
  channel = 33;
  set_host_delays(0, 0);
  for (int trial = 0; trial < 42; trial++) begin
    int offset;
    int word;
    offset = trial % 6 - 3;
    word   = trial / 6;
    start  = longint'(cycle) + UPDATE_READ_OFFSET + UPDATE_WRITE_DELAY + 10;
    anchor = start + read_lag - offset - UPDATE_READ_OFFSET - UPDATE_WRITE_DELAY;
    pass   = random_pass(channel, 1'b1);
    check(next_anchor(channel, anchor) == anchor, "update not placed where planned");
    schedule_pass(pass, anchor);
    wait_cycle(start);
    case (word)
      0: read_register(channel_address(channel, 'h2C), data);
      1: read_register(channel_address(channel, 'h20), data);
      2: read_register(channel_address(channel, 'h30), data);
      3: read_register(channel_address(channel, 'h24), data);
      4: read_register(channel_address(channel, 'h34), data);
      5: read_register(14'h100 + 14'(4 * channel), data);
      default: read_register(14'h2000 + 14'(4 * channel), data);
    endcase
    note_offset("read against update",
                int'(u_host.read_accept_cycle + READ_SAMPLE_DELAY - update_write_cycle(anchor)));
    settle();
  end
  require_offsets("read against update", -2, 2);
  set_host_delays(2, 2);
endtask

// Mirror clear at a channel clear against updates in flight
task automatic test_mirror_clear_race();
  logic [31:0] data;
  longint clear_cycle;
  pass_t pass;
  int channel;
  $display("[%0d] mirror clear against updates in flight", cycle);
  channel = 34;
  for (int trial = 0; trial < 16; trial++) begin
    longint anchor;
    int offset;
    offset = trial % 8 - 4;
    pass   = random_pass(channel, 1'b1);
    schedule_pass(pass, next_anchor(channel, 0));
    settle();

    // Clear the channel near the read of a later update
    anchor = next_anchor(channel, longint'(cycle) + 8);
    pass   = random_pass(channel, trial % 2 == 0);
    schedule_pass(pass, anchor);
    clear_cycle = anchor + UPDATE_READ_OFFSET + offset;
    write_register(channel_address(channel, 'h00), 32'h201);
    wait_cycle(clear_cycle - 4);
    schedule_clear(clear_cycle, channel);
    note_offset("clear against update read", offset);
    fork
      begin
        for (int k = 0; k < 6; k++) read_register(channel_address(channel, 'h20), data);
      end
      begin
        for (int k = 0; k < 6; k++) schedule_config_read(clear_cycle + 1 + k, channel, 1'b0);
      end
    join
    settle();
    read_register(channel_address(channel, 'h24), data);
    read_register(channel_address(channel, 'h28), data);
    read_register(channel_address(channel, 'h2C), data);
    pass = quiet_pass(channel, 1'b0);
    schedule_pass(pass, next_anchor(channel, 0));
    settle();
    read_register(channel_address(channel, 'h20), data);
    read_register(channel_address(channel, 'h2C), data);
    read_register(channel_address(channel, 'h30), data);
  end
  require_offsets("clear against update read", -4, 3);

  // Clear again while an update that saw the first clear is in flight
  $display("[%0d] second mirror clear while the first is being released", cycle);
  for (int trial = 0; trial < 6; trial++) begin
    longint anchor;
    longint first_clear;
    int offset;
    offset = trial % 3;
    write_register(channel_address(channel, 'h00), 32'h201);
    first_clear = longint'(cycle) + 3;
    schedule_clear(first_clear, channel);
    anchor = next_anchor(channel, first_clear + 2);
    schedule_pass(random_pass(channel, 1'b1), anchor);
    wait_cycle(first_clear + 1);
    write_register(channel_address(channel, 'h00), 32'h201);
    wait_cycle(anchor + UPDATE_READ_OFFSET + offset - 3);
    schedule_clear(anchor + UPDATE_READ_OFFSET + offset, channel);
    note_offset("second clear against update read", offset);
    settle();
    read_register(channel_address(channel, 'h20), data);
    read_register(channel_address(channel, 'h24), data);
    schedule_pass(quiet_pass(channel, 1'b1), next_anchor(channel, 0));
    settle();
    read_register(channel_address(channel, 'h20), data);
    read_register(channel_address(channel, 'h28), data);
  end
  require_offsets("second clear against update read", 0, 2);
endtask

// S-curve clear at LOOP_HOLD 0 to 1 against updates in flight
task automatic test_scurve_clear_race();
  logic [31:0] data;
  longint start;
  pass_t pass;
  int channel;
  $display("[%0d] S-curve clear against updates in flight", cycle);
  channel = 35;
  set_host_delays(0, 0);
  write_register(channel_address(channel, 'h00), 32'h1);
  for (int trial = 0; trial < 24; trial++) begin
    longint anchor;
    int offset;
    offset = trial % 8 - 5;

    // Accumulate a few errors under LOOP_HOLD
    write_register(channel_address(channel, 'h00), 32'h3);
    for (int k = 0; k < 3; k++) begin
      pass = quiet_pass(channel, 1'b1);
      pass.loop_hold = 1'b1;
      schedule_pass(pass, next_anchor(channel, 0));
    end
    settle();
    read_register(channel_address(channel, 'h14), data);
    write_register(channel_address(channel, 'h00), 32'h1);

    // Write LOOP_HOLD from 0 to 1 near the update of a held pass
    start = longint'(cycle) + UPDATE_READ_OFFSET + 10;
    anchor = start + write_lag + offset - UPDATE_READ_OFFSET;
    pass = quiet_pass(channel, 1'b1);
    pass.loop_hold = 1'b1;
    check(next_anchor(channel, anchor) == anchor, "held pass not placed where planned");
    schedule_pass(pass, anchor);
    pass.error = phase_error_t'($urandom);
    schedule_pass(pass, next_anchor(channel, anchor + SPACING));
    wait_cycle(start);
    write_register(channel_address(channel, 'h00), 32'h3);
    note_offset("LOOP_HOLD against update read",
                int'(anchor + UPDATE_READ_OFFSET - u_host.write_response_cycle));
    for (int k = 0; k < 4; k++) read_register(channel_address(channel, 'h14), data);
    settle();
    read_register(channel_address(channel, 'h14), data);
    read_register(channel_address(channel, 'h18), data);
    write_register(channel_address(channel, 'h00), 32'h1);
  end
  require_offsets("LOOP_HOLD against update read", -2, 2);

  // Write LOOP_HOLD 0 to 1 again while an update that saw the first write is in flight
  $display("[%0d] second LOOP_HOLD write while the first clear is being released", cycle);
  for (int trial = 0; trial < 6; trial++) begin
    longint anchor;
    int offset;
    offset = 1 + trial % 3;
    start = longint'(cycle) + UPDATE_READ_OFFSET + 10;
    anchor = start + 3 * write_lag - offset - UPDATE_READ_OFFSET;
    pass = quiet_pass(channel, 1'b1);
    pass.loop_hold = 1'b1;
    check(next_anchor(channel, anchor) == anchor, "held pass not placed where planned");
    schedule_pass(pass, anchor);
    wait_cycle(start);
    write_register(channel_address(channel, 'h00), 32'h3);
    write_register(channel_address(channel, 'h00), 32'h1);
    write_register(channel_address(channel, 'h00), 32'h3);
    note_offset("second LOOP_HOLD against update read",
                int'(u_host.write_response_cycle - anchor - UPDATE_READ_OFFSET));
    settle();
    read_register(channel_address(channel, 'h14), data);
    read_register(channel_address(channel, 'h18), data);
    pass.error = phase_error_t'($urandom);
    schedule_pass(pass, next_anchor(channel, 0));
    settle();
    read_register(channel_address(channel, 'h14), data);
    read_register(channel_address(channel, 'h18), data);
    write_register(channel_address(channel, 'h00), 32'h1);
  end
  require_offsets("second LOOP_HOLD against update read", 1, 3);
  set_host_delays(2, 2);
endtask

// Saturate the lock and classifier counts
task automatic test_saturation();
  logic [31:0] data;
  longint anchor;
  pass_t pass;
  $display("[%0d] counter saturation", cycle);
  anchor = longint'(cycle) + 4;
  for (int round = 0; round < 65540; round++) begin
    for (int k = 0; k < 4; k++) begin
      pass = quiet_pass(60 + k, 1'b1);
      case (k)
        0: begin
          pass.slip = 1'b1;
          pass.lock_lost = 1'b1;
        end
        1: begin
          pass.verdict_valid = 1'b1;
          pass.change = 1'b1;
        end
        2: begin
          pass.verdict_valid = 1'b1;
          pass.ambiguous = 1'b1;
        end
        default: pass.correction = 1'b1;
      endcase
      void'(next_anchor(60 + k, anchor));
      schedule_pass(pass, anchor);
      anchor++;
    end
    if (round % 16 == 0) wait_cycle(anchor - 100);
    if (round % 16384 == 0) $display("[%0d] saturation round %0d", cycle, round);
  end
  wait_cycle(anchor);
  settle();
  read_register(channel_address(60, 'h34), data);
  check(data == 32'hFFFF_FFFF, $sformatf("LOCK_COUNT %08x after 65540 slips and losses", data));
  read_register(channel_address(61, 'h1C), data);
  check(data[15:0] == 16'hFFFF, $sformatf("CLASS_COUNT %08x after 65540 changes", data));
  read_register(channel_address(62, 'h1C), data);
  check(data[31:16] == 16'hFFFF, $sformatf("CLASS_COUNT %08x after 65540 ambiguous verdicts", data
        ));
  read_register(14'h1FC, data);
  check(data == 32'h0000_FFFF, $sformatf("CORRECTION_COUNT %08x after 65540 corrections", data));
  read_register(channel_address(63, 'h30), data);
  for (int c = 60; c < 64; c++) write_register(channel_address(c, 'h38), EVENT_ALL);
endtask

// Write one status row into both copies of the status RAM and into the model. The row of 293 bits
// spans five 64-bit register-file macros, which is the only build of the wrapper at 64 channels.
function automatic void preload_status(input int channel, input status_row_t row);
  logic [319:0] padded;
  padded = 320'(row);
  u_dut.u_status.u_status_a.g_macros.g_row[0].g_column[0].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[63:0];
  u_dut.u_status.u_status_a.g_macros.g_row[0].g_column[1].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[127:64];
  u_dut.u_status.u_status_a.g_macros.g_row[0].g_column[2].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[191:128];
  u_dut.u_status.u_status_a.g_macros.g_row[0].g_column[3].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[255:192];
  u_dut.u_status.u_status_a.g_macros.g_row[0].g_column[4].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[319:256];
  u_dut.u_status.u_status_b.g_macros.g_row[0].g_column[0].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[63:0];
  u_dut.u_status.u_status_b.g_macros.g_row[0].g_column[1].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[127:64];
  u_dut.u_status.u_status_b.g_macros.g_row[0].g_column[2].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[191:128];
  u_dut.u_status.u_status_b.g_macros.g_row[0].g_column[3].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[255:192];
  u_dut.u_status.u_status_b.g_macros.g_row[0].g_column[4].g_regfile_64x64.u_macro.u_model.memory[channel] = padded[319:256];
  model_row[channel] = row;
endfunction

// Take every counter across its limit from a preloaded value
task automatic test_counter_limits();
  localparam int CHANNELS = 2;
  localparam int PASSES = 4;
  logic [31:0] data;
  status_row_t row;
  pass_t pass;
  int channel;
  longint anchor;
  logic [31:0] sum_start[CHANNELS] = '{32'h7FFF_FFF0, 32'h8000_0010};
  int error_step[CHANNELS] = '{255, -256};
  $display("[%0d] counters across their limits from preloaded rows", cycle);

  // Release any clear that waits for the next update, then let the channels go idle
  for (int k = 0; k < CHANNELS; k++)
    schedule_pass(quiet_pass(40 + k, 1'b0), next_anchor(40 + k, 0));
  settle();

  // Preload two below every limit
  for (int k = 0; k < CHANNELS; k++) begin
    channel = 40 + k;
    row = model_row[channel];
    row.symbol_count = 32'hFFFF_FFFE;
    row.scurve_sum = sum_start[k];
    row.scurve_count = 32'hFFFF_FFFE;
    row.slips = 16'hFFFE;
    row.lock_losses = 16'hFFFE;
    row.class_changes = 16'hFFFE;
    row.ambiguous_frames = 16'hFFFE;
    row.corrections = 16'hFFFE;
    preload_status(channel, row);
    read_register(channel_address(channel, 'h30), data);
    check(data == 32'hFFFF_FFFE, $sformatf("SYMBOL_COUNT %08x after the preload", data));
  end

  // Step every counter four times: symbols, loop-hold errors, lock losses, two slips then two
  // corrections, and verdicts that alternate between a change and an ambiguity
  anchor = longint'(cycle) + 4;
  for (int n = 0; n < PASSES; n++) begin
    for (int k = 0; k < CHANNELS; k++) begin
      channel = 40 + k;
      pass = quiet_pass(channel, 1'b1);
      pass.loop_hold = 1'b1;
      pass.error = phase_error_t'(error_step[k]);
      pass.slip = n < 2;
      pass.correction = n >= 2;
      pass.lock_lost = 1'b1;
      pass.verdict_valid = 1'b1;
      pass.change = n % 2 == 0;
      pass.ambiguous = n % 2 == 1;
      anchor = next_anchor(channel, anchor);
      schedule_pass(pass, anchor);
    end
  end
  wait_cycle(anchor);
  settle();

  // SYMBOL_COUNT, SCURVE_SUM and SCURVE_COUNT wrap, the halves of LOCK_COUNT and CLASS_COUNT stop
  for (int k = 0; k < CHANNELS; k++) begin
    channel = 40 + k;
    read_register(channel_address(channel, 'h30), data);
    check(data == 32'h2, $sformatf(
          "channel %0d SYMBOL_COUNT %08x, expected a wrap to 2", channel, data));
    read_register(channel_address(channel, 'h14), data);
    check(data == sum_start[k] + 32'(PASSES * error_step[k]), $sformatf(
          "channel %0d SCURVE_SUM %08x, expected a wrap to %08x",
          channel,
          data,
          sum_start[k] + 32'(PASSES * error_step[k])
          ));
    read_register(channel_address(channel, 'h18), data);
    check(data == 32'h2, $sformatf(
          "channel %0d SCURVE_COUNT %08x, expected a wrap to 2", channel, data));
    read_register(channel_address(channel, 'h34), data);
    check(data == 32'hFFFF_FFFF, $sformatf(
          "channel %0d LOCK_COUNT %08x, expected both halves at 0xFFFF", channel, data));
    read_register(channel_address(channel, 'h1C), data);
    check(data == 32'hFFFF_FFFF, $sformatf(
          "channel %0d CLASS_COUNT %08x, expected both halves at 0xFFFF", channel, data));
    read_register(14'h100 + 14'(4 * channel), data);
    check(data == 32'h0000_FFFF, $sformatf(
          "channel %0d CORRECTION_COUNT %08x, expected 0xFFFF", channel, data));
    write_register(channel_address(channel, 'h38), EVENT_ALL);
  end

  // Preload the global counters in the flops and the model with no count in flight
  repeat (COUNT_DELAY + 2) @(posedge clk);
  @(negedge clk);
  u_dut.discard_count = 32'hFFFF_FFFD;
  u_dut.input_count = 32'hFFFF_FFFD;
  u_dut.output_count = 32'hFFFF_FFFD;
  model_discards = 32'hFFFF_FFFD;
  model_inputs = 32'hFFFF_FFFD;
  model_outputs = 32'hFFFF_FFFD;
  for (int n = 0; n < 5; n++) schedule_samples(longint'(cycle) + 3 + 2 * n, 1'b1, 1'b1, 1'b1);
  repeat (20) @(posedge clk);
  read_register(14'h020, data);
  check(data == 32'hFFFF_FFFF, $sformatf("DISCARD_COUNT %08x, expected to stop at 0xFFFFFFFF", data
        ));
  read_register(14'h024, data);
  check(data == 32'h2, $sformatf("INPUT_COUNT %08x, expected a wrap to 2", data));
  read_register(14'h028, data);
  check(data == 32'h2, $sformatf("OUTPUT_COUNT %08x, expected a wrap to 2", data));
endtask

// Background traffic of passes, samples and configuration reads
task automatic run_traffic(input int cycles);
  longint anchor;
  for (int i = 0; i < cycles && traffic_on; i++) begin
    int channel;
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    if ($urandom_range(0, 2) != 0) begin
      anchor = next_anchor(channel, 0);
      if (anchor < longint'(cycle) + 100)
        schedule_pass($urandom_range(0, 9) == 0 ? drain_pass(channel) : random_pass(
                      channel, 1'($urandom)), anchor);
    end
    if ($urandom_range(0, 3) == 0) schedule_samples(longint'(cycle) + 2, 1'b1, 1'($urandom), 1'b0);
    @(posedge clk);
  end
endtask

task automatic run_host_traffic(input int accesses);
  logic [31:0] data;
  for (int i = 0; i < accesses && traffic_on; i++) begin
    int channel;
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    case ($urandom_range(
        0, 4
    ))
      0: write_register(channel_address(channel, 'h04 + 4 * $urandom_range(0, 3)), $urandom);
      1: write_register(channel_address(channel, 'h3C), $urandom);
      default: read_register(channel_address(channel, 4 * $urandom_range(0, 15)), data);
    endcase
  end
endtask

// Play the ingress for the random mix: passes with configuration reads and
// copies, drains and clears, on the first MIX_CHANNELS channels
localparam int MIX_CHANNELS = 16;
longint mix_busy_until[MIX_CHANNELS];
longint mix_clear_until[MIX_CHANNELS];
bit mix_draining[MIX_CHANNELS];
bit mix_clear_cycles[longint];
int mix_counts[4];

task automatic run_ingress_mix(input int cycles);
  longint now;
  longint action_cycle;
  longint anchor;
  int channel;
  pass_t pass;
  for (int c = 0; c < MIX_CHANNELS; c++) begin
    mix_busy_until[c] = 0;
    mix_clear_until[c] = 0;
    mix_draining[c] = 0;
  end
  mix_clear_cycles.delete();
  for (int i = 0; i < cycles && traffic_on; i++) begin
    @(posedge clk);
    now = longint'(cycle);
    action_cycle = now + 3;

    // Release the busy flags whose samples have issued or whose drain is done
    for (int c = 0; c < MIX_CHANNELS; c++) begin
      if (mix_busy_until[c] != 0 && mix_busy_until[c] <= now) begin
        busy_level[c] = 1'b0;
        mix_busy_until[c] = 0;
        mix_draining[c] = 0;
      end
    end

    // Clear a restarting channel once its passes have retired
    channel = $urandom_range(0, MIX_CHANNELS - 1);
    if (regs_ingress_restart_busy[channel] && !regs_ingress_drain_busy[channel]
        && mix_busy_until[channel] == 0 && mix_clear_until[channel] <= now
        && last_pass_cycle[channel] + RETIRE_OFFSET + 4 < action_cycle
        && !copy_read_at(
            action_cycle
        )) begin
      schedule_clear(action_cycle, channel);
      mix_clear_cycles[action_cycle] = 1;
      mix_clear_until[channel] = action_cycle + 1;
      mix_counts[0]++;
      continue;
    end

    // Drain a channel unless an engine copy of it is pending
    if (regs_ingress_drain_busy[channel] && mix_busy_until[channel] == 0
        && mix_clear_until[channel] <= now
        && !(regs_ingress_commit_pending[channel] && !regs_ingress_enable[channel])) begin
      busy_level[channel]   = 1'b1;
      mix_draining[channel] = 1;
      for (int k = 0; k < 2; k++) begin
        anchor = next_anchor(channel, action_cycle + 1);
        schedule_config_read(anchor - 1, channel, 1'b0);
        schedule_pass(drain_pass(channel), anchor);
      end
      schedule_drain_done(anchor + 1, channel);
      mix_busy_until[channel] = anchor + 3;
      mix_counts[1]++;
      continue;
    end

    // Issue a sample of an enabled channel, with the copy when COMMIT is set
    if (regs_ingress_enable[channel] && mix_busy_until[channel] == 0
        && mix_clear_until[channel] <= now && $urandom_range(
            0, 1
        ) == 0) begin
      bit copy;
      anchor = next_anchor(channel, action_cycle + 1);
      copy = regs_ingress_commit_pending[channel] && $urandom_range(0, 2) == 0 &&
          !mix_clear_cycles.exists(anchor - 1);
      busy_level[channel] = 1'b1;
      schedule_config_read(anchor - 1, channel, copy);
      pass = $urandom_range(0, 5) == 0 ? random_pass(channel, 1'b1) :
          quiet_pass(channel, 1'($urandom));
      schedule_pass(pass, anchor);
      if ($urandom_range(0, 3) == 0) schedule_samples(anchor - 2, 1'b1, 1'b0, 1'b0);
      mix_busy_until[channel] = anchor + 1;
      mix_counts[copy?3 : 2]++;
    end
  end
endtask

// Copy-flagged configuration read scheduled for a cycle
function automatic bit copy_read_at(input longint at_cycle);
  int slot;
  slot = int'(at_cycle % STIM_SLOTS);
  return stim_cycle[slot] == at_cycle && stim[slot].config_read.valid && stim[slot].config_read.copy;
endfunction

// Random host accesses to the channels of the mix
task automatic run_host_mix(input int accesses);
  logic [31:0] data;
  for (int i = 0; i < accesses && traffic_on; i++) begin
    int channel;
    channel = $urandom_range(0, MIX_CHANNELS - 1);
    case ($urandom_range(
        0, 9
    ))
      0: write_register(channel_address(channel, 'h00), 32'h1 | ($urandom & 32'h702));
      1: write_register(channel_address(channel, 'h00), $urandom & 32'h703);
      2:
      write_register(channel_address(channel, 'h04 + 4 * $urandom_range(0, 3)), $urandom,
                     4'($urandom));
      3: write_register(channel_address(channel, 'h38), $urandom);
      4: write_register(channel_address(channel, 'h3C), $urandom);
      5: write_register(14'h014, $urandom);
      6: read_register(14'h2000 + 14'(4 * channel), data);
      default: begin
        if ($urandom_range(0, 4) == 0) read_register(14'h010 + 14'(4 * $urandom_range(0, 6)), data);
        else read_register(channel_address(channel, 4 * $urandom_range(0, 15)), data);
      end
    endcase
  end
endtask

// Mix host accesses, passes, copies, drains and clears on a few channels
task automatic test_random_mix(input int cycles);
  logic [31:0] data;
  $display("[%0d] random mix on %0d channels", cycle, MIX_CHANNELS);
  foreach (mix_counts[i]) mix_counts[i] = 0;
  set_host_delays(2, 2);
  traffic_on = 1;
  fork
    run_ingress_mix(cycles);
    begin
      run_host_mix(cycles / 6);
      traffic_on = 0;
    end
  join
  traffic_on = 0;
  settle();
  for (int c = 0; c < MIX_CHANNELS; c++) busy_level[c] = 1'b0;
  repeat (8) @(posedge clk);
  for (int c = 0; c < MIX_CHANNELS; c++) begin
    for (int offset = 0; offset < 'h40; offset += 4)
    read_register(channel_address(c, offset), data);
  end
  $display("[%0d] random mix: %0d clears, %0d drains, %0d passes, %0d copies at issue", cycle,
           mix_counts[0], mix_counts[1], mix_counts[2], mix_counts[3]);
  check(mix_counts[0] >= 5 && mix_counts[1] >= 5 && mix_counts[3] >= 5,
        "the random mix made too few clears, drains or copies at issue");
endtask

// Read every register of every channel
task automatic read_everything();
  logic [31:0] data;
  for (int i = 0; i < jd_map_global_count(); i++) read_register(14'(jd_map_global(i, 0)), data);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int offset = 0; offset < 'h40; offset += 4)
    read_register(channel_address(c, offset), data);
  end
endtask

// Reset in the middle of the sweep and in traffic after it
task automatic test_reset_in_traffic();
  $display("[%0d] reset in traffic", cycle);
  traffic_on = 1;
  fork
    run_traffic(3000);
    run_host_traffic(400);
    begin
      repeat (1500) @(posedge clk);
      traffic_on = 0;
      apply_reset(5);
    end
  join
  traffic_on = 0;

  // Reset again in the middle of the sweep
  $display("[%0d] reset in the middle of the sweep", cycle);
  @(posedge rst_sync_n);
  repeat (SWEEP_ROWS / 2) @(posedge clk);
  apply_reset(4);
  wait_ready();
  $display("[%0d] every register after the sweep", cycle);
  set_host_delays(2, 2);
  read_everything();
  for (int c = 0; c < NUM_CHANNELS; c++) schedule_config_read(longint'(cycle) + 2 + c, c, 1'b0);
  repeat (NUM_CHANNELS + 4) @(posedge clk);
endtask

task automatic run_tests();
  apply_reset(4);
  test_first_cycles();
  test_header();
  test_reset_values();
  test_access_types();
  test_unmapped();
  test_strobes();
  test_control_strobes();
  test_config_reads();
  test_corrector_mode();
  calibrate();
  test_host_rate();
  test_copy_against_cfg_write();
  test_clear_copy();
  test_engine_copy();
  test_cfg_read_behind_copies();
  test_events();
  test_w1c_race();
  test_coefficients();
  test_counters_all_channels();
  test_status_read_race();
  test_mirror_clear_race();
  test_scurve_clear_race();
  test_saturation();
  test_counter_limits();
  test_random_mix(30000);
  test_reset_in_traffic();
  test_first_after_sweep(7);
  test_context_ready();
endtask
