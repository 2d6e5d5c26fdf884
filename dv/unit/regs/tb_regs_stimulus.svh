// Pipeline-side stimulus

localparam int STIM_SLOTS = 256;
localparam longint SPACING = longint'(MIN_SPACING);

// Everything the pipeline presents in one cycle
typedef struct packed {
  agc_status_t       agc;
  timing_status_t    timing;
  phase_status_t     phase;
  frame_status_t     frame;
  snr_status_t       snr;
  output_status_t    hold;
  class_event_t      verdict;
  lock_event_t       lock;
  derotator_status_t derotator;
  logic              retire_channel_valid;
  logic              retire_valid;
  channel_t          retire_channel;
  logic              retire_phase_lock;
  logic              beat_sent;
  logic              sample_accepted;
  logic              sample_discarded;
  config_read_t      config_read;
  logic              drain_done_valid;
  channel_t          drain_done_channel;
  channel_clear_t    clear;
} stimulus_t;

// One pass with the reports of every unit
typedef struct packed {
  channel_t                     channel;
  logic                         drain;
  logic                         strobe;
  logic                         beat;
  gain_t                        gain;
  logic                         loop_hold;
  phase_error_t                 error;
  logic [FREQ_STATUS_WIDTH-1:0] freq;
  logic                         frame_valid;
  logic                         frame_lock;
  logic [ROTATION_WIDTH-1:0]    rotation;
  logic                         lock_acquired;
  logic                         lock_lost;
  logic                         slip;
  logic                         correction;
  logic [NOISE_WIDTH-1:0]       noise;
  llr_scale_t                   llr_scale;
  constellation_e               constellation;
  logic                         hold_filled;
  logic                         verdict_valid;
  logic                         change;
  logic                         ambiguous;
  constellation_e               class_constellation;
  logic                         lock_event_valid;
  logic                         phase_lock_lost;
  logic                         phase_lock;
  iq_coeff_t                    coeff;
  logic                         clamp;
} pass_t;

stimulus_t stim[STIM_SLOTS];
longint stim_cycle[STIM_SLOTS];
logic [NUM_CHANNELS-1:0] busy_level = '0;
longint last_pass_cycle[NUM_CHANNELS];
longint last_anchor = 0;
int passes_scheduled = 0;

initial begin
  for (int i = 0; i < STIM_SLOTS; i++) stim_cycle[i] = -1;
  for (int c = 0; c < NUM_CHANNELS; c++) last_pass_cycle[c] = -100;
end

function automatic void idle_units();
  agc_regs_status <= '0;
  timing_regs_status <= '0;
  phase_regs_status <= '0;
  frame_regs_status <= '0;
  snr_regs_status <= '0;
  output_regs_status <= '0;
  frame_regs_class_event <= '0;
  phase_regs_lock <= '0;
  derotator_regs_status <= '0;
  egress_regs_retire_valid <= 1'b0;
  egress_regs_retire_channel <= '0;
  egress_regs_retire_phase_lock <= 1'b0;
  egress_regs_beat_sent <= 1'b0;
  ingress_regs_sample_accepted <= 1'b0;
  ingress_regs_sample_discarded <= 1'b0;
  ingress_regs_config_read <= '0;
  ingress_regs_drain_done_valid <= 1'b0;
  ingress_regs_drain_done_channel <= '0;
  ingress_ctx_clear <= '0;
  ingress_regs_busy <= '0;
endfunction

function automatic void clear_schedule();
  for (int i = 0; i < STIM_SLOTS; i++) stim_cycle[i] = -1;
  for (int c = 0; c < NUM_CHANNELS; c++) last_pass_cycle[c] = -100;
  busy_level = '0;
endfunction

// Slot of a future cycle, emptied when first used
function automatic int slot_of(input longint at_cycle);
  int slot;
  slot = int'(at_cycle % STIM_SLOTS);
  if (at_cycle <= longint'(cycle) + 1 || at_cycle > longint'(cycle) + STIM_SLOTS - 1)
    $fatal(1, "tb_regs: stimulus for cycle %0d scheduled in cycle %0d", at_cycle, cycle);
  if (stim_cycle[slot] != at_cycle) begin
    stim[slot] = '0;
    stim_cycle[slot] = at_cycle;
  end
  return slot;
endfunction

