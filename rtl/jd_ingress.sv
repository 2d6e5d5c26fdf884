// Ingress queue and scheduler
module jd_ingress
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Sample stream
    input  logic     [IN_TDATA_WIDTH-1:0] chz_dmd_tdata,
    input  channel_t                      chz_dmd_tdest,
    input  logic                          chz_dmd_tvalid,
    output logic                          dmd_chz_tready,
    input  logic                          ctx_ingress_ready,

    // Channel controls from the registers
    input  logic         [CHANNELS-1:0] regs_ingress_enable,
    input  logic         [CHANNELS-1:0] regs_ingress_loop_hold,
    input  logic         [CHANNELS-1:0] regs_ingress_commit_pending,
    input  logic         [CHANNELS-1:0] regs_ingress_restart_busy,
    input  logic         [CHANNELS-1:0] regs_ingress_drain_busy,
    output config_read_t                ingress_regs_config_read,
    input  chan_config_t                regs_ingress_config,
    output logic         [CHANNELS-1:0] ingress_regs_busy,
    output logic                        ingress_regs_drain_done_valid,
    output channel_t                    ingress_regs_drain_done_channel,
    output logic                        ingress_regs_sample_accepted,
    output logic                        ingress_regs_sample_discarded,

    // Commit timing from frame sync
    input commit_request_t frame_ingress_commit_request,

    // Retirements and credits from the egress
    input logic           egress_ingress_retire_valid,
    input channel_t       egress_ingress_retire_channel,
    input logic     [1:0] egress_ingress_credit_return,

    // Issued passes and the channel clear
    output issue_pass_t    ingress_agc_pass,
    output channel_clear_t ingress_ctx_clear
);

  localparam int unsigned CREDIT_WIDTH = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned RECENT_DEPTH = MIN_SPACING - 1;
  localparam int unsigned DRAIN_COUNT_WIDTH = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned RESTART_COUNT_WIDTH = $clog2(CLEAR_SPAN);

  // Every wipe must land before the next clear
  if (CONTEXT_WRITE_LATEST + 1 >= CLEAR_SPAN || CLEAR_WAIT_LIMIT >= CLEAR_SPAN) begin : g_span_check
    $error("jd_ingress needs CONTEXT_WRITE_LATEST + 1 and CLEAR_WAIT_LIMIT below CLEAR_SPAN");
  end

  typedef logic [CREDIT_WIDTH-1:0] credit_count_t;
  typedef logic [QUEUE_COUNT_WIDTH-1:0] queue_count_t;
  typedef logic [QUEUE_INDEX_WIDTH-1:0] queue_index_t;
  typedef logic [DRAIN_COUNT_WIDTH-1:0] drain_count_t;
  typedef logic [RESTART_COUNT_WIDTH-1:0] restart_count_t;

  typedef enum logic [1:0] {
    RESTART_IDLE,
    RESTART_WAIT,
    RESTART_SPAN
  } restart_state_e;

  typedef struct packed {
    channel_t        channel;
    sample_count_t   sample_count;
    logic            loop_hold;
    logic            commit_pending;
    logic            copy;
    logic            fresh;
    sample_t sample;
  } queue_entry_t;

  // Find the lowest channel set in a vector
  function automatic channel_t lowest_channel(input logic [CHANNELS-1:0] candidates);
    logic [CHANNELS-1:0] lowest_onehot;
    channel_t channel;
    lowest_onehot = candidates & (~candidates + CHANNELS'(1));
    channel = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (lowest_onehot[c]) begin
        channel = channel | channel_t'(c);
      end
    end
    return channel;
  endfunction

  // Lookup stage
  logic                              sample_valid_s1;
  sample_t                           sample_data_s1;
  channel_t                          sample_channel_s1;
  logic                              handshake_s0;
  logic                              in_range_s1;
  channel_t                          lookup_index_s1;
  logic                              discard_s1;
  logic                              queue_write_s1;
  sample_count_t                     sample_count_s1;
  logic                              commit_due_s1;
  logic                              commit_apply_s1;
  logic                              commit_window_end_s1;
  queue_entry_t                      entry_s1;
  commit_record_t                    lookup_record_s1;
  commit_count_t                     apply_distance_s1;

  // Commit requests from frame sync
  channel_t                          request_index;
  commit_record_t                    request_record;
  commit_count_t                     request_distance;
  logic                              request_stale;
  logic                              request_take;

  // Per-channel ingress state
  sample_count_t                     sample_count           [    CHANNELS];
  commit_record_t                    commit_record          [    CHANNELS];
  credit_count_t                     in_flight              [    CHANNELS];

  // Queue
  queue_entry_t                      queue_entry            [ QUEUE_DEPTH];
  logic           [ QUEUE_DEPTH-1:0] queue_valid;
  queue_count_t                      queue_count;
  logic           [ QUEUE_DEPTH-1:0] queue_eligible;
  logic           [ QUEUE_DEPTH-1:0] queue_select_onehot;
  logic           [ QUEUE_DEPTH-1:0] queue_shift;
  queue_index_t                      queue_select_index;
  logic                              queue_issue;
  queue_index_t                      queue_write_position;
  logic           [    CHANNELS-1:0] queued_channels;
  logic           [    CHANNELS-1:0] copy_channels;

  // Spacing and credits
  logic           [RECENT_DEPTH-1:0] recent_valid;
  channel_t                          recent_channel         [RECENT_DEPTH];
  credit_count_t                     credit_count;
  logic                              credit_available;

  // Drain engine
  logic                              drain_active;
  channel_t                          drain_channel;
  drain_count_t                      drain_remaining;
  logic                              drain_loop_hold;
  logic           [    CHANNELS-1:0] copy_waiting;
  logic           [    CHANNELS-1:0] drain_candidates;
  logic                              drain_issue;
  logic                              drain_last;

  // Restart engine
  logic           [    CHANNELS-1:0] restart_ready;
  logic           [    CHANNELS-1:0] restart_ready_q;
  logic           [    CHANNELS-1:0] restart_ahead;
  restart_state_e                    restart_state;
  channel_t                          restart_channel;
  channel_t                          restart_next;
  restart_count_t                    restart_count;
  logic                              restart_pick;
  logic                              restart_force;
  logic                              restart_channel_ready;
  logic                              restart_go;

  // Issue
  logic                              issue_valid;
  channel_t                          issue_channel;
  logic                              issue_copy;
  queue_entry_t                      drain_entry;
  logic                              ingress_agc_pass_valid;
  logic                              issue_drain;
  // The copy flag ends at the read port
  /* verilator lint_off UNUSEDSIGNAL */
  queue_entry_t                      issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check a channel against the last three issues
  function automatic logic recently_issued(input channel_t channel,
                                           input logic [RECENT_DEPTH-1:0] valid,
                                           input channel_t history[RECENT_DEPTH]);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
      hit = hit | (valid[k] && history[k] == channel);
    end
    return hit;
  endfunction

  // Capture the accepted sample
  assign handshake_s0 = chz_dmd_tvalid && dmd_chz_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
    end else begin
      sample_valid_s1 <= handshake_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (handshake_s0) begin
      sample_data_s1    <= chz_dmd_tdata;
      sample_channel_s1 <= chz_dmd_tdest;
    end
  end

  // Look up the channel
  assign in_range_s1 = 32'(sample_channel_s1) < CHANNELS;
  assign lookup_index_s1 = in_range_s1 ? sample_channel_s1 : '0;

  assign discard_s1 = sample_valid_s1 && (!in_range_s1
      || !regs_ingress_enable[lookup_index_s1]
      || regs_ingress_restart_busy[lookup_index_s1]
      || regs_ingress_drain_busy[lookup_index_s1]);
  assign queue_write_s1 = sample_valid_s1 && !discard_s1;

  // Decide whether this sample applies the commit
  assign sample_count_s1 = sample_count[lookup_index_s1];
  assign lookup_record_s1 = commit_record[lookup_index_s1];
  assign apply_distance_s1 = commit_count_t'(sample_count_s1) - lookup_record_s1.count;
  assign commit_due_s1 = lookup_record_s1.state == COMMIT_SCHEDULED
      && !apply_distance_s1[COMMIT_COUNT_WIDTH-1];
  assign commit_apply_s1 = queue_write_s1 && regs_ingress_commit_pending[lookup_index_s1]
      && commit_due_s1 && !copy_channels[lookup_index_s1];

  // Close the stale-request window with the 32nd sample after the apply
  assign commit_window_end_s1 = queue_write_s1 && lookup_record_s1.state == COMMIT_WINDOW
      && apply_distance_s1[COMMIT_COUNT_WIDTH-1];

  always_comb begin
    entry_s1.channel = sample_channel_s1;
    entry_s1.sample_count = sample_count_s1;
    entry_s1.loop_hold = regs_ingress_loop_hold[lookup_index_s1];
    entry_s1.commit_pending = regs_ingress_commit_pending[lookup_index_s1] && !commit_apply_s1
        && !copy_channels[lookup_index_s1];
    entry_s1.copy = commit_apply_s1;
    entry_s1.fresh = lookup_record_s1.state == COMMIT_FRESH;
    entry_s1.sample = sample_data_s1;
  end

  // Report acceptance and discards
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_regs_sample_accepted  <= 1'b0;
      ingress_regs_sample_discarded <= 1'b0;
    end else begin
      ingress_regs_sample_accepted  <= sample_valid_s1;
      ingress_regs_sample_discarded <= discard_s1;
    end
  end

  // Count samples per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        sample_count[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          sample_count[c] <= '0;
        end else if (queue_write_s1 && lookup_index_s1 == channel_t'(c)) begin
          sample_count[c] <= sample_count_s1 + 1'b1;
        end
      end
    end
  end

  // Take the first commit request of each commit. A request from a pass
  // queued before the last apply can arrive after it, so inside the window
  // the ingress drops requests whose pass count lies before the apply.
  assign request_index = (32'(frame_ingress_commit_request.channel) < CHANNELS)
      ? frame_ingress_commit_request.channel : '0;
  assign request_record = commit_record[request_index];
  assign request_distance = commit_count_t'(frame_ingress_commit_request.apply_count
      - sample_count_t'(COMMIT_LEAD_SAMPLES)) - request_record.count;
  assign request_stale = request_record.state == COMMIT_WINDOW
      && request_distance[COMMIT_COUNT_WIDTH-1];
  assign request_take = frame_ingress_commit_request.valid
      && 32'(frame_ingress_commit_request.channel) < CHANNELS
      && regs_ingress_commit_pending[request_index]
      && request_record.state != COMMIT_SCHEDULED && request_record.state != COMMIT_FRESH
      && !request_stale
      && !(commit_apply_s1 && lookup_index_s1 == request_index);

  // Update the commit record per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        commit_record[c] <= '{state: COMMIT_FRESH, count: '0};
      end
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          commit_record[c].state <= COMMIT_FRESH;
        end else if (queue_write_s1 && lookup_index_s1 == channel_t'(c)
                     && commit_record[c].state == COMMIT_FRESH) begin
          commit_record[c].state <= COMMIT_IDLE;
        end else if (commit_apply_s1 && lookup_index_s1 == channel_t'(c)) begin
          commit_record[c].state <= COMMIT_WINDOW;
          commit_record[c].count <= commit_count_t'(sample_count_s1);
        end else if (commit_record[c].state == COMMIT_SCHEDULED
                     && !regs_ingress_commit_pending[c]) begin
          commit_record[c].state <= COMMIT_IDLE;
        end else if (request_take && request_index == channel_t'(c)) begin
          commit_record[c].state <= COMMIT_SCHEDULED;
          commit_record[c].count <= commit_count_t'(frame_ingress_commit_request.apply_count);
        end else if (commit_window_end_s1 && lookup_index_s1 == channel_t'(c)) begin
          commit_record[c].state <= COMMIT_IDLE;
        end
      end
    end
  end

  // Mark the channels held in the queue and those with a copy queued
  always_comb begin
    queued_channels = '0;
    copy_channels   = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_valid[i] && 32'(queue_entry[i].channel) < CHANNELS) begin
        queued_channels[queue_entry[i].channel] = 1'b1;
        if (queue_entry[i].copy) begin
          copy_channels[queue_entry[i].channel] = 1'b1;
        end
      end
    end
  end

  // Report the channels busy in the ingress to the copy engine
  always_comb begin
    ingress_regs_busy = queued_channels;
    if (drain_active) begin
      ingress_regs_busy[drain_channel] = 1'b1;
    end
  end

  // Find the oldest eligible queue entry. A clear's commit copy takes the
  // shadow read in the clear cycle, so a channel with a copy queued waits for
  // one cycle. Its older and younger entries wait with it to keep their order.
  assign credit_available = credit_count != '0;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_eligible[i] = queue_valid[i] && credit_available &&
          !recently_issued(queue_entry[i].channel, recent_valid, recent_channel) &&
          !(ingress_ctx_clear.valid && 32'(queue_entry[i].channel) < CHANNELS &&
            copy_channels[queue_entry[i].channel]);
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    queue_select_onehot = '0;
    queue_select_index = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_eligible[i] && !found) begin
        found = 1'b1;
        queue_select_onehot[i] = 1'b1;
        queue_select_index = queue_index_t'(i);
      end
    end
  end

  // Give a ready drain pass priority over the queue
  assign drain_issue = drain_active && credit_available && !restart_force
      && !queued_channels[drain_channel]
      && !recently_issued(
      drain_channel, recent_valid, recent_channel
  );
  assign drain_last = drain_issue && drain_remaining == drain_count_t'(1);
  assign queue_issue = !drain_issue && !restart_force && |queue_select_onehot;
  assign issue_valid = drain_issue || queue_issue;
  assign issue_channel = drain_issue ? drain_channel : queue_entry[queue_select_index].channel;
  assign issue_copy = queue_issue && queue_entry[queue_select_index].copy;

  // Read the pass's configuration, the shadow for a commit copy
  assign ingress_regs_config_read = '{
          valid: issue_valid,
          channel: issue_channel,
          copy: issue_copy
      };

  // Collapse the queue behind the issued entry and append the new sample
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_shift[i] = queue_issue && 32'(queue_select_index) <= i;
    end
  end

  assign queue_write_position = queue_index_t'(queue_count - queue_count_t'(queue_issue));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_count <= '0;
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_write_s1 && queue_write_position == queue_index_t'(i)) begin
          queue_valid[i] <= 1'b1;
        end else if (queue_shift[i]) begin
          queue_valid[i] <= (i + 1 < QUEUE_DEPTH) ? queue_valid[(i+1)%QUEUE_DEPTH] : 1'b0;
        end
      end
      queue_count <= queue_count + queue_count_t'(queue_write_s1) - queue_count_t'(queue_issue);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_write_s1 && queue_write_position == queue_index_t'(i)) begin
        queue_entry[i] <= entry_s1;
      end else if (queue_shift[i] && i + 1 < QUEUE_DEPTH) begin
        queue_entry[i] <= queue_entry[(i+1)%QUEUE_DEPTH];
      end
    end
  end

  // Hold TREADY low unless the queue can take every sample accepted so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmd_chz_tready <= 1'b0;
    end else begin
      dmd_chz_tready <= ctx_ingress_ready
          && 32'(queue_count) + 32'(queue_write_s1) - 32'(queue_issue) + 32'(handshake_s0)
          < QUEUE_DEPTH;
    end
  end

  // Track the last three issued channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
      for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
        recent_channel[k] <= '0;
      end
    end else begin
      recent_valid <= {recent_valid[RECENT_DEPTH-2:0], issue_valid};
      recent_channel[0] <= issue_channel;
      for (int unsigned k = 1; k < RECENT_DEPTH; k++) begin
        recent_channel[k] <= recent_channel[k-1];
      end
    end
  end

  // Take a credit at issue and add the returned ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= credit_count_t'(EGRESS_DEPTH);
    end else begin
      credit_count <= credit_count - credit_count_t'(issue_valid)
          + credit_count_t'(egress_ingress_credit_return);
    end
  end

  // Count passes in flight per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        in_flight[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if ((issue_valid && issue_channel == channel_t'(c))
            != (egress_ingress_retire_valid && egress_ingress_retire_channel == channel_t'(c))) begin
          if (issue_valid && issue_channel == channel_t'(c)) begin
            in_flight[c] <= in_flight[c] + 1'b1;
          end else begin
            in_flight[c] <= in_flight[c] - 1'b1;
          end
        end
      end
    end
  end

  // Pick the next channel to drain. A disabled channel with COMMIT set waits
  // for the register block's copy, so that all its drain passes read one word.
  assign copy_waiting = regs_ingress_commit_pending & ~regs_ingress_enable;

  always_comb begin
    drain_candidates = regs_ingress_drain_busy & ~copy_waiting;
    if (ingress_regs_drain_done_valid) begin
      drain_candidates[ingress_regs_drain_done_channel] = 1'b0;
    end
    // Take a channel being cleared only after its clear, whose commit copy
    // writes the active row in the cycle that would select the first drain pass
    if (ingress_ctx_clear.valid) begin
      drain_candidates[ingress_ctx_clear.channel] = 1'b0;
    end
  end

  // Issue K drain passes for one channel at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_channel <= '0;
      drain_remaining <= '0;
      ingress_regs_drain_done_valid <= 1'b0;
      ingress_regs_drain_done_channel <= '0;
    end else begin
      ingress_regs_drain_done_valid <= drain_last;
      if (drain_last) begin
        ingress_regs_drain_done_channel <= drain_channel;
      end
      if (drain_active) begin
        if (drain_last) begin
          drain_active <= 1'b0;
        end else if (drain_issue) begin
          drain_remaining <= drain_remaining - 1'b1;
        end
      end else if (|drain_candidates) begin
        drain_active <= 1'b1;
        drain_channel <= lowest_channel(drain_candidates);
        drain_remaining <= drain_count_t'(HOLD_DEPTH);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!drain_active && |drain_candidates) begin
      drain_loop_hold <= regs_ingress_loop_hold[lowest_channel(drain_candidates)];
    end
  end

  always_comb begin
    drain_entry.channel = drain_channel;
    drain_entry.sample_count = sample_count[drain_channel];
    drain_entry.loop_hold = drain_loop_hold;
    drain_entry.commit_pending = 1'b0;
    drain_entry.copy = 1'b0;
    drain_entry.fresh = 1'b0;
    drain_entry.sample = '0;
  end

  // Find channels whose restart can complete
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      restart_ready[c] = regs_ingress_restart_busy[c] && !regs_ingress_drain_busy[c]
          && in_flight[c] == '0 && !queued_channels[c]
          && !(drain_active && drain_channel == channel_t'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_ready_q <= '0;
    end else begin
      restart_ready_q <= restart_ready;
    end
  end

  // Pick round robin from the channel after the last clear
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      restart_ahead[c] = restart_ready_q[c] && channel_t'(c) >= restart_next;
    end
  end

  assign restart_pick = |restart_ready_q && (restart_state == RESTART_IDLE
      || (restart_state == RESTART_SPAN && restart_count == restart_count_t'(CLEAR_SPAN - 1)));

  // Check the picked channel again in the cycle of its clear. The clear goes
  // out after a selection cycle without a pass, forced after the wait limit.
  assign restart_channel_ready = restart_ready[restart_channel];
  assign restart_force = restart_state == RESTART_WAIT
      && restart_count == restart_count_t'(CLEAR_WAIT_LIMIT);
  assign restart_go = restart_state == RESTART_WAIT && restart_channel_ready && !issue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_state <= RESTART_IDLE;
      restart_channel <= '0;
      restart_next <= '0;
      restart_count <= '0;
    end else begin
      case (restart_state)
        RESTART_WAIT: begin
          if (restart_go) begin
            restart_state <= RESTART_SPAN;
            restart_next <= restart_channel + 1'b1;
            restart_count <= '0;
          end else if (!restart_channel_ready || restart_force) begin
            restart_state <= RESTART_IDLE;
          end else begin
            restart_count <= restart_count + 1'b1;
          end
        end
        RESTART_SPAN: begin
          if (restart_count == restart_count_t'(CLEAR_SPAN - 1)) begin
            restart_state <= restart_pick ? RESTART_WAIT : RESTART_IDLE;
          end
          restart_count <= restart_count + 1'b1;
        end
        default: begin
          if (restart_pick) begin
            restart_state <= RESTART_WAIT;
          end
        end
      endcase
      if (restart_pick) begin
        restart_channel <= |restart_ahead ? lowest_channel(restart_ahead)
            : lowest_channel(restart_ready_q);
        restart_count <= '0;
      end
    end
  end

  // Send the clear in the cycle of the missing pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_ctx_clear <= '0;
    end else begin
      ingress_ctx_clear.valid <= restart_go;
      if (restart_go) begin
        ingress_ctx_clear.channel <= restart_channel;
      end
    end
  end

  // Register the issued pass, whose configuration word arrives from the
  // register block's read port in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_agc_pass_valid <= 1'b0;
    end else begin
      ingress_agc_pass_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issue_drain <= drain_issue;
      issue_entry <= drain_issue ? drain_entry : queue_entry[queue_select_index];
    end
  end

  always_comb begin
    ingress_agc_pass.valid = ingress_agc_pass_valid;
    ingress_agc_pass.drain = issue_drain;
    ingress_agc_pass.channel = issue_entry.channel;
    ingress_agc_pass.sample_count = issue_entry.sample_count;
    ingress_agc_pass.loop_hold = issue_entry.loop_hold;
    ingress_agc_pass.commit_pending = issue_entry.commit_pending;
    ingress_agc_pass.fresh = issue_entry.fresh;
    ingress_agc_pass.configuration = regs_ingress_config;
    ingress_agc_pass.sample = issue_entry.sample;
  end

endmodule
