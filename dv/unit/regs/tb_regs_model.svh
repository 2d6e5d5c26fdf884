// Register block reference model

localparam int CFG_WORDS = 4;
localparam int BUCKETS = 64;
localparam int HISTORY = 8;
localparam logic [31:0] CFG_WRITABLE[CFG_WORDS] = '{
    32'h00F1_3F77,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h07FF_FFFF
};

typedef logic [CFG_WORDS-1:0][31:0] cfg_image_t;

// Reports of one pass, gathered at the cycle in which the update reads its row
typedef struct packed {
  logic              valid;
  longint            read_cycle;
  channel_t          channel;
  agc_status_t       agc;
  timing_status_t    timing;
  phase_status_t     phase;
  frame_status_t     frame;
  snr_status_t       snr;
  output_status_t    hold;
  class_event_t      verdict;
  lock_event_t       lock;
  derotator_status_t derotator;
  logic              retire_valid;
  logic              retire_phase_lock;
} pass_reports_t;

typedef struct packed {
  logic        valid;
  longint      read_cycle;
  longint      write_cycle;
  channel_t    channel;
  logic        saw_mirror_clear;
  logic        saw_scurve_clear;
  status_row_t row;
  event_bits_t raised;
} pending_update_t;

typedef struct packed {
  longint     cycle;
  cfg_image_t image;
} shadow_change_t;

// Host read waiting for its data
typedef struct packed {
  logic [13:0] address;
  longint      accept_cycle;
  longint      valid_cycle;
} host_read_t;

// Host read returned, to be compared once the shadow port use is known
typedef struct packed {
  logic [13:0] address;
  longint      accept_cycle;
  longint      valid_cycle;
  longint      data_cycle;
  logic [31:0] data;
} config_host_read_t;

// Flops
bit model_enable[NUM_CHANNELS];
bit model_loop_hold[NUM_CHANNELS];
bit model_commit[NUM_CHANNELS];
bit model_restart[NUM_CHANNELS];
bit model_drain[NUM_CHANNELS];
event_bits_t model_event[NUM_CHANNELS];
event_bits_t model_mask[NUM_CHANNELS];
event_bits_t raised_last_edge[NUM_CHANNELS];
bit model_irq_enable;
bit model_irq_status;
logic [NUM_CHANNELS-1:0] model_irq_channels;
bit model_irq_pin;
logic [31:0] model_discards;
logic [31:0] model_inputs;
logic [31:0] model_outputs;
int count_line_accepted[COUNT_DELAY];
int count_line_discarded[COUNT_DELAY];
int count_line_beats[COUNT_DELAY];

// RAMs and clear bits
cfg_image_t model_shadow[NUM_CHANNELS];
cfg_image_t model_active[NUM_CHANNELS];
shadow_change_t shadow_history[NUM_CHANNELS][$];
status_row_t model_row[NUM_CHANNELS];
bit model_mirror_clear[NUM_CHANNELS];
bit model_scurve_clear[NUM_CHANNELS];
longint mirror_set_cycle[NUM_CHANNELS];
longint scurve_set_cycle[NUM_CHANNELS];

// Pipelines of the model
pass_reports_t aligned[BUCKETS];
pending_update_t updates[BUCKETS];
cfg_image_t active_write_image[BUCKETS];
int active_write_channel[BUCKETS];
longint active_write_cycle[BUCKETS];
bit shadow_port_busy[longint];

// Host bus monitor
bit aw_held;
logic [13:0] aw_address;
longint aw_cycle;
longint w_cycle;
bit w_held;
logic [31:0] w_data;
logic [3:0] w_strobe;
bit b_waiting;
logic [1:0] expected_bresp;
bit ar_pending;
host_read_t read_now;
logic [31:0] read_expected;
logic [1:0] read_expected_response;
config_host_read_t config_reads[$];

// Configuration read of the ingress waiting for its word
bit config_expected_valid;
chan_config_t config_expected;
int config_expected_channel;

// Reset and ready
bit model_in_reset = 1;
bit reset_seen = 0;
longint release_cycle = 0;
bit model_ready;

// Engine copies
longint engine_copies = 0;
longint engine_wait[NUM_CHANNELS];
int engine_wait_limit = 200;

