// Ingress proof harness
module ingress_harness
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic            [IN_TDATA_WIDTH-1:0] chz_dmd_tdata,
    input channel_t                             chz_dmd_tdest,
    input logic                                 chz_dmd_tvalid,
    input logic                                 ctx_ingress_ready,
    input logic            [      CHANNELS-1:0] regs_ingress_enable,
    input logic            [      CHANNELS-1:0] regs_ingress_loop_hold,
    input logic            [      CHANNELS-1:0] regs_ingress_commit_pending,
    input logic            [      CHANNELS-1:0] regs_ingress_restart_busy,
    input logic            [      CHANNELS-1:0] regs_ingress_drain_busy,
    input chan_config_t                         regs_ingress_config,
    input commit_request_t                      frame_ingress_commit_request,
    input logic                                 egress_ingress_retire_valid,
    input channel_t                             egress_ingress_retire_channel,
    input logic            [               1:0] egress_ingress_credit_return
);

  localparam int unsigned RECENT_DEPTH = MIN_SPACING - 1;
  localparam int unsigned HELD_WIDTH = $clog2(QUEUE_DEPTH + 1) + 1;
  localparam int unsigned INDEX_WIDTH = $clog2(CHANNELS);

  // Two marked samples of one channel, first and second, carry these codes
  localparam logic [1:0] MARK_FIRST = 2'b01;
  localparam logic [1:0] MARK_SECOND = 2'b10;

  // Encodings of the restart engine's states
  localparam logic [1:0] RESTART_IDLE = 2'd0;
  localparam logic [1:0] RESTART_WAIT = 2'd1;
  localparam logic [1:0] RESTART_SPAN = 2'd2;

  logic dmd_chz_tready;
  config_read_t ingress_regs_config_read;
  logic [CHANNELS-1:0] ingress_regs_busy;
  logic ingress_regs_drain_done_valid;
  channel_t ingress_regs_drain_done_channel;
  logic ingress_regs_sample_accepted;
  logic ingress_regs_sample_discarded;
  issue_pass_t ingress_agc_pass;
  channel_clear_t ingress_ctx_clear;

  jd_ingress #(
      .CHANNELS   (CHANNELS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ingress (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .chz_dmd_tdata                    (chz_dmd_tdata),
      .chz_dmd_tdest                    (chz_dmd_tdest),
      .chz_dmd_tvalid                   (chz_dmd_tvalid),
      .dmd_chz_tready                   (dmd_chz_tready),
      .ctx_ingress_ready                (ctx_ingress_ready),
      .regs_ingress_enable              (regs_ingress_enable),
      .regs_ingress_loop_hold           (regs_ingress_loop_hold),
      .regs_ingress_commit_pending      (regs_ingress_commit_pending),
      .regs_ingress_restart_busy        (regs_ingress_restart_busy),
      .regs_ingress_drain_busy          (regs_ingress_drain_busy),
      .ingress_regs_config_read         (ingress_regs_config_read),
      .regs_ingress_config              (regs_ingress_config),
      .ingress_regs_busy                (ingress_regs_busy),
      .ingress_regs_drain_done_valid    (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel  (ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted     (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded    (ingress_regs_sample_discarded),
      .frame_ingress_commit_request     (frame_ingress_commit_request),
      .egress_ingress_retire_valid      (egress_ingress_retire_valid),
      .egress_ingress_retire_channel    (egress_ingress_retire_channel),
      .egress_ingress_credit_return     (egress_ingress_credit_return),
      .ingress_agc_pass                 (ingress_agc_pass),
      .ingress_ctx_clear                (ingress_ctx_clear)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // End a restart only after its clear and a drain only after its last pass,
  // as the registers do
  logic [CHANNELS-1:0] restart_busy_s1;
  logic [CHANNELS-1:0] drain_busy_s1;
  logic [CHANNELS-1:0] cleared_s1;
  logic [CHANNELS-1:0] drained_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_busy_s1 <= '0;
      drain_busy_s1 <= '0;
      cleared_s1 <= '0;
      drained_s1 <= '0;
    end else begin
      restart_busy_s1 <= regs_ingress_restart_busy;
      drain_busy_s1   <= regs_ingress_drain_busy;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        cleared_s1[c] <= ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c);
        drained_s1[c] <= ingress_regs_drain_done_valid
            && ingress_regs_drain_done_channel == channel_t'(c);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (restart_busy_s1[c] && !regs_ingress_restart_busy[c]) begin
          assume (cleared_s1[c]);
        end
        if (drain_busy_s1[c] && !regs_ingress_drain_busy[c]) begin
          assume (drained_s1[c]);
        end
      end
    end
  end

  // Accept the first marked sample once, then the second once on its channel
  logic handshake;
  logic [1:0] input_mark;
  logic [1:0] pass_mark;
  logic queue_pass;
  logic first_accepted;
  logic second_accepted;
  channel_t first_channel;

  assign handshake  = chz_dmd_tvalid && dmd_chz_tready;
  assign input_mark = chz_dmd_tdata[1:0];
  assign pass_mark  = ingress_agc_pass.sample[1:0];
  assign queue_pass = ingress_agc_pass.valid && !ingress_agc_pass.drain;

  always_comb begin
    if (rst_n && handshake) begin
      assume (input_mark != 2'b11);
      assume (input_mark != MARK_FIRST || !first_accepted);
      assume (input_mark != MARK_SECOND
          || (first_accepted && !second_accepted && chz_dmd_tdest == first_channel));
    end
  end

  // Follow each accepted sample to its accept and discard flags
  logic [1:0] mark_s1;
  logic [1:0] mark_s2;
  logic counted;
  logic first_counted;
  logic second_counted;
  logic first_issued;
  logic second_issued;
  logic [HELD_WIDTH-1:0] held;

  assign counted = ingress_regs_sample_accepted && !ingress_regs_sample_discarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_accepted <= 1'b0;
      second_accepted <= 1'b0;
      mark_s1 <= '0;
      mark_s2 <= '0;
      first_counted <= 1'b0;
      second_counted <= 1'b0;
      first_issued <= 1'b0;
      second_issued <= 1'b0;
      held <= '0;
    end else begin
      mark_s1 <= handshake ? input_mark : 2'b00;
      mark_s2 <= mark_s1;
      if (handshake && input_mark == MARK_FIRST) begin
        first_accepted <= 1'b1;
      end
      if (handshake && input_mark == MARK_SECOND) begin
        second_accepted <= 1'b1;
      end
      if (counted && mark_s2 == MARK_FIRST) begin
        first_counted <= 1'b1;
      end
      if (counted && mark_s2 == MARK_SECOND) begin
        second_counted <= 1'b1;
      end
      if (queue_pass && pass_mark == MARK_FIRST) begin
        first_issued <= 1'b1;
      end
      if (queue_pass && pass_mark == MARK_SECOND) begin
        second_issued <= 1'b1;
      end
      held <= held + HELD_WIDTH'(counted) - HELD_WIDTH'(queue_pass);
    end
  end

  always_ff @(posedge clk) begin
    if (handshake && input_mark == MARK_FIRST) begin
      first_channel <= chz_dmd_tdest;
    end
  end

  // Every counted sample issued exactly once and in order, none made up
  always_comb begin
    if (rst_n) begin
      assert (!queue_pass || held != '0);
      assert (held != '0 || first_issued == first_counted);
      assert (held != '0 || second_issued == second_counted);
    end
    if (rst_n && queue_pass) begin
      assert (pass_mark != 2'b11);
      assert (pass_mark != MARK_FIRST || (first_counted && !first_issued));
      assert (pass_mark != MARK_SECOND || (second_counted && !second_issued
          && (first_issued || !first_counted)));
    end
  end

  // Order within a channel by sample count
  sample_count_t expected_count[CHANNELS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        expected_count[c] <= '0;
      end
    end else begin
      if (queue_pass) begin
        expected_count[ingress_agc_pass.channel[INDEX_WIDTH-1:0]] <=
            ingress_agc_pass.sample_count + 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        expected_count[ingress_ctx_clear.channel[INDEX_WIDTH-1:0]] <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n && queue_pass) begin
      assert (int'(ingress_agc_pass.channel) < CHANNELS);
      assert (ingress_agc_pass.sample_count
          == expected_count[ingress_agc_pass.channel[INDEX_WIDTH-1:0]]);
    end
  end

  // No channel issued twice within the spacing
  logic [RECENT_DEPTH-1:0] recent_valid;
  channel_t recent_channel[RECENT_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[RECENT_DEPTH-2:0], ingress_agc_pass.valid};
    end
  end

  always_ff @(posedge clk) begin
    recent_channel[0] <= ingress_agc_pass.channel;
    for (int unsigned k = 1; k < RECENT_DEPTH; k++) begin
      recent_channel[k] <= recent_channel[k-1];
    end
  end

  always_comb begin
    if (rst_n && ingress_agc_pass.valid) begin
      for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
        assert (!(recent_valid[k] && recent_channel[k] == ingress_agc_pass.channel));
      end
    end
  end

  // Relate the harness to the queue, so that the proof is inductive
  logic [1:0] s1_mark;
  logic [HELD_WIDTH-1:0] first_queued;
  logic [HELD_WIDTH-1:0] second_queued;
  logic [1:0] entry_mark[QUEUE_DEPTH];
  logic [INDEX_WIDTH-1:0] entry_channel[QUEUE_DEPTH];
  sample_count_t entry_rank[QUEUE_DEPTH];
  logic [CHANNELS-1:0] pass_of_channel;
  sample_count_t queued_of_channel[CHANNELS];

  assign s1_mark = u_ingress.sample_valid_s1 ? u_ingress.sample_data_s1[1:0] : 2'b00;

  always_comb begin
    first_queued  = '0;
    second_queued = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      queued_of_channel[c] = '0;
      pass_of_channel[c]   = queue_pass && ingress_agc_pass.channel == channel_t'(c);
    end
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      entry_mark[i] = u_ingress.queue_entry[i].sample[1:0];
      entry_channel[i] = u_ingress.queue_entry[i].channel[INDEX_WIDTH-1:0];
      entry_rank[i] = queued_of_channel[entry_channel[i]];
      if (u_ingress.queue_valid[i]) begin
        first_queued = first_queued + HELD_WIDTH'(entry_mark[i] == MARK_FIRST);
        second_queued = second_queued + HELD_WIDTH'(entry_mark[i] == MARK_SECOND);
        queued_of_channel[entry_channel[i]] = queued_of_channel[entry_channel[i]] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (mark_s1 == s1_mark);
      assert (mark_s2 == 2'b00 || ingress_regs_sample_accepted);
      assert (HELD_WIDTH'(u_ingress.queue_count) == held + HELD_WIDTH'(counted)
          - HELD_WIDTH'(queue_pass));
      assert (u_ingress.queue_valid == QUEUE_DEPTH'((1 << u_ingress.queue_count) - 1));
      assert (32'(u_ingress.queue_count) <= QUEUE_DEPTH);
      assert (first_queued + HELD_WIDTH'(queue_pass && pass_mark == MARK_FIRST)
          + HELD_WIDTH'(first_issued)
          == HELD_WIDTH'(first_counted) + HELD_WIDTH'(counted && mark_s2 == MARK_FIRST));
      assert (second_queued + HELD_WIDTH'(queue_pass && pass_mark == MARK_SECOND)
          + HELD_WIDTH'(second_issued)
          == HELD_WIDTH'(second_counted) + HELD_WIDTH'(counted && mark_s2 == MARK_SECOND));
      assert (mark_s1 != MARK_FIRST || (first_accepted
          && u_ingress.sample_channel_s1 == first_channel));
      assert (mark_s2 != MARK_FIRST || first_accepted);
      assert (mark_s1 != MARK_SECOND || (second_accepted && u_ingress.sample_channel_s1
          == first_channel));
      assert (mark_s2 != MARK_SECOND || second_accepted);
      assert (!first_counted || first_accepted);
      assert (!second_counted || second_accepted);
      assert (!second_accepted || first_accepted);
      assert (!first_issued || first_counted);
      assert (!second_issued || second_counted);
      assert (ingress_agc_pass.valid == u_ingress.recent_valid[0]);
      assert (!ingress_agc_pass.valid || ingress_agc_pass.channel == u_ingress.recent_channel[0]);
      for (int unsigned k = 0; k + 1 < RECENT_DEPTH; k++) begin
        assert (recent_valid[k] == u_ingress.recent_valid[k+1]);
        assert (!recent_valid[k] || recent_channel[k] == u_ingress.recent_channel[k+1]);
      end
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (u_ingress.queue_valid[i]) begin
          assert (int'(u_ingress.queue_entry[i].channel) < CHANNELS);
          assert (entry_mark[i] != 2'b11);
          assert (entry_mark[i] == 2'b00 || u_ingress.queue_entry[i].channel == first_channel);
          assert (u_ingress.queue_entry[i].sample_count == expected_count[entry_channel[i]]
              + sample_count_t'(pass_of_channel[entry_channel[i]]) + entry_rank[i]);
          for (int unsigned j = i + 1; j < QUEUE_DEPTH; j++) begin
            assert (!(u_ingress.queue_valid[j] && entry_mark[i] == MARK_SECOND
                && entry_mark[j] == MARK_FIRST));
          end
        end
      end
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        assert (u_ingress.sample_count[c] == expected_count[c]
            + sample_count_t'(pass_of_channel[c]) + queued_of_channel[c]);
      end
    end
  end

  // Check the commit record
  logic [CHANNELS-1:0] sample_since_clear;
  logic [CHANNELS-1:0] fresh_queued;

  always_comb begin
    fresh_queued = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (u_ingress.queue_valid[i] && u_ingress.queue_entry[i].fresh) begin
        fresh_queued[u_ingress.queue_entry[i].channel[INDEX_WIDTH-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        assert (!cleared_s1[c] || u_ingress.commit_record[c].state == COMMIT_FRESH);
      end
      assert (!u_ingress.commit_apply_s1
          || u_ingress.commit_record[u_ingress.lookup_index_s1].state == COMMIT_SCHEDULED);
      assert (!(u_ingress.request_take && u_ingress.commit_apply_s1
          && frame_ingress_commit_request.channel == u_ingress.lookup_index_s1));
    end
  end

  // Send the clear in a cycle without a pass, and mark exactly the first
  // sample pass after reset or a clear as fresh

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_since_clear <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          sample_since_clear[c] <= 1'b0;
        end else if (ingress_agc_pass.valid && !ingress_agc_pass.drain
                     && ingress_agc_pass.channel == channel_t'(c)) begin
          sample_since_clear[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(ingress_ctx_clear.valid && ingress_agc_pass.valid));
      assert (!(u_ingress.restart_force && u_ingress.issue_valid));
      assert (!(ingress_agc_pass.valid && ingress_agc_pass.drain && ingress_agc_pass.fresh));
      assert (!(ingress_agc_pass.valid && !ingress_agc_pass.drain
          && ingress_agc_pass.fresh
          != !sample_since_clear[ingress_agc_pass.channel[INDEX_WIDTH-1:0]]));
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        assert (!(u_ingress.commit_record[c].state == COMMIT_FRESH
            && (u_ingress.queued_channels[c] || sample_since_clear[c])));
        assert (sample_since_clear[c] || u_ingress.commit_record[c].state == COMMIT_FRESH
            || fresh_queued[c] || (ingress_agc_pass.valid && !ingress_agc_pass.drain
            && ingress_agc_pass.fresh && ingress_agc_pass.channel == channel_t'(c)));
        assert (!(fresh_queued[c] && sample_since_clear[c]));
        assert (!(fresh_queued[c] && ingress_agc_pass.valid && !ingress_agc_pass.drain
            && ingress_agc_pass.channel == channel_t'(c)));
      end
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        for (int unsigned j = 0; j < QUEUE_DEPTH; j++) begin
          assert (!(i < j && u_ingress.queue_valid[i] && u_ingress.queue_valid[j]
              && u_ingress.queue_entry[j].fresh
              && u_ingress.queue_entry[i].channel == u_ingress.queue_entry[j].channel));
        end
      end
    end
  end

  // Relate the restart engine to the clear, so that the proof is inductive
  always_comb begin
    if (rst_n) begin
      assert (u_ingress.restart_state != 2'd3);
      assert (int'(u_ingress.restart_channel) < CHANNELS);
      assert (int'(u_ingress.restart_next) <= CHANNELS);
      assert (u_ingress.restart_state != RESTART_WAIT
          || int'(u_ingress.restart_count) <= CLEAR_WAIT_LIMIT);
      assert (u_ingress.restart_state != RESTART_SPAN
          || int'(u_ingress.restart_count) < CLEAR_SPAN);
      assert (u_ingress.restart_state != RESTART_SPAN
          || u_ingress.restart_next == u_ingress.restart_channel + 1'b1);
      assert (!ingress_ctx_clear.valid || (u_ingress.restart_state == RESTART_SPAN
          && u_ingress.restart_count == '0
          && ingress_ctx_clear.channel == u_ingress.restart_channel));
      if (ingress_ctx_clear.valid) begin
        assert (restart_busy_s1[ingress_ctx_clear.channel[INDEX_WIDTH-1:0]]);
        assert (!u_ingress.queued_channels[ingress_ctx_clear.channel[INDEX_WIDTH-1:0]]);
      end
      assert (cleared_s1 == '0 || (u_ingress.restart_state == RESTART_SPAN
          && u_ingress.restart_count == 1));
      // Count waiting cycles only behind passes of other channels
      for (int unsigned k = 0; k < RECENT_DEPTH; k++) begin
        assert (!u_ingress.recent_valid[k] || int'(u_ingress.recent_channel[k]) < CHANNELS);
        assert (!(u_ingress.restart_state == RESTART_WAIT && int'(u_ingress.restart_count) > k)
            || (u_ingress.recent_valid[k]
            && u_ingress.recent_channel[k] != u_ingress.restart_channel));
      end

      // At no more channels than the spacing, an empty selection always ends the wait
      if (CHANNELS <= MIN_SPACING) begin
        assert (u_ingress.restart_state != RESTART_WAIT
            || int'(u_ingress.restart_count) < MIN_SPACING);
      end
    end
  end

  // Leave the shadow read to the clear's copy in a clear cycle, and start no
  // drain of a disabled channel whose commit the registers have yet to copy
  logic [CHANNELS-1:0] copy_waiting_s1;
  logic drain_active_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_waiting_s1 <= '0;
      drain_active_s1 <= 1'b0;
    end else begin
      copy_waiting_s1 <= regs_ingress_commit_pending & ~regs_ingress_enable;
      drain_active_s1 <= u_ingress.drain_active;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(ingress_regs_config_read.valid && ingress_regs_config_read.copy
          && ingress_ctx_clear.valid));
      assert (!(u_ingress.drain_active && !drain_active_s1
          && copy_waiting_s1[u_ingress.drain_channel[INDEX_WIDTH-1:0]]));
      assert (!u_ingress.drain_active || ingress_regs_busy[u_ingress.drain_channel[INDEX_WIDTH-1:0]]);
      assert ((u_ingress.queued_channels & ~ingress_regs_busy) == '0);
    end
  end

  // Count the cycles since the last clear
  int unsigned since_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear <= 0;
    end else if (ingress_ctx_clear.valid) begin
      since_clear <= 1;
    end else if (since_clear != 0 && since_clear <= CLEAR_SPAN + 1) begin
      since_clear <= since_clear + 1;
    end
  end

  // Reach the second sample issued after the first, a clear while a commit
  // copy waits in the queue, a clear, a forced free cycle that holds back an
  // eligible entry, and a clear one cycle past the span
`ifdef RESTART_COVER
  always_comb begin
    if (rst_n) begin
      assume (!frame_ingress_commit_request.valid);
      assume (regs_ingress_drain_busy == '0);
    end
  end

  always_comb begin
    cover (rst_n && u_ingress.restart_force && u_ingress.queue_select_onehot != '0);
  end
`elsif SPAN_COVER
  always_comb begin
    if (rst_n) begin
      assume (!chz_dmd_tvalid);
      assume (!frame_ingress_commit_request.valid);
      assume (regs_ingress_drain_busy == '0);
    end
  end

  always_comb begin
    cover (rst_n && ingress_ctx_clear.valid && since_clear == CLEAR_SPAN + 1);
  end
`else
  always_comb begin
    cover (rst_n && ingress_ctx_clear.valid);
    cover (rst_n && queue_pass && pass_mark == MARK_SECOND && first_issued);
    cover (rst_n && ingress_ctx_clear.valid && u_ingress.copy_channels != '0
        && u_ingress.credit_available);
  end
`endif

endmodule
