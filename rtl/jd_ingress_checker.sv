// Ingress checker
module jd_ingress_checker
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned CREDIT_WIDTH = 8,
    parameter int unsigned QUEUE_COUNT_WIDTH = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic            [   IN_TDATA_WIDTH-1:0] chz_dmd_tdata,
    input channel_t                                chz_dmd_tdest,
    input logic                                    chz_dmd_tvalid,
    input logic                                    dmd_chz_tready,
    input logic                                    ingress_regs_sample_accepted,
    input logic                                    ingress_regs_sample_discarded,
    input issue_pass_t                             ingress_agc_pass,
    input logic                                    issue_valid,
    input logic                                    drain_issue,
    input logic            [     CREDIT_WIDTH-1:0] credit_count,
    input logic            [QUEUE_COUNT_WIDTH-1:0] queue_count,
    input logic            [      QUEUE_DEPTH-1:0] queue_valid,
    input logic                                    queue_write_s1,
    input logic                                    queue_issue,
    input logic            [      QUEUE_DEPTH-1:0] queue_select_onehot,
    input channel_t                                lookup_index_s1,
    input logic            [         CHANNELS-1:0] queued_channels,
    input logic            [         CHANNELS-1:0] regs_ingress_commit_pending,
    input logic            [         CHANNELS-1:0] regs_ingress_enable,
    input sample_count_t                           sample_count                 [CHANNELS],
    input logic            [     CREDIT_WIDTH-1:0] in_flight                    [CHANNELS],
    input commit_request_t                         frame_ingress_commit_request,
    input logic                                    request_take,
    input commit_record_t                          commit_record                [CHANNELS],
    input logic                                    commit_apply_s1,
    input config_read_t                            ingress_regs_config_read,
    input logic            [         CHANNELS-1:0] ingress_regs_busy,
    input logic                                    drain_active,
    input channel_t                                drain_channel,
    input logic                                    egress_ingress_retire_valid,
    input channel_t                                egress_ingress_retire_channel,
    input logic            [         CHANNELS-1:0] regs_ingress_restart_busy,
    input logic            [         CHANNELS-1:0] regs_ingress_drain_busy,
    input logic                                    restart_force,
    input channel_clear_t                          ingress_ctx_clear
);

  localparam int unsigned RECENT_DEPTH = MIN_SPACING - 1;
  localparam int unsigned CHANNEL_CODES = 1 << CHANNEL_WIDTH;

  // The issue bound counts the specification's eight queue entries at the
  // four-cycle spacing, whatever depth the unit is built with.
  localparam int unsigned SPEC_QUEUE_ENTRIES = 8;
  localparam int unsigned ISSUE_BOUND = MIN_SPACING * SPEC_QUEUE_ENTRIES;

  // Cycles from a channel's readiness to its clear: the registered ready
  // vector, the pick, at most CLEAR_WAIT_LIMIT + 1 waiting cycles and the
  // clear's register, then one span and wait for every channel picked ahead
  localparam int unsigned RESTART_FIRST_BOUND = CLEAR_WAIT_LIMIT + 4;
  localparam int unsigned RESTART_STEP = CLEAR_SPAN + CLEAR_WAIT_LIMIT + 1;
  localparam int unsigned RESTART_BOUND = RESTART_FIRST_BOUND + RESTART_STEP * (CHANNELS - 1);

  // Waiting samples per channel, more than the queue and the issue register hold
  localparam int unsigned RING_DEPTH = 16;
  localparam int unsigned RING_INDEX_WIDTH = $clog2(RING_DEPTH);
  localparam int unsigned RING_COUNT_WIDTH = RING_INDEX_WIDTH + 1;

  // The checker reads only the pass header and the first queue slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{ingress_agc_pass, queue_select_onehot};
  /* verilator lint_on UNUSEDSIGNAL */

  logic           [    RECENT_DEPTH-1:0] recent_valid;
  channel_t                              recent_channel         [ RECENT_DEPTH];
  sample_count_t                         expected_count         [     CHANNELS];
  sample_count_t                         next_count;
  sample_count_t                         apply_distance;
  logic                                  recent_hit;

  // Commit record model, with full 8-bit counts
  sample_count_t                         taken_count            [     CHANNELS];
  sample_count_t                         since_apply            [     CHANNELS];
  logic           [        CHANNELS-1:0] apply_seen;
  sample_count_t                         request_pass;
  sample_count_t                         request_age;
  logic                                  request_precedes_apply;
  channel_clear_t                        clear_s1;

  // Counted samples from the handshake to the pass
  logic                                  handshake;
  logic                                  handshake_s1;
  logic                                  handshake_s2;
  logic           [  IN_TDATA_WIDTH-1:0] data_s1;
  logic           [  IN_TDATA_WIDTH-1:0] data_s2;
  channel_t                              channel_s1;
  logic           [  IN_TDATA_WIDTH-1:0] previous_data;
  channel_t                              previous_channel;
  channel_t                              channel_s2;
  logic                                  counted;
  logic                                  queue_pass;
  logic           [  IN_TDATA_WIDTH-1:0] ring_data              [CHANNEL_CODES] [RING_DEPTH];
  int unsigned                           ring_open_cycles       [CHANNEL_CODES] [RING_DEPTH];
  logic           [RING_INDEX_WIDTH-1:0] ring_read              [CHANNEL_CODES];
  logic           [RING_INDEX_WIDTH-1:0] ring_write             [CHANNEL_CODES];
  logic           [RING_COUNT_WIDTH-1:0] ring_count             [CHANNEL_CODES];
  logic           [  IN_TDATA_WIDTH-1:0] head_data;
  logic           [RING_COUNT_WIDTH-1:0] head_count;

  // Cycles that count toward the issue bound per channel, and the oldest overdue channel
  int unsigned                           open_cycles            [CHANNEL_CODES];
  logic                                  queue_open;
  logic           [   CHANNEL_CODES-1:0] clear_held;
  logic                                  overdue;
  channel_t                              overdue_channel;
  int unsigned                           overdue_wait;

  // Commit copies between the applying sample's lookup and its issue
  logic           [        CHANNELS-1:0] copy_outstanding;
  logic           [        CHANNELS-1:0] copy_waiting_s1;
  logic                                  drain_active_s1;

  // Restart model
  logic           [        CHANNELS-1:0] ready_now;
  logic           [        CHANNELS-1:0] ready_s1;
  int unsigned                           ready_age              [     CHANNELS];
  int unsigned                           since_clear;
  logic                                  restart_starved;
  logic           [        CHANNELS-1:0] sample_since_clear;

  // Track the last three issued channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
      for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
        recent_channel[k] <= '0;
      end
    end else begin
      recent_valid <= {recent_valid[RECENT_DEPTH-2:0], ingress_agc_pass.valid};
      recent_channel[0] <= ingress_agc_pass.channel;
      for (int unsigned k = 1; k < RECENT_DEPTH; k++) begin
        recent_channel[k] <= recent_channel[k-1];
      end
    end
  end

  always_comb begin
    recent_hit = 1'b0;
    for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
      recent_hit = recent_hit || (recent_valid[k] && recent_channel[k] == ingress_agc_pass.channel);
    end
  end

  // Follow each sample from its handshake to its accept and discard flags
  assign handshake = chz_dmd_tvalid && dmd_chz_tready;
  assign counted = ingress_regs_sample_accepted && !ingress_regs_sample_discarded;
  assign queue_pass = ingress_agc_pass.valid && !ingress_agc_pass.drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handshake_s1 <= 1'b0;
      handshake_s2 <= 1'b0;
      data_s1 <= '0;
      data_s2 <= '0;
      channel_s1 <= '0;
      channel_s2 <= '0;
    end else begin
      handshake_s1 <= handshake;
      handshake_s2 <= handshake_s1;
      data_s1 <= chz_dmd_tdata;
      data_s2 <= data_s1;
      channel_s1 <= chz_dmd_tdest;
      channel_s2 <= channel_s1;
    end
  end

  // Count the cycles in which the scheduler can issue each channel from the
  // queue. A cycle without a credit or with a drain pass is left out for every
  // channel. A clear cycle is left out only for a channel with a commit copy
  // queued, because the scheduler holds back that channel alone.
  assign queue_open = credit_count != '0 && !drain_issue && !restart_force;
  assign clear_held = ingress_ctx_clear.valid ? CHANNEL_CODES'(copy_outstanding) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        open_cycles[c] <= 0;
      end
    end else if (queue_open) begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        if (!clear_held[c]) begin
          open_cycles[c] <= open_cycles[c] + 1;
        end
      end
    end
  end

  // Queue every counted sample on its channel, then take it off at its pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        ring_read[c]  <= '0;
        ring_write[c] <= '0;
        ring_count[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
        ring_count[c] <= ring_count[c]
            + RING_COUNT_WIDTH'(counted && channel_s2 == channel_t'(c))
            - RING_COUNT_WIDTH'(queue_pass && ingress_agc_pass.channel == channel_t'(c)
            && ring_count[c] != '0);
      end
      if (counted) begin
        ring_write[channel_s2] <= ring_write[channel_s2] + 1'b1;
      end
      if (queue_pass && ring_count[ingress_agc_pass.channel] != '0) begin
        ring_read[ingress_agc_pass.channel] <= ring_read[ingress_agc_pass.channel] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (counted) begin
      ring_data[channel_s2][ring_write[channel_s2]] <= data_s2;
      ring_open_cycles[channel_s2][ring_write[channel_s2]] <= open_cycles[channel_s2];
    end
  end

  assign head_data  = ring_data[ingress_agc_pass.channel][ring_read[ingress_agc_pass.channel]];
  assign head_count = ring_count[ingress_agc_pass.channel];

  // Find a channel whose oldest sample has waited past the bound
  always_comb begin
    overdue = 1'b0;
    overdue_channel = '0;
    overdue_wait = 0;
    for (int unsigned c = 0; c < CHANNEL_CODES; c++) begin
      if (ring_count[c] != '0 && !(queue_pass && ingress_agc_pass.channel == channel_t'(c))
          && open_cycles[c] - ring_open_cycles[c][ring_read[c]] >= ISSUE_BOUND) begin
        overdue = 1'b1;
        overdue_channel = channel_t'(c);
        overdue_wait = open_cycles[c] - ring_open_cycles[c][ring_read[c]];
      end
    end
  end

  // Count the samples each channel should issue next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        expected_count[c] <= '0;
      end
    end else begin
      if (ingress_agc_pass.valid && !ingress_agc_pass.drain) begin
        expected_count[ingress_agc_pass.channel] <= ingress_agc_pass.sample_count + 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        expected_count[ingress_ctx_clear.channel] <= '0;
      end
    end
  end

  // Find how far ahead a commit request lands
  assign next_count = sample_count[frame_ingress_commit_request.channel]
      + sample_count_t'(queue_write_s1 && lookup_index_s1 == frame_ingress_commit_request.channel);
  assign apply_distance = frame_ingress_commit_request.apply_count - next_count;

  // Record the taken requests and the samples since each channel's apply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_seen <= '0;
      clear_s1   <= '0;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        taken_count[c] <= '0;
        since_apply[c] <= '0;
      end
    end else begin
      clear_s1 <= ingress_ctx_clear;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (request_take && frame_ingress_commit_request.channel == channel_t'(c)) begin
          taken_count[c] <= frame_ingress_commit_request.apply_count;
        end
        if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          apply_seen[c] <= 1'b0;
        end else if (commit_apply_s1 && lookup_index_s1 == channel_t'(c)) begin
          apply_seen[c]  <= 1'b1;
          since_apply[c] <= '0;
        end else if (queue_write_s1 && lookup_index_s1 == channel_t'(c)
                     && since_apply[c] != '1) begin
          since_apply[c] <= since_apply[c] + 1'b1;
        end
      end
    end
  end

  // Follow each applying sample from its lookup to the issue that copies it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_outstanding <= '0;
      copy_waiting_s1  <= '0;
      drain_active_s1  <= 1'b0;
    end else begin
      copy_waiting_s1 <= regs_ingress_commit_pending & ~regs_ingress_enable;
      drain_active_s1 <= drain_active;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (commit_apply_s1 && lookup_index_s1 == channel_t'(c)) begin
          copy_outstanding[c] <= 1'b1;
        end else if (ingress_regs_config_read.valid && ingress_regs_config_read.copy
                     && ingress_regs_config_read.channel == channel_t'(c)) begin
          copy_outstanding[c] <= 1'b0;
        end
      end
    end
  end

  // Judge a request against the last apply by the samples queued since
  assign request_pass = frame_ingress_commit_request.apply_count
      - sample_count_t'(COMMIT_LEAD_SAMPLES);
  assign request_age = sample_count[frame_ingress_commit_request.channel] - request_pass;
  assign request_precedes_apply = apply_seen[frame_ingress_commit_request.channel]
      && !request_age[SAMPLE_COUNT_WIDTH-1]
      && 32'(request_age) > 32'(since_apply[frame_ingress_commit_request.channel]) + 1;

  // Spacing and order
  issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_agc_pass.valid |-> !recent_hit)
  else $error("channel %0d issued within %0d cycles", ingress_agc_pass.channel, MIN_SPACING);

  issue_in_order_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid && !ingress_agc_pass.drain
      |-> ingress_agc_pass.sample_count == expected_count[ingress_agc_pass.channel])
  else
    $error(
        "channel %0d issued sample %0d, expected %0d",
        ingress_agc_pass.channel,
        ingress_agc_pass.sample_count,
        expected_count[ingress_agc_pass.channel]
    );

  // Every counted sample issued once, in order, and no pass without one
  accept_follows_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_sample_accepted == handshake_s2
      && (!ingress_regs_sample_discarded || ingress_regs_sample_accepted))
  else
    $error(
        "accept flag %0b two cycles after handshake %0b", ingress_regs_sample_accepted, handshake_s2
    );

  pass_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid |-> int'(ingress_agc_pass.channel) < CHANNELS)
  else $error("pass of channel %0d", ingress_agc_pass.channel);

  pass_has_sample :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pass |-> head_count != '0)
  else $error("channel %0d issued a pass with no counted sample waiting", ingress_agc_pass.channel);

  pass_sample_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pass && head_count != '0 |-> ingress_agc_pass.sample == head_data)
  else
    $error(
        "channel %0d issued sample %h, oldest counted sample %h",
        ingress_agc_pass.channel,
        ingress_agc_pass.sample,
        head_data
    );

  drain_after_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid && ingress_agc_pass.drain |-> head_count == '0)
  else
    $error(
        "channel %0d drain pass ahead of %0d counted samples", ingress_agc_pass.channel, head_count
    );

  clear_after_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> ring_count[ingress_ctx_clear.channel] == '0)
  else
    $error(
        "channel %0d cleared with %0d counted samples not issued",
        ingress_ctx_clear.channel,
        ring_count[ingress_ctx_clear.channel]
    );

  sample_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted |-> 32'(ring_count[channel_s2]) < RING_DEPTH)
  else $error("channel %0d holds %0d counted samples not issued", channel_s2, RING_DEPTH);

  // Progress within the bound
  issue_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else
    $error(
        "channel %0d oldest sample waited %0d open cycles, bound %0d",
        overdue_channel,
        overdue_wait,
        ISSUE_BOUND
    );

  // Credits
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count <= CREDIT_WIDTH'(EGRESS_DEPTH));

  issue_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> credit_count != '0);

  // Queue
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_count) <= QUEUE_DEPTH
      && queue_valid == QUEUE_DEPTH'((64'(1) << queue_count) - 1));

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write_s1 |-> 32'(queue_count) < QUEUE_DEPTH || queue_issue);

  // Input handshake held by the source, also across the end of a reset
  always_ff @(posedge clk) begin
    previous_data <= chz_dmd_tdata;
    previous_channel <= chz_dmd_tdest;
  end

  input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_dmd_tvalid && !dmd_chz_tready
      |=> chz_dmd_tvalid && chz_dmd_tdata === previous_data && chz_dmd_tdest === previous_channel);

  // Passes in flight and the clear
  retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_ingress_retire_valid |-> in_flight[egress_ingress_retire_channel] != '0);

  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> in_flight[ingress_ctx_clear.channel] == '0
      && !queued_channels[ingress_ctx_clear.channel]);

  // A commit request must reach the ingress before its sample
  commit_request_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ingress_commit_request.valid
      && regs_ingress_commit_pending[frame_ingress_commit_request.channel]
      |-> !apply_distance[SAMPLE_COUNT_WIDTH-1])
  else
    $error(
        "commit request for channel %0d arrives after its sample",
        frame_ingress_commit_request.channel
    );

  // Commit record
  commit_apply_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply_s1
      |-> commit_record[lookup_index_s1].state == COMMIT_SCHEDULED
      && sample_count[lookup_index_s1] == taken_count[lookup_index_s1])
  else
    $error(
        "channel %0d applied a commit at sample %0d, scheduled for %0d",
        lookup_index_s1,
        sample_count[lookup_index_s1],
        taken_count[lookup_index_s1]
    );

  // Commit copies at issue
  copy_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply_s1 |-> !copy_outstanding[lookup_index_s1])
  else $error("channel %0d applied a second commit before the first was copied", lookup_index_s1);

  copy_issue_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_config_read.valid && ingress_regs_config_read.copy
      |-> copy_outstanding[ingress_regs_config_read.channel]
      && regs_ingress_commit_pending[ingress_regs_config_read.channel]);

  copy_not_in_clear_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_config_read.valid && ingress_regs_config_read.copy |-> !ingress_ctx_clear.valid)
  else $error("channel %0d copied its commit in a clear cycle", ingress_regs_config_read.channel);

  drain_start_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_active && !drain_active_s1 |-> !copy_waiting_s1[drain_channel])
  else $error("channel %0d started a drain with a commit copy pending", drain_channel);

  busy_while_copy_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_outstanding & ~ingress_regs_busy) == '0);

  read_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_config_read.valid == issue_valid);

  commit_stale_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ingress_commit_request.valid && request_precedes_apply |-> !request_take)
  else
    $error(
        "channel %0d took a request from sample %0d, before its last apply",
        frame_ingress_commit_request.channel,
        request_pass
    );

  commit_record_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_s1.valid |-> commit_record[clear_s1.channel].state == COMMIT_FRESH)
  else $error("channel %0d record not fresh after its clear", clear_s1.channel);

  request_after_first_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ingress_commit_request.valid && 32'(frame_ingress_commit_request.channel) < CHANNELS
      |-> commit_record[frame_ingress_commit_request.channel].state != COMMIT_FRESH)
  else $error("channel %0d commit request before its first sample",
              frame_ingress_commit_request.channel);

  // Restarts
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      ready_now[c] = regs_ingress_restart_busy[c] && !regs_ingress_drain_busy[c]
          && in_flight[c] == '0 && !queued_channels[c]
          && !(drain_active && drain_channel == channel_t'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear <= CLEAR_SPAN + 1;
      sample_since_clear <= '0;
      ready_s1 <= '0;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        ready_age[c] <= 0;
      end
    end else begin
      since_clear <= ingress_ctx_clear.valid ? 1 : since_clear + 1;
      ready_s1 <= ready_now;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        ready_age[c] <= (ready_now[c] && !(ingress_ctx_clear.valid
            && ingress_ctx_clear.channel == channel_t'(c))) ? ready_age[c] + 1 : 0;
        if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          sample_since_clear[c] <= 1'b0;
        end else if (ingress_agc_pass.valid && !ingress_agc_pass.drain
                     && ingress_agc_pass.channel == channel_t'(c)) begin
          sample_since_clear[c] <= 1'b1;
        end
      end
    end
  end

  clear_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> !ingress_agc_pass.valid)
  else $error("clear of channel %0d with a pass issued", ingress_ctx_clear.channel);

  clear_of_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> ready_s1[ingress_ctx_clear.channel])
  else $error("clear of channel %0d, which was not ready", ingress_ctx_clear.channel);

  clear_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> since_clear > CLEAR_SPAN)
  else
    $error("clear of channel %0d %0d cycles after the last", $sampled(ingress_ctx_clear.channel),
           $sampled(since_clear));

  restart_force_free :
  assert property (@(posedge clk) disable iff (!rst_n) restart_force |-> !issue_valid);

  restart_cleared_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid |-> ready_age[ingress_ctx_clear.channel] <= RESTART_BOUND)
  else $error("channel %0d cleared after %0d ready cycles", ingress_ctx_clear.channel,
              ready_age[ingress_ctx_clear.channel]);

  always_comb begin
    restart_starved = 1'b0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      restart_starved = restart_starved || ready_age[c] > RESTART_BOUND;
    end
  end

  restart_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_starved)
  else $error("a ready channel waits over %0d cycles for its clear", RESTART_BOUND);

  pass_fresh_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid && !ingress_agc_pass.drain
      |-> ingress_agc_pass.fresh == !sample_since_clear[ingress_agc_pass.channel])
  else $error("channel %0d sample pass with fresh %0d", ingress_agc_pass.channel,
              ingress_agc_pass.fresh);

  drain_not_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid && ingress_agc_pass.drain |-> !ingress_agc_pass.fresh);

  commit_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_record[lookup_index_s1].state
      inside {COMMIT_IDLE, COMMIT_SCHEDULED, COMMIT_WINDOW, COMMIT_FRESH});

  request_not_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_take && commit_apply_s1 |-> frame_ingress_commit_request.channel != lookup_index_s1)
  else $error("channel %0d took a request in the cycle of its apply", lookup_index_s1);

  // Busy channels
  busy_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_active |-> ingress_regs_busy[drain_channel]);

  busy_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (queued_channels & ~ingress_regs_busy) == '0);

  commit_window_entered :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_ingress_commit_request.valid && request_precedes_apply);

  // Traffic seen
  queue_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) queue_issue && !queue_select_onehot[0]);

  drain_issued :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingress_agc_pass.valid && ingress_agc_pass.drain);

  channel_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_ctx_clear.valid);

  restart_forced :
  cover property (@(posedge clk) disable iff (!rst_n) restart_force && ready_now != '0);

  clear_at_span :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingress_ctx_clear.valid && since_clear == CLEAR_SPAN + 1);

  copy_issued :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_config_read.valid && ingress_regs_config_read.copy);