// Results
int reads_compared = 0;
int config_reads_compared = 0;
int updates_applied = 0;

function automatic chan_config_t image_config(input cfg_image_t image);
  chan_config_t value;
  value.constellation_mode = constellation_mode_e'(image[0][2:0]);
  value.detector = detector_e'(image[0][6:4]);
  value.hierarchical = image[0][8];
  value.frame_miss_limit = image[0][11:9];
  value.freq_blocks_log2 = image[0][13:12];
  value.gain_freeze = image[0][16];
  value.iq_enable = image[0][20];
  value.iq_hold = image[0][21];
  value.iq_rate = image[0][23:22];
  value.phase_alpha = image[1][7:0];
  value.phase_beta = image[1][15:8];
  value.timing_alpha = image[2][7:0];
  value.timing_beta = image[2][15:8];
  value.gain_initial = image[3][15:0];
  value.gain_target = image[3][23:16];
  value.gain_block_code = image[3][26:24];
  return value;
endfunction

function automatic cfg_image_t reset_image();
  cfg_image_t image;
  image[0] = 32'h0000_0621;
  image[1] = 32'h0000_2E26;
  image[2] = 32'h0000_3027;
  image[3] = 32'h0200_1000;
  return image;
endfunction

function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
  return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
endfunction

// Split an address into global offset or channel and offset
function automatic bit address_mapped(input logic [13:0] address, output int channel,
                                      output int offset);
  logic [13:0] word;
  word = {address[13:2], 2'b00};
  channel = -1;
  offset = int'(word);
  if (word >= 14'h2100) return 0;

  // Take the IQ_COEFF block as global offsets 0x2000 to 0x20FC
  if (word >= 14'h2000) return 1;
  if (word >= 14'h1000) begin
    channel = int'((word - 14'h1000) >> 6);
    offset  = int'(word[5:0]);
    return 1;
  end
  return word == 14'h000 || word == 14'h004 || (word >= 14'h010 && word <= 14'h028)
      || (word >= 14'h100 && word <= 14'h1FC);
endfunction

// Shadow image of a channel as it was stored in a given cycle
function automatic cfg_image_t shadow_at(input int channel, input longint at_cycle);
  cfg_image_t image;
  image = model_shadow[channel];
  for (int i = shadow_history[channel].size() - 1; i >= 0; i--) begin
    if (shadow_history[channel][i].cycle > at_cycle) image = shadow_history[channel][i].image;
  end
  return image;
endfunction

function automatic void record_shadow(input int channel, input cfg_image_t image);
  shadow_history[channel].push_back('{cycle: longint'(cycle), image: model_shadow[channel]});
  if (shadow_history[channel].size() > HISTORY) void'(shadow_history[channel].pop_front());
  model_shadow[channel] = image;
endfunction

// Status row as the host sees it, with the pending clears applied
function automatic status_row_t visible_row(input int channel);
  status_row_t row;
  row = model_row[channel];
  if (model_mirror_clear[channel]) row = mirror_cleared(row);
  if (model_scurve_clear[channel]) begin
    row.scurve_sum   = '0;
    row.scurve_count = '0;
  end
  return row;
endfunction

function automatic status_row_t mirror_cleared(input status_row_t row);
  status_row_t value;
  value = row;
  value.frame_lock = 1'b0;
  value.phase_lock = 1'b0;
  value.constellation = CONST_QPSK;
  value.rotation = '0;
  value.hold_filled = 1'b0;
  value.winner_found = 1'b0;
  value.class_constellation = CONST_QPSK;
  value.noise = '0;
  value.llr_scale = '0;
  value.freq = '0;
  value.gain = '0;
  value.iq_coeff = '0;
  return value;
endfunction

function automatic logic [15:0] saturating_add(input logic [15:0] value, input bit step);
  return (step && value != 16'hFFFF) ? value + 16'd1 : value;
endfunction

// Register value in the sample cycle of a read
function automatic logic [31:0] register_value(input int channel, input int offset);
  status_row_t row;
  if (channel < 0) begin
    // CORRECTION_COUNT of channel (offset - 0x100) / 4
    if (offset >= 'h100 && offset <= 'h1FC) begin
      return {16'h0, visible_row((offset - 'h100) >> 2).corrections};
    end

    // IQ_COEFF of channel (offset - 0x2000) / 4, each part sign-extended
    if (offset >= 'h2000 && offset <= 'h20FC) begin
      row = visible_row((offset - 'h2000) >> 2);
      return {16'(signed'(row.iq_coeff.q)), 16'(signed'(row.iq_coeff.i))};
    end
    case (offset)
      'h000:   return 32'h4A44_0300;
      'h004:   return 32'h008F_0340;
      'h010:   return 32'(model_irq_status);
      'h014:   return 32'(model_irq_enable);
      'h018:   return model_irq_channels[31:0];
      'h01C:   return model_irq_channels[63:32];
      'h020:   return model_discards;
      'h024:   return model_inputs;
      'h028:   return model_outputs;
      default: return 32'h0;
    endcase
  end
  row = visible_row(channel);
  case (offset)
    'h00:
    return {
      21'h0,
      model_drain[channel],
      model_restart[channel],
      model_commit[channel],
      6'h0,
      model_loop_hold[channel],
      model_enable[channel]
    };
    'h04, 'h08, 'h0C, 'h10: return model_shadow[channel][(offset>>2)-1];
    'h14: return row.scurve_sum;
    'h18: return row.scurve_count;
    'h1C: return {row.ambiguous_frames, row.class_changes};
    'h20:
    return {
      17'h0,
      row.winner_found,
      row.class_constellation,
      row.hold_filled,
      model_drain[channel],
      model_restart[channel],
      model_commit[channel],
      row.rotation,
      row.constellation,
      row.phase_lock,
      row.frame_lock,
      model_enable[channel]
    };
    'h24: return {row.llr_scale, row.noise};
    'h28: return row.freq;
    'h2C: return {16'h0, row.gain};
    'h30: return row.symbol_count;
    'h34: return {row.lock_losses, row.slips};
    'h38: return 32'(model_event[channel]);
    'h3C: return 32'(model_mask[channel]);
    default: return 32'h0;
  endcase
