// Top-level functional coverage

`include "tb_axil_coverage.svh"

localparam int COVER_WINDOW = 1024;
localparam int COVER_PILOTS = 36;
localparam int COVER_FRAME = 1476;

// Decision sets
localparam int COVER_SET_FULL = 0;
localparam int COVER_SET_HIERARCHICAL = 1;
localparam int COVER_SET_NESTED = 2;
localparam int COVER_SET_BLIND = 3;

// Reset phases and ports
localparam int COVER_PHASE_IDLE = 0;
localparam int COVER_PHASE_TRAFFIC = 1;
localparam int COVER_PHASE_SWEEP = 2;
localparam int COVER_PORT_AW = 0;
localparam int COVER_PORT_W = 1;
localparam int COVER_PORT_AR = 2;
localparam int COVER_PORT_SAMPLE = 3;

// Outcome of a coefficient update, read from IQ_COEFF one frame apart, and what kept or applied it
localparam int COVER_IQ_APPLIED = 0;
localparam int COVER_IQ_DISABLED = 1;
localparam int COVER_IQ_HOLD = 2;
localparam int COVER_IQ_LOOP_HOLD = 3;
localparam int COVER_IQ_STEP = 4;
localparam int COVER_IQ_MISSED_BLOCK = 5;
localparam int COVER_IQ_HELD_FRAME = 6;
localparam int COVER_IQ_NO_FRAME_LOCK = 7;
localparam int COVER_IQ_NO_PHASE_LOCK = 8;
localparam int COVER_IQ_CLASS_UNKNOWN = 9;
localparam int COVER_IQ_APPLIED_LOOP_HOLD = 10;

// Coefficient part at a limit of its range
localparam int COVER_IQ_REAL_LOW = 0;
localparam int COVER_IQ_REAL_HIGH = 1;
localparam int COVER_IQ_IMAG_LOW = 2;
localparam int COVER_IQ_IMAG_HIGH = 3;

// Sampled values
int cover_constellation;
int cover_detector;
int cover_decision_set;
int cover_previous;
bit cover_blind;
int cover_rate;
int cover_spacing;
int cover_stall_share;
int cover_idle_share;
int cover_slip_size;
int cover_timing_gap;
int cover_timing_position;
int cover_reset_phase;
int cover_reset_port;
int cover_iq_update;
int cover_iq_rate;
int cover_iq_clamp;
int cover_history_level;
int cover_late_step_set;

// Channel state seen at the output
int cover_last_constellation[COVER_CHANNELS];
bit cover_start_locked[COVER_CHANNELS];
bit cover_start_tracking[COVER_CHANNELS];
bit cover_payload_next[COVER_CHANNELS];
bit cover_last_phase_lock[COVER_CHANNELS];
longint cover_last_accept[COVER_CHANNELS];

// First frame polled with frame lock, last frame polled and frame lock losses, per channel
longint cover_poll_locked[COVER_CHANNELS];
longint cover_poll_last[COVER_CHANNELS];
int cover_poll_losses[COVER_CHANNELS];

// Stream windows
int cover_window_cycles = 0;
int cover_window_valid = 0;
int cover_window_stalls = 0;
int cover_window_idle = 0;
int cover_window_running = 0;

// Reset tracking
longint cover_traffic_edge = -1000;
longint cover_release_edge = -1000;
bit cover_in_reset = 0;
int cover_phase_of_reset = COVER_PHASE_IDLE;
bit cover_port_open[4];

covergroup cg_decision;
  cp_constellation: coverpoint cover_constellation {
    bins qpsk = {0}; bins psk8 = {1}; bins qam16 = {2}; bins qam64 = {3};
  }
  cp_detector: coverpoint cover_detector {
    bins e1 = {0}; bins e2 = {1}; bins e3 = {2}; bins e4 = {3}; bins e5 = {4};
  }
  cp_decision_set: coverpoint cover_decision_set {
    bins full = {COVER_SET_FULL};
    bins hierarchical = {COVER_SET_HIERARCHICAL};
    bins nested = {COVER_SET_NESTED};
    bins blind = {COVER_SET_BLIND};
  }
  x_constellation_detector_set: cross cp_constellation, cp_detector, cp_decision_set{
    ignore_bins hierarchical_other =
        binsof (cp_decision_set.hierarchical) && !binsof (cp_constellation.qam16);
    ignore_bins nested_other = binsof (cp_decision_set.nested) && !binsof (cp_constellation.qam64);
  }
endgroup

covergroup cg_transition;
  cp_from: coverpoint cover_previous {
    bins qpsk = {0}; bins psk8 = {1}; bins qam16 = {2}; bins qam64 = {3};
  }
  cp_to: coverpoint cover_constellation {
    bins qpsk = {0}; bins psk8 = {1}; bins qam16 = {2}; bins qam64 = {3};
  }
  cp_kind: coverpoint cover_blind {bins announced = {0}; bins blind = {1};}
  x_from_to_kind: cross cp_from, cp_to, cp_kind;
endgroup

covergroup cg_input;
  cp_symbol_rate: coverpoint cover_rate {
    bins from_0m5 = {[500 : 999]};
    bins from_1m = {[1000 : 1999]};
    bins from_2m = {[2000 : 4999]};
    bins from_5m = {[5000 : 9999]};
    bins from_10m = {[10000 : 24999]};
    bins from_25m = {[25000 : 49999]};
    bins at_50m = {[50000 : 50000]};
  }
  cp_spacing: coverpoint cover_spacing {
    bins under_four = {[1 : 3]};
    bins four = {4};
    bins five_to_seven = {[5 : 7]};
    bins eight_or_more = {[8 : $]};
  }
endgroup

covergroup cg_stream;
  cp_output_stall: coverpoint cover_stall_share {
    bins none = {0};
    bins under_quarter = {[1 : 249]};
    bins quarter_to_half = {[250 : 499]};
    bins half_to_most = {[500 : 749]};
    bins most = {[750 : 1000]};
  }
  cp_input_idle: coverpoint cover_idle_share {
    bins none = {0};
    bins under_tenth = {[1 : 99]};
    bins tenth_to_half = {[100 : 499]};
    bins half_to_all = {[500 : 999]};
    bins all = {1000};
  }
endgroup

covergroup cg_slip;
  cp_size: coverpoint cover_slip_size {
    bins deg45 = {45};
    bins deg90 = {90};
    bins deg135 = {135};
    bins deg180 = {180};
    bins deg225 = {225};
    bins deg270 = {270};
    bins deg315 = {315};
  }
endgroup

covergroup cg_timing_event;
  cp_gap: coverpoint cover_timing_gap {bins stuff = {1}; bins skip = {3};}
  cp_position: coverpoint cover_timing_position {
    bins first_pilot = {0}; bins pilot = {1}; bins first_payload = {2}; bins payload = {3};
  }
  x_gap_position: cross cp_gap, cp_position;
endgroup

covergroup cg_reset;
  cp_phase: coverpoint cover_reset_phase {
    bins idle = {COVER_PHASE_IDLE};
    bins traffic = {COVER_PHASE_TRAFFIC};
    bins sweep = {COVER_PHASE_SWEEP};
  }
  cp_port: coverpoint cover_reset_port {
    bins write_address = {COVER_PORT_AW};
    bins write_data = {COVER_PORT_W};
    bins read_address = {COVER_PORT_AR};
    bins sample = {COVER_PORT_SAMPLE};
  }
  x_phase_port: cross cp_phase, cp_port;
endgroup

covergroup cg_iq;
  cp_update: coverpoint cover_iq_update {
    bins applied = {COVER_IQ_APPLIED};
    bins kept_disabled = {COVER_IQ_DISABLED};
    bins kept_hold = {COVER_IQ_HOLD};
    bins kept_loop_hold = {COVER_IQ_LOOP_HOLD};
    bins kept_step = {COVER_IQ_STEP};
    bins kept_missed_block = {COVER_IQ_MISSED_BLOCK};
    bins kept_held_frame = {COVER_IQ_HELD_FRAME};
    bins kept_no_frame_lock = {COVER_IQ_NO_FRAME_LOCK};
    bins kept_no_phase_lock = {COVER_IQ_NO_PHASE_LOCK};
    bins kept_class_unknown = {COVER_IQ_CLASS_UNKNOWN};
    bins applied_loop_hold = {COVER_IQ_APPLIED_LOOP_HOLD};
  }
  cp_rate: coverpoint cover_iq_rate {
    bins rate0 = {0}; bins rate1 = {1}; bins rate2 = {2}; bins rate3 = {3};
  }
  cp_clamp: coverpoint cover_iq_clamp {
    bins real_low = {COVER_IQ_REAL_LOW};
    bins real_high = {COVER_IQ_REAL_HIGH};
    bins imag_low = {COVER_IQ_IMAG_LOW};
    bins imag_high = {COVER_IQ_IMAG_HIGH};
  }
endgroup

covergroup cg_history;
  cp_level: coverpoint cover_history_level {
    bins level0 = {0}; bins level1 = {1}; bins level2 = {2};
  }
endgroup

covergroup cg_late_step;
  cp_set: coverpoint cover_late_step_set {
    bins hierarchical = {COVER_SET_HIERARCHICAL}; bins nested = {COVER_SET_NESTED};
  }
endgroup

cg_decision cover_decision = new();
cg_transition cover_transition = new();
cg_input cover_input = new();
cg_stream cover_stream = new();
cg_slip cover_slip = new();
cg_timing_event cover_timing = new();
cg_reset cover_reset = new();
cg_iq cover_iq = new();
cg_history cover_history = new();
cg_late_step cover_late_step = new();

// Decision set and detector of a committed CFG_MODE
function automatic int cover_set_of(input logic [31:0] mode, input int constellation);
  if (mode[2:0] == 3'd0) return COVER_SET_BLIND;
  if (mode[8] && constellation == 2) return COVER_SET_HIERARCHICAL;
  if (mode[8] && constellation == 3) return COVER_SET_NESTED;
  return COVER_SET_FULL;
endfunction

function automatic int cover_detector_of(input logic [31:0] mode);
  return mode[6:4] > 3'd4 ? 2 : int'(mode[6:4]);
endfunction

// Timing history level of a committed CFG_GAIN, from its power target
function automatic int cover_history_of(input logic [31:0] gain);
  int target;
  target = int'($signed(gain[23:16]));
  return target >= 88 ? 2 : target >= 24 ? 1 : 0;
endfunction

// Follow frames and constellations on the output beats
function automatic void cover_output_beat(input int channel, input logic [8:0] user);
  bit frame_start;
  bit pilot;
  bit phase_lock;
  bit frame_lock;
  logic [31:0] mode;
  frame_start = user[0];
  pilot = user[1];
  phase_lock = user[4];
  frame_lock = user[5];
  mode = cover_active_mode[channel];
  cover_history_level = cover_history_of(cover_active_gain[channel]);
  cover_history.sample();
  if (frame_start) begin
    cover_start_locked[channel]   = frame_lock;
    cover_start_tracking[channel] = cover_last_phase_lock[channel] && phase_lock;
    cover_payload_next[channel]   = frame_lock;
    if (user[8:6] != 3'd0) begin
      cover_slip_size = int'(user[8:6]) * (mode[2:0] == 3'd0 || mode[2:0] == 3'd2 ? 45 : 90);
      cover_slip.sample();
    end
  end else if (cover_payload_next[channel] && !pilot && frame_lock) begin
    cover_payload_next[channel] = 0;
    cover_constellation = int'(user[3:2]);
    cover_detector = cover_detector_of(mode);
    cover_decision_set = cover_set_of(mode, cover_constellation);
    cover_decision.sample();
    if (cover_last_constellation[channel] >= 0 && cover_start_locked[channel]
        && cover_start_tracking[channel]) begin
      cover_previous = cover_last_constellation[channel];
      cover_blind = mode[2:0] == 3'd0;
      cover_transition.sample();
    end
    cover_last_constellation[channel] = cover_constellation;
  end
  if (!frame_lock) begin
    cover_last_constellation[channel] = -1;
    cover_payload_next[channel] = 0;
  end
  cover_last_phase_lock[channel] = phase_lock;
endfunction

// Class a skip or stuff by its distance from the frame start
function automatic void cover_timing_step(input int gap, input int offset);
  int position;
  position = offset < 0 ? offset + COVER_FRAME : offset;
  cover_timing_gap = gap;
  cover_timing_position = position <= 1 ? 0 : position < COVER_PILOTS ? 1
      : position <= COVER_PILOTS + 1 ? 2 : 3;
  cover_timing.sample();
endfunction

// Sample a coefficient read with its update since the frame before, -1 where none is known
function automatic void cover_iq_read(input int channel, input int update, input logic [31:0] word);
  logic signed [15:0] part_re;
  logic signed [15:0] part_im;
  part_re = word[15:0];
  part_im = word[31:16];
  cover_iq_update = update;
  cover_iq_rate = update == COVER_IQ_APPLIED ? int'(cover_active_mode[channel][23:22]) : -1;
  cover_iq_clamp = -1;
  if (part_re == -16'sd4096) cover_iq_clamp = COVER_IQ_REAL_LOW;
  else if (part_re == 16'sd4095) cover_iq_clamp = COVER_IQ_REAL_HIGH;
  else if (part_im == -16'sd4096) cover_iq_clamp = COVER_IQ_IMAG_LOW;
  else if (part_im == 16'sd4095) cover_iq_clamp = COVER_IQ_IMAG_HIGH;
  cover_iq.sample();
endfunction

// Sample a step that block B+2 of an announced hierarchical 16-QAM or nested 64-QAM channel
// resolved without a report, from the handoff scenario's poll of every frame. Block k is the k-th
// frame after the first one polled with frame lock, as the scenario places the handoff.
function automatic void cover_handoff_poll(input int channel, input longint frame,
                                           input logic [31:0] status, input logic [31:0] events,
                                           input logic [31:0] lock_count);
  logic [31:0] mode;
  int set;
  longint block;
  mode = cover_active_mode[channel];

  // Restart the count on a poll without frame lock, and give it up on a gap or a loss
  if (!status[1]) begin
    cover_poll_locked[channel] = -1;
  end else if (cover_poll_locked[channel] == -1) begin
    cover_poll_locked[channel] = frame;
    cover_poll_losses[channel] = int'(lock_count[31:16]);
  end else if (frame != cover_poll_last[channel] + 1
               || int'(lock_count[31:16]) != cover_poll_losses[channel]) begin
    cover_poll_locked[channel] = -2;
  end
  cover_poll_last[channel] = frame;
  if (cover_poll_locked[channel] < 0 || mode[2:0] == 3'd0) return;

  // Take a rotation in STATUS[7:5] with neither a slip nor a correction event
  set   = cover_set_of(mode, int'(mode[2:0]) - 1);
  block = frame - cover_poll_locked[channel];
  if (set != COVER_SET_FULL && block == (longint'(1) << mode[13:12]) + 2 && status[7:5] != 3'd0
      && !events[3] && !events[6]) begin
    cover_late_step_set = set;
    cover_late_step.sample();
  end
endfunction

function automatic void cover_reset_channels();
  for (int c = 0; c < COVER_CHANNELS; c++) begin
    cover_last_constellation[c] = -1;
    cover_start_locked[c] = 0;
    cover_start_tracking[c] = 0;
    cover_payload_next[c] = 0;
    cover_last_phase_lock[c] = 0;
    cover_last_accept[c] = -1;
    cover_poll_locked[c] = -1;
    cover_poll_last[c] = -1;
    cover_poll_losses[c] = 0;
  end
endfunction

initial begin
  cover_reset_channels();
end

// Sample the streams and the ports after each reset
always @(posedge clk) begin
  bit [3:0] ready;
  bit [3:0] valid;
  int channel;

  // Class each reset by what came before it
  if (!rst_n && !cover_in_reset) begin
    cover_in_reset = 1;
    cover_phase_of_reset = cover_edges - cover_release_edge <= 66 ? COVER_PHASE_SWEEP
        : cover_edges - cover_traffic_edge <= 16 ? COVER_PHASE_TRAFFIC : COVER_PHASE_IDLE;
    cover_reset_channels();
    for (int p = 0; p < 4; p++) cover_port_open[p] = 0;
  end
  if (rst_n && cover_in_reset) begin
    cover_in_reset = 0;
    cover_release_edge = cover_edges;
  end

  // Sample an access in the first cycle that each port opens
  ready = {dmd_chz_tready, dmd_host_arready, dmd_host_wready, dmd_host_awready};
  valid = {chz_dmd_tvalid, host_dmd_arvalid, host_dmd_wvalid, host_dmd_awvalid};
  if (rst_n) begin
    for (int p = 0; p < 4; p++) begin
      if (ready[p] && !cover_port_open[p]) begin
        cover_port_open[p] = 1;
        if (valid[p]) begin
          cover_reset_phase = cover_phase_of_reset;
          cover_reset_port  = p;
          cover_reset.sample();
        end
      end
    end
  end

  if (rst_n) begin
    // Input samples, their rate and same-channel spacing
    if (chz_dmd_tvalid && dmd_chz_tready) begin
      cover_traffic_edge = cover_edges;
      channel = int'(chz_dmd_tdest);
      cover_rate = int'(200000.0 / u_channelizer.schedule.period[channel]);
      cover_spacing = cover_last_accept[channel] < 0 ? 0
          : int'(cover_edges - cover_last_accept[channel]);
      cover_last_accept[channel] = cover_edges;
      cover_input.sample();
    end
    if (dmd_dec_tvalid) cover_traffic_edge = cover_edges;
    if (dmd_dec_tvalid && dec_dmd_tready) cover_output_beat(int'(dmd_dec_tdest), dmd_dec_tuser);

    // Output stall and input idle shares over windows
    cover_window_cycles++;
    if (dmd_dec_tvalid) cover_window_valid++;
    if (dmd_dec_tvalid && !dec_dmd_tready) cover_window_stalls++;
    if (u_channelizer.running) begin
      cover_window_running++;
      if (!chz_dmd_tvalid) cover_window_idle++;
    end
    if (cover_window_cycles == COVER_WINDOW) begin
      cover_stall_share = cover_window_valid == 0 ? -1
          : cover_window_stalls * 1000 / cover_window_valid;
      cover_idle_share = cover_window_running < COVER_WINDOW ? -1
          : cover_window_idle * 1000 / COVER_WINDOW;
      cover_stream.sample();
      cover_window_cycles = 0;
      cover_window_valid = 0;
      cover_window_stalls = 0;
      cover_window_idle = 0;
      cover_window_running = 0;
    end
  end
end