// Drive the stimulus of the next cycle
always @(posedge clk) begin
  stimulus_t next;
  int slot;
  slot = int'((longint'(cycle) + 1) % STIM_SLOTS);
  next = '0;
  if (stim_cycle[slot] == longint'(cycle) + 1 && rst_sync_n) next = stim[slot];
  agc_regs_status <= next.agc;
  timing_regs_status <= next.timing;
  phase_regs_status <= next.phase;
  frame_regs_status <= next.frame;
  snr_regs_status <= next.snr;
  output_regs_status <= next.hold;
  frame_regs_class_event <= next.verdict;
  phase_regs_lock <= next.lock;
  derotator_regs_status <= next.derotator;
  egress_regs_retire_valid <= next.retire_valid;
  egress_regs_retire_channel <= next.retire_channel;
  egress_regs_retire_phase_lock <= next.retire_phase_lock;
  egress_regs_beat_sent <= next.beat_sent;
  ingress_regs_sample_accepted <= next.sample_accepted;
  ingress_regs_sample_discarded <= next.sample_discarded;
  ingress_regs_config_read <= next.config_read;
  ingress_regs_drain_done_valid <= next.drain_done_valid;
  ingress_regs_drain_done_channel <= next.drain_done_channel;
  ingress_ctx_clear <= next.clear;
  ingress_regs_busy <= busy_level;
end

// Draw a pass with random reports
function automatic pass_t random_pass(input int channel, input bit strobe);
  pass_t pass;
  logic [27:0] freq;
  pass = '0;
  pass.channel = channel_t'(channel);
  pass.strobe = strobe;
  pass.gain = gain_t'($urandom);
  pass.error = phase_error_t'($urandom);
  pass.loop_hold = 1'($urandom);
  freq = 28'($urandom);
  pass.freq = {{4{freq[27]}}, freq};
  pass.frame_valid = strobe;
  pass.frame_lock = 1'($urandom);
  pass.rotation = 3'($urandom);
  pass.lock_acquired = $urandom_range(0, 7) == 0;
  pass.lock_lost = $urandom_range(0, 7) == 0;
  pass.slip = $urandom_range(0, 5) == 0;
  pass.correction = !pass.slip && $urandom_range(0, 5) == 0;
  pass.noise = 16'(15'($urandom));
  pass.llr_scale = 16'($urandom);
  pass.constellation = constellation_e'($urandom_range(0, 3));
  pass.hold_filled = 1'($urandom);
  pass.verdict_valid = strobe && $urandom_range(0, 7) == 0;
  pass.ambiguous = pass.verdict_valid && $urandom_range(0, 2) == 0;
  pass.change = pass.verdict_valid && !pass.ambiguous && 1'($urandom);
  pass.class_constellation = constellation_e'($urandom_range(0, 3));
  pass.lock_event_valid = strobe && $urandom_range(0, 7) == 0;
  pass.phase_lock_lost = pass.lock_event_valid && 1'($urandom);
  pass.phase_lock = 1'($urandom);
  pass.beat = strobe && $urandom_range(0, 3) != 0;
  pass.coeff = iq_coeff_t'($urandom);
  pass.clamp = $urandom_range(0, 7) == 0;
  return pass;
endfunction