endfunction

// Fold the reports of one pass into its row
function automatic status_row_t apply_reports(input status_row_t base, input pass_reports_t pass,
                                              output event_bits_t raised);
  status_row_t row;
  row = base;
  raised = '0;
  if (pass.agc.valid) row.gain = pass.agc.gain;
  if (pass.timing.valid && pass.timing.strobe) row.symbol_count = row.symbol_count + 32'd1;
  if (pass.phase.valid) begin
    row.freq = pass.phase.freq;
    if (pass.phase.loop_hold) begin
      row.scurve_sum   = row.scurve_sum + 32'(signed'(pass.phase.error));
      row.scurve_count = row.scurve_count + 32'd1;
    end
  end
  if (pass.frame.valid) begin
    row.frame_lock = pass.frame.frame_lock;
    row.rotation = pass.frame.rotation;
    row.slips = saturating_add(row.slips, pass.frame.slip);
    row.lock_losses = saturating_add(row.lock_losses, pass.frame.lock_lost);
    raised[EVENT_FRAME_LOCK_ACQUIRED] = pass.frame.lock_acquired;
    raised[EVENT_FRAME_LOCK_LOST] = pass.frame.lock_lost;
    raised[EVENT_SLIP] = pass.frame.slip;
    row.corrections = saturating_add(row.corrections, pass.frame.correction);
    raised[6] = pass.frame.correction;
  end
  if (pass.lock.valid) raised[EVENT_PHASE_LOCK_LOST] = pass.lock.lost;
  if (pass.derotator.valid) begin
    row.iq_coeff = pass.derotator.coeff;
    raised[7] = pass.derotator.clamp;
  end
  if (pass.verdict.valid) begin
    row.class_constellation = pass.verdict.constellation;
    if (!pass.verdict.ambiguous) row.winner_found = 1'b1;
    row.class_changes = saturating_add(row.class_changes, pass.verdict.change);
    row.ambiguous_frames = saturating_add(row.ambiguous_frames, pass.verdict.ambiguous);
    raised[EVENT_CONSTELLATION_CHANGE] = pass.verdict.change;
    raised[EVENT_AMBIGUITY] = pass.verdict.ambiguous;
  end
  if (pass.snr.valid) begin
    row.noise = pass.snr.noise;
    row.llr_scale = pass.snr.llr_scale;
  end
  if (pass.hold.valid) begin
    row.constellation = pass.hold.constellation;
    row.hold_filled   = pass.hold.hold_filled;
  end
  if (pass.retire_valid) row.phase_lock = pass.retire_phase_lock;
  return row;