endmodule

bind jd_ingress jd_ingress_checker #(
    .CHANNELS         (CHANNELS),
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .CREDIT_WIDTH     (CREDIT_WIDTH),
    .QUEUE_COUNT_WIDTH(QUEUE_COUNT_WIDTH)
) u_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .chz_dmd_tdata                (chz_dmd_tdata),
    .chz_dmd_tdest                (chz_dmd_tdest),
    .chz_dmd_tvalid               (chz_dmd_tvalid),
    .dmd_chz_tready               (dmd_chz_tready),
    .ingress_regs_sample_accepted (ingress_regs_sample_accepted),
    .ingress_regs_sample_discarded(ingress_regs_sample_discarded),
    .ingress_agc_pass             (ingress_agc_pass),
    .issue_valid                  (issue_valid),
    .drain_issue                  (drain_issue),
    .credit_count                 (credit_count),
    .queue_count                  (queue_count),
    .queue_valid                  (queue_valid),
    .queue_write_s1               (queue_write_s1),
    .queue_issue                  (queue_issue),
    .queue_select_onehot          (queue_select_onehot),
    .lookup_index_s1              (lookup_index_s1),
    .queued_channels              (queued_channels),
    .regs_ingress_commit_pending  (regs_ingress_commit_pending),
    .regs_ingress_enable          (regs_ingress_enable),
    .sample_count                 (sample_count),
    .in_flight                    (in_flight),
    .frame_ingress_commit_request (frame_ingress_commit_request),
    .request_take                 (request_take),
    .commit_record                (commit_record),
    .commit_apply_s1              (commit_apply_s1),
    .ingress_regs_config_read     (ingress_regs_config_read),
    .ingress_regs_busy            (ingress_regs_busy),
    .drain_active                 (drain_active),
    .drain_channel                (drain_channel),
    .egress_ingress_retire_valid  (egress_ingress_retire_valid),
    .egress_ingress_retire_channel(egress_ingress_retire_channel),
    .regs_ingress_restart_busy    (regs_ingress_restart_busy),
    .regs_ingress_drain_busy      (regs_ingress_drain_busy),
    .restart_force                (restart_force),
    .ingress_ctx_clear            (ingress_ctx_clear)
);