// Put a pass's reports on the ports at the cycles of their units after the issue
function automatic void schedule_pass(input pass_t pass, input longint anchor);
  int slot;
  int channel;
  channel = int'(pass.channel);
  if (anchor - last_pass_cycle[channel] < SPACING)
    $fatal(
        1,
        "tb_regs: passes of channel %0d at %0d and %0d",
        channel,
        last_pass_cycle[channel],
        anchor
    );
  last_pass_cycle[channel] = anchor;
  passes_scheduled++;

  // Every pass retires, with a beat or without
  slot = slot_of(anchor + RETIRE_OFFSET);
  if (stim[slot].retire_channel_valid) $fatal(1, "tb_regs: two passes issued in cycle %0d", anchor);
  stim[slot].retire_channel_valid = 1'b1;
  stim[slot].retire_valid = pass.beat;
  stim[slot].retire_channel = pass.channel;
  stim[slot].retire_phase_lock = pass.beat && pass.phase_lock;
  if (pass.beat) begin
    slot = slot_of(anchor + BEAT_OFFSET);
    stim[slot].beat_sent = 1'b1;
  end

  // A drain pass reports only from the hold buffer
  if (pass.drain) begin
    slot = slot_of(anchor + OUTPUT_OFFSET);
    stim[slot].hold = '{
        valid: 1'b1,
        channel: pass.channel,
        constellation: pass.constellation,
        hold_filled: pass.hold_filled
    };
    return;
  end

  slot = slot_of(anchor + AGC_OFFSET);
  stim[slot].agc = '{valid: 1'b1, channel: pass.channel, gain: pass.gain};
  slot = slot_of(anchor + TIMING_OFFSET);
  stim[slot].timing = '{valid: 1'b1, channel: pass.channel, strobe: pass.strobe};
  if (!pass.strobe) return;

  slot = slot_of(anchor + DEROTATOR_OFFSET);
  stim[slot].derotator = '{
      valid: 1'b1,
      channel: pass.channel,
      coeff: pass.coeff,
      clamp: pass.clamp
  };
  slot = slot_of(anchor + PHASE_OFFSET);
  stim[slot].phase = '{
      valid: 1'b1,
      channel: pass.channel,
      loop_hold: pass.loop_hold,
      error: pass.error,
      freq: pass.freq
  };
  slot = slot_of(anchor + FRAME_OFFSET);
  stim[slot].frame = '{
      valid: 1'b1,
      channel: pass.channel,
      frame_lock: pass.frame_lock,
      rotation: pass.rotation,
      lock_acquired: pass.lock_acquired,
      lock_lost: pass.lock_lost,
      slip: pass.slip,
      correction: pass.correction
  };
  if (pass.verdict_valid) begin
    slot = slot_of(anchor + CLASS_OFFSET);
    stim[slot].verdict = '{
        valid: 1'b1,
        channel: pass.channel,
        change: pass.change,
        ambiguous: pass.ambiguous,
        constellation: pass.class_constellation
    };
  end
  if (pass.lock_event_valid) begin
    slot = slot_of(anchor + LOCK_OFFSET);
    stim[slot].lock = '{
        valid: 1'b1,
        channel: pass.channel,
        acquired: !pass.phase_lock_lost,
        lost: pass.phase_lock_lost
    };
  end
  slot = slot_of(anchor + SNR_OFFSET);
  stim[slot].snr = '{
      valid: 1'b1,
      channel: pass.channel,
      noise: pass.noise,
      llr_scale: pass.llr_scale
  };
  slot = slot_of(anchor + OUTPUT_OFFSET);
  stim[slot].hold = '{
      valid: 1'b1,
      channel: pass.channel,
      constellation: pass.constellation,
      hold_filled: pass.hold_filled
  };
endfunction

// Drain pass with a random hold buffer report
function automatic pass_t drain_pass(input int channel);
  pass_t pass;
  pass = random_pass(channel, 1'b0);
  pass.drain = 1'b1;
  pass.beat = 1'($urandom);
  return pass;
endfunction

// Cycle in which a pass of this anchor has its status written
function automatic longint update_write_cycle(input longint anchor);
  return anchor + UPDATE_READ_OFFSET + UPDATE_WRITE_DELAY;
endfunction

function automatic void schedule_config_read(input longint at_cycle, input int channel,
                                             input bit copy);
  int slot;
  slot = slot_of(at_cycle);
  stim[slot].config_read = '{valid: 1'b1, channel: channel_t'(channel), copy: copy};
endfunction

function automatic void schedule_clear(input longint at_cycle, input int channel);
  int slot;
  slot = slot_of(at_cycle);
  stim[slot].clear = '{valid: 1'b1, channel: channel_t'(channel)};
endfunction

function automatic void schedule_drain_done(input longint at_cycle, input int channel);
  int slot;
  slot = slot_of(at_cycle);
  stim[slot].drain_done_valid = 1'b1;
  stim[slot].drain_done_channel = channel_t'(channel);
endfunction

function automatic void schedule_samples(input longint at_cycle, input bit accepted,
                                         input bit discarded, input bit beat);
  int slot;
  slot                        = slot_of(at_cycle);
  stim[slot].sample_accepted  = accepted;
  stim[slot].sample_discarded = discarded;
  stim[slot].beat_sent        = stim[slot].beat_sent | beat;
endfunction

task automatic wait_cycle(input longint at_cycle);
  while (longint'(cycle) < at_cycle) @(posedge clk);
endtask

// Let every scheduled pass write its status
task automatic settle();
  repeat (RETIRE_OFFSET + UPDATE_WRITE_DELAY + 8) @(posedge clk);
endtask