endfunction

// Put one unit report into the bucket of its pass
function automatic void gather(input int offset, input channel_t channel, input string unit,
                               inout pass_reports_t pass);
  longint read_cycle;
  read_cycle = longint'(cycle) - offset + UPDATE_READ_OFFSET;
  pass = aligned[read_cycle%BUCKETS];
  if (!pass.valid || pass.read_cycle != read_cycle) begin
    pass = '0;
    pass.valid = 1'b1;
    pass.read_cycle = read_cycle;
    pass.channel = channel;
  end else if (pass.channel != channel) begin
    fail($sformatf(
         "testbench drives the %s report of channel %0d into a pass of channel %0d",
         unit,
         channel,
         pass.channel
         ));
  end
endfunction

function automatic void model_reset();
  cfg_image_t image;
  image = reset_image();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    model_enable[c] = 0;
    model_loop_hold[c] = 0;
    model_commit[c] = 0;
    model_restart[c] = 0;
    model_drain[c] = 0;
    model_event[c] = '0;
    model_mask[c] = '0;
    raised_last_edge[c] = '0;
    model_shadow[c] = image;
    model_active[c] = image;
    shadow_history[c].delete();
    model_row[c] = '0;
    model_mirror_clear[c] = 0;
    model_scurve_clear[c] = 0;
    mirror_set_cycle[c] = 0;
    scurve_set_cycle[c] = 0;
    engine_wait[c] = 0;
  end
  for (int i = 0; i < BUCKETS; i++) begin
    aligned[i] = '0;
    updates[i] = '0;
    active_write_channel[i] = -1;
    active_write_cycle[i] = -1;
  end
  for (int i = 0; i < COUNT_DELAY; i++) begin
    count_line_accepted[i] = 0;
    count_line_discarded[i] = 0;
    count_line_beats[i] = 0;
  end
  shadow_port_busy.delete();
  config_reads.delete();
  model_irq_enable = 0;
  model_irq_status = 0;
  model_irq_channels = '0;
  model_irq_pin = 0;
  model_discards = '0;
  model_inputs = '0;
  model_outputs = '0;
  aw_held = 0;
  w_held = 0;
  b_waiting = 0;
  ar_pending = 0;
  read_now = '0;
  config_expected_valid = 0;
  model_ready = 0;
endfunction

// Apply a host write in its write cycle
function automatic void host_write(input logic [13:0] address, input logic [31:0] data,
                                   input logic [3:0] strobe);
  int channel;
  int offset;
  logic [31:0] mask;
  cfg_image_t image;
  mask = strobe_mask(strobe);
  if (!address_mapped(address, channel, offset)) begin
    expected_bresp = RESP_SLVERR;
    return;
  end
  expected_bresp = RESP_OKAY;
  if (channel < 0) begin
    if (offset == 'h014 && strobe[0]) model_irq_enable = data[0];
    return;
  end
  case (offset)
    'h00: begin
      cover_control_write(channel, data, strobe);
      if (strobe[0]) begin
        if (model_enable[channel] && !data[0]) begin
          model_drain[channel]   = 1;
          model_restart[channel] = 1;
        end
        if (!model_loop_hold[channel] && data[1]) begin
          model_scurve_clear[channel] = 1;
          scurve_set_cycle[channel]   = longint'(cycle);
        end
        model_enable[channel] = data[0];
        model_loop_hold[channel] = data[1];
      end
      if (strobe[1]) begin
        if (data[8]) model_commit[channel] = 1;
        if (data[9]) model_restart[channel] = 1;
        if (data[10]) model_drain[channel] = 1;
      end
    end
    'h04, 'h08, 'h0C, 'h10: begin
      image = model_shadow[channel];
      mask = mask & CFG_WRITABLE[(offset>>2)-1];
      image[(offset>>2)-1] = (image[(offset>>2)-1] & ~mask) | (data & mask);
      record_shadow(channel, image);
    end
    'h38: begin
      if (strobe[0])
        model_event[channel] = (model_event[channel] & ~data[EVENT_WIDTH-1:0])
            | raised_last_edge[channel];
    end
    'h3C: begin
      if (strobe[0]) model_mask[channel] = data[EVENT_WIDTH-1:0];
    end
    default: ;
  endcase
endfunction

// Compare the flop outputs toward the ingress with the model
function automatic void check_outputs();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (regs_ingress_enable[c] !== model_enable[c] || regs_ingress_loop_hold[c] !== model_loop_hold[c]
        || regs_ingress_restart_busy[c] !== model_restart[c]
        || regs_ingress_drain_busy[c] !== model_drain[c]) begin
      fail($sformatf(
           "channel %0d: ENABLE %0d LOOP_HOLD %0d RESTART %0d DRAIN %0d, model %0d %0d %0d %0d",
           c,
           regs_ingress_enable[c],
           regs_ingress_loop_hold[c],
           regs_ingress_restart_busy[c],
           regs_ingress_drain_busy[c],
           model_enable[c],
           model_loop_hold[c],
           model_restart[c],
           model_drain[c]
           ));
    end
  end
  if (dmd_host_irq !== model_irq_pin)
    fail($sformatf("interrupt %0d, model %0d", dmd_host_irq, model_irq_pin));
endfunction

function automatic void check_commit();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (regs_ingress_commit_pending[c] !== model_commit[c]) begin
      fail($sformatf(
           "channel %0d: COMMIT %0d, model %0d", c, regs_ingress_commit_pending[c], model_commit[c]
           ));
      model_commit[c] = regs_ingress_commit_pending[c];
    end
  end
endfunction

function automatic void store_pass(input pass_reports_t pass);
  aligned[pass.read_cycle%BUCKETS] = pass;
endfunction

function automatic void schedule_active_write(input int channel, input cfg_image_t image,
                                              input longint visible_cycle);
  int slot;
  slot = int'(visible_cycle % BUCKETS);
  check(active_write_cycle[slot] < 0, "two active RAM writes in one cycle");
  active_write_image[slot]   = image;
  active_write_channel[slot] = channel;
  active_write_cycle[slot]   = visible_cycle;
endfunction

function automatic bit config_offset(input int channel, input int offset);
  return channel >= 0 && offset >= 'h04 && offset <= 'h10;
endfunction

// Follow the AXI4-Lite handshakes of this cycle
function automatic void monitor_host();
  int channel;
  int offset;
  if (host_dmd_awvalid && dmd_host_awready) begin
    check(!aw_held, "second write address accepted while one is held");
    aw_held = 1;
    aw_address = host_dmd_awaddr;
    aw_cycle = longint'(cycle);
  end
  if (host_dmd_wvalid && dmd_host_wready) begin
    check(!w_held, "second write data accepted while one is held");
    w_held   = 1;
    w_data   = host_dmd_wdata;
    w_strobe = host_dmd_wstrb;
    w_cycle  = longint'(cycle);
  end
  if (dmd_host_bvalid) begin
    b_waiting = !host_dmd_bready;
    if (host_dmd_bready && dmd_host_bresp !== expected_bresp)
      fail($sformatf(
           "write response %s, expected %s",
           response_name(
               dmd_host_bresp
           ),
           response_name(
               expected_bresp
           )
           ));
  end else begin
    b_waiting = 0;
  end
  if (dmd_host_rvalid && ar_pending && read_now.valid_cycle < 0)
    read_now.valid_cycle = longint'(cycle);
  if (dmd_host_rvalid && host_dmd_rready) begin
    check(ar_pending, "read data without a read address");
    if (address_mapped(read_now.address, channel, offset) && config_offset(channel, offset)) begin
      check(dmd_host_rresp === RESP_OKAY, $sformatf(
            "read of %04x answered %s", read_now.address, response_name(dmd_host_rresp)));
      config_reads.push_back('{address: read_now.address, accept_cycle: read_now.accept_cycle,
                             valid_cycle: read_now.valid_cycle, data_cycle: longint'(cycle),
                             data: dmd_host_rdata});
    end else begin
      check(read_now.valid_cycle == read_now.accept_cycle + READ_SAMPLE_DELAY + 2, $sformatf(
            "read of %04x accepted in cycle %0d has RVALID from cycle %0d",
            read_now.address,
            read_now.accept_cycle,
            read_now.valid_cycle
            ));
      reads_compared++;
      if (dmd_host_rdata !== read_expected || dmd_host_rresp !== read_expected_response)
        fail($sformatf(
             "read of %04x accepted in cycle %0d gave %08x %s, expected %08x %s",
             read_now.address,
             read_now.accept_cycle,
             dmd_host_rdata,
             response_name(
                 dmd_host_rresp
             ),
             read_expected,
             response_name(
                 read_expected_response
             )
             ));
    end
    ar_pending = 0;
  end
  if (host_dmd_arvalid && dmd_host_arready) begin
    check(!ar_pending, "second read address accepted while one is waiting");
    ar_pending = 1;
    read_now.address = host_dmd_araddr;
    read_now.accept_cycle = longint'(cycle);
    read_now.valid_cycle = -1;
  end
endfunction

// Compare CFG reads with the shadow in the first cycle no copy held its read port
function automatic void compare_config_reads();
  config_host_read_t entry;
  longint sample_cycle;
  int channel;
  int offset;
  cfg_image_t image;
  while (config_reads.size() != 0 && config_reads[0].data_cycle + 4 <= longint'(cycle)) begin
    entry = config_reads.pop_front();
    void'(address_mapped(entry.address, channel, offset));
    sample_cycle = entry.accept_cycle + READ_SAMPLE_DELAY;
    while (shadow_port_busy.exists(sample_cycle)) sample_cycle++;
    image = shadow_at(channel, sample_cycle);
    reads_compared++;
    check(entry.valid_cycle == sample_cycle + 2, $sformatf(
          "read of %04x performed in cycle %0d has RVALID from cycle %0d",
          entry.address,
          sample_cycle,
          entry.valid_cycle
          ));
    if (entry.data !== image[(offset>>2)-1])
      fail($sformatf(
           "read of %04x accepted in cycle %0d gave %08x, expected %08x (shadow in cycle %0d)",
           entry.address,
           entry.accept_cycle,
           entry.data,
           image[(offset>>2)-1],
           sample_cycle
           ));
  end
endfunction

// Step the model once a cycle
always @(posedge clk) begin
  pass_reports_t pass;
  pending_update_t update;
  int channel;
  int offset;
  int slot;
  status_row_t row;
  event_bits_t raised;
  logic [NUM_CHANNELS-1:0] mirror_set;
  logic [NUM_CHANNELS-1:0] copy_cleared;
  int copy_channel;

  mirror_set   = '0;
  copy_cleared = '0;

  if (!rst_sync_n) begin
    model_reset();
    model_in_reset = 1;
    reset_seen = 1;
  end else if (reset_seen) begin
    if (model_in_reset) begin
      model_in_reset = 0;
      release_cycle  = longint'(cycle);
    end

    // Perform the write whose response rises in this cycle
    if (dmd_host_bvalid && !b_waiting) begin
      check(aw_held && w_held, "write response without address and data");
      check(longint'(cycle) == (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 2, $sformatf(
            "write with handshakes in cycles %0d and %0d has BVALID from cycle %0d",
            aw_cycle,
            w_cycle,
            cycle
            ));
      host_write(aw_address, w_data, w_strobe);
      aw_held = 0;
      w_held  = 0;
    end

    // Compare the ready outputs, controls and COMMIT bits of this cycle
    if (longint'(cycle) - release_cycle >= READY_FIRST_CYCLE) model_ready = 1;
    if (regs_ingress_ready !== model_ready)
      fail($sformatf(
           "regs_ingress_ready %0d in cycle %0d after the reset release, expected %0d",
           regs_ingress_ready,
           longint'(cycle) - release_cycle,
           model_ready
           ));
    if (!model_ready && (dmd_host_awready || dmd_host_wready || dmd_host_arready))
      fail($sformatf(
           "AXI4-Lite ready in cycle %0d after the reset release, before the sweep ends",
           longint'(cycle) - release_cycle
           ));
    check_outputs();
    check_commit();

    // Compare the word of last cycle's configuration read
    if (config_expected_valid) begin
      config_reads_compared++;
      if (regs_ingress_config !== config_expected)
        fail($sformatf(
             "configuration word of channel %0d is %h, expected %h",
             config_expected_channel,
             regs_ingress_config,
             config_expected
             ));
      config_expected_valid = 0;
    end

    // Land the active RAM writes of copies
    slot = int'(cycle % BUCKETS);
    if (active_write_cycle[slot] == longint'(cycle)) begin
      model_active[active_write_channel[slot]] = active_write_image[slot];
      active_write_cycle[slot] = -1;
    end

    // Take the configuration read at issue
    copy_channel = -1;
    if (ingress_regs_config_read.valid) begin
      channel = int'(ingress_regs_config_read.channel);
      config_expected_valid = 1;
      config_expected_channel = channel;
      if (ingress_regs_config_read.copy) begin
        check(model_commit[channel], $sformatf(
              "testbench issues a copy of channel %0d without COMMIT", channel));
        config_expected = image_config(model_shadow[channel]);
        copy_channel = channel;
      end else begin
        config_expected = image_config(model_active[channel]);
      end
    end

    // Copy at a channel clear
    if (ingress_ctx_clear.valid) begin
      channel = int'(ingress_ctx_clear.channel);
      mirror_set[channel] = 1'b1;
      if (model_commit[channel]) begin
        check(copy_channel < 0, "testbench issues a copy in the cycle of a channel clear");
        copy_channel = channel;
      end
    end

    // Copy the lowest waiting disabled channel
    if (copy_channel < 0) begin
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (model_commit[c] && !model_enable[c] && !ingress_regs_busy[c]) copy_channel = c;
      end
      if (copy_channel >= 0) engine_copies++;
    end
    if (copy_channel >= 0) begin
      schedule_active_write(copy_channel, model_shadow[copy_channel], longint'(cycle) + 2);
      shadow_port_busy[cycle] = 1;
      copy_cleared[copy_channel] = 1'b1;
    end

    // Sample the host read of this read cycle
    if (ar_pending && longint'(cycle) == read_now.accept_cycle + READ_SAMPLE_DELAY) begin
      if (!address_mapped(read_now.address, channel, offset)) begin
        read_expected = 32'h0;
        read_expected_response = RESP_SLVERR;
      end else begin
        read_expected = register_value(channel, offset);
        read_expected_response = RESP_OKAY;
      end
    end

    // Gather this cycle's reports into their passes
    if (agc_regs_status.valid) begin
      gather(AGC_OFFSET, agc_regs_status.channel, "gain", pass);
      pass.agc = agc_regs_status;
      store_pass(pass);
    end
    if (timing_regs_status.valid) begin
      gather(TIMING_OFFSET, timing_regs_status.channel, "timing", pass);
      pass.timing = timing_regs_status;
      store_pass(pass);
    end
    if (derotator_regs_status.valid) begin
      gather(DEROTATOR_OFFSET, derotator_regs_status.channel, "derotator", pass);
      pass.derotator = derotator_regs_status;
      store_pass(pass);
    end
    if (phase_regs_status.valid) begin
      gather(PHASE_OFFSET, phase_regs_status.channel, "phase", pass);
      pass.phase = phase_regs_status;
      store_pass(pass);
    end
    if (phase_regs_lock.valid) begin
      gather(LOCK_OFFSET, phase_regs_lock.channel, "lock", pass);
      pass.lock = phase_regs_lock;
      store_pass(pass);
    end
    if (frame_regs_status.valid) begin
      gather(FRAME_OFFSET, frame_regs_status.channel, "frame", pass);
      pass.frame = frame_regs_status;
      store_pass(pass);
    end
    if (frame_regs_class_event.valid) begin
      gather(CLASS_OFFSET, frame_regs_class_event.channel, "verdict", pass);
      pass.verdict = frame_regs_class_event;
      store_pass(pass);
    end
    if (snr_regs_status.valid) begin
      gather(SNR_OFFSET, snr_regs_status.channel, "SNR", pass);
      pass.snr = snr_regs_status;
      store_pass(pass);
    end
    if (output_regs_status.valid) begin
      gather(OUTPUT_OFFSET, output_regs_status.channel, "hold", pass);
      pass.hold = output_regs_status;
      store_pass(pass);
    end
    if (egress_regs_retire_valid) begin
      gather(RETIRE_OFFSET, egress_regs_retire_channel, "retire", pass);
      pass.retire_valid = 1'b1;
      pass.retire_phase_lock = egress_regs_retire_phase_lock;
      store_pass(pass);
    end

    // Read the row of this cycle's update
    pass = aligned[cycle%BUCKETS];
    if (pass.valid && pass.read_cycle == longint'(cycle)) begin
      channel = int'(pass.channel);
      update = '0;
      update.valid = 1'b1;
      update.read_cycle = longint'(cycle);
      update.write_cycle = longint'(cycle) + UPDATE_WRITE_DELAY;
      update.channel = pass.channel;
      update.saw_mirror_clear = model_mirror_clear[channel];
      update.saw_scurve_clear = model_scurve_clear[channel];
      row = model_row[channel];
      if (update.saw_mirror_clear) row = mirror_cleared(row);
      if (update.saw_scurve_clear) begin
        row.scurve_sum   = '0;
        row.scurve_count = '0;
      end
      update.row = apply_reports(row, pass, raised);
      update.raised = raised;
      check(!updates[update.write_cycle%BUCKETS].valid, "two status updates in one write cycle");
      updates[update.write_cycle%BUCKETS] = update;
      aligned[cycle%BUCKETS].valid = 1'b0;
    end

    // Register the interrupt flags from EVENT and EVENT_MASK
    model_irq_pin = model_irq_enable && model_irq_status;
    model_irq_status = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model_irq_channels[c] = |(model_event[c] & model_mask[c]);
      if (model_irq_channels[c]) model_irq_status = 1;
    end

    // Complete commands and clear COMMIT after each copy cycle
    if (ingress_regs_drain_done_valid) model_drain[ingress_regs_drain_done_channel] = 0;
    if (ingress_ctx_clear.valid) model_restart[ingress_ctx_clear.channel] = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (copy_cleared[c]) model_commit[c] = 0;
    end

    // Write the row of this cycle's update
    update = updates[cycle%BUCKETS];
    for (int c = 0; c < NUM_CHANNELS; c++) raised_last_edge[c] = '0;
    if (update.valid && update.write_cycle == longint'(cycle)) begin
      channel = int'(update.channel);
      model_row[channel] = update.row;
      model_event[channel] |= update.raised;
      raised_last_edge[channel] = update.raised;
      if (update.saw_mirror_clear && mirror_set_cycle[channel] <= update.read_cycle)
        model_mirror_clear[channel] = 0;
      if (update.saw_scurve_clear && scurve_set_cycle[channel] <= update.read_cycle)
        model_scurve_clear[channel] = 0;
      updates[cycle%BUCKETS].valid = 1'b0;
      updates_applied++;
    end

    // Set the clear bits, which win over an update's release
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (mirror_set[c]) begin
        model_mirror_clear[c] = 1;
        mirror_set_cycle[c]   = longint'(cycle) + 1;
      end
    end

    // Count samples and beats
    for (int i = COUNT_DELAY - 1; i > 0; i--) begin
      count_line_accepted[i] = count_line_accepted[i-1];
      count_line_discarded[i] = count_line_discarded[i-1];
      count_line_beats[i] = count_line_beats[i-1];
    end
    count_line_accepted[0] = int'(ingress_regs_sample_accepted);
    count_line_discarded[0] = int'(ingress_regs_sample_discarded);
    count_line_beats[0] = int'(egress_regs_beat_sent);
    model_inputs += 32'(count_line_accepted[COUNT_DELAY-1]);
    if (count_line_discarded[COUNT_DELAY-1] != 0 && model_discards != 32'hFFFF_FFFF)
      model_discards += 32'd1;
    model_outputs += 32'(count_line_beats[COUNT_DELAY-1]);

    // Watch for an engine copy that never comes
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (model_commit[c] && !model_enable[c] && !ingress_regs_busy[c]) begin
        engine_wait[c]++;
        if (engine_wait[c] == engine_wait_limit)
          fail($sformatf("channel %0d: engine copy not made in %0d cycles", c, engine_wait_limit));
      end else begin
        engine_wait[c] = 0;
      end
    end

    // Follow the host handshakes
    monitor_host();
    compare_config_reads();
  end
end
