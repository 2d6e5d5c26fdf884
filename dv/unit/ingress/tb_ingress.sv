// Ingress and egress testbench
module tb_ingress;
  import jd_pkg::*;
  import tb_axil_host_pkg::*;

  localparam int FRAME_SYNC_LATENCY = 40;
  localparam int FRAME_SAMPLES = 64;
  localparam int HISTORY = 4;
  localparam int WINDOW_CHANNEL = 50;
  localparam int ACQUIRE_INDEX = 40;
  localparam int LOSS_INDEX = 66;
  localparam int WINDOW_HALF = 12;
  localparam int WINDOW_DELAYS = 57;
  localparam int WINDOW_SLOTS = 720;
  localparam int RESTART_CHANNEL = 62;
  localparam int COPY_CHANNEL = 33;
  localparam int COPY_RESTART_FIRST = 54;
  localparam int COPY_TRIALS = 8;
  localparam int COLLISION_PAIRS = 2;
  localparam int COLLISION_CHANNELS[COLLISION_PAIRS][2] = '{'{42, 43}, '{45, 44}};
  localparam int COLLISION_FILLER = 46;
  localparam int COLLISION_LEAD = 20;
  localparam int COLLISION_SWEEP = 2;
  localparam int ORDER_LEADER = 20;
  localparam int ORDER_CHANNELS[4] = '{37, 12, 50, 3};
  localparam int LOAD_RESTART_CHANNEL = 0;
  localparam int LOAD_CHANNELS = 8;

  // A channel ready this long before a clear was ready when that clear's
  // channel was picked, with a margin for the reference's own latency
  localparam int ORDER_WINDOW = CLEAR_WAIT_LIMIT + 8;

  typedef struct {
    channel_t channel;
    logic [31:0] data;
    int gap;
  } transfer_t;

  typedef struct {
    sample_count_t sample_count;
    logic loop_hold;
    logic commit_pending;
    logic copy;
    logic fresh;
    sample_t sample;
  } expected_pass_t;

  typedef struct {
    logic drain;
    sample_count_t sample_count;
    logic [31:0] sample;
  } expected_beat_t;

  typedef struct {
    int unsigned due;
    commit_request_t request;
  } timed_request_t;

  typedef struct {
    int index;
    bit lock;
  } lock_change_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_sync_n;
  int unsigned cycle = 0;
  int errors = 0;

  // Streams
  logic [31:0] chz_dmd_tdata;
  channel_t chz_dmd_tdest;
  logic chz_dmd_tvalid;
  logic dmd_chz_tready;
  logic [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata;
  logic [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser;
  channel_t dmd_dec_tdest;
  logic dmd_dec_tvalid;
  logic dec_dmd_tready;

  `include "tb_axil_wires.svh"

  // Between the units
  logic [NUM_CHANNELS-1:0] regs_ingress_enable;
  logic [NUM_CHANNELS-1:0] regs_ingress_loop_hold;
  logic [NUM_CHANNELS-1:0] regs_ingress_commit_pending;
  logic [NUM_CHANNELS-1:0] regs_ingress_restart_busy;
  logic [NUM_CHANNELS-1:0] regs_ingress_drain_busy;
  logic regs_ingress_ready;
  config_read_t ingress_regs_config_read;
  chan_config_t regs_ingress_config;
  logic [NUM_CHANNELS-1:0] ingress_regs_busy;
  logic ingress_regs_drain_done_valid;
  channel_t ingress_regs_drain_done_channel;
  logic ingress_regs_sample_accepted;
  logic ingress_regs_sample_discarded;
  channel_clear_t ingress_ctx_clear;
  commit_request_t frame_ingress_commit_request;
  logic egress_ingress_retire_valid;
  channel_t egress_ingress_retire_channel;
  logic [1:0] egress_ingress_credit_return;
  issue_pass_t ingress_agc_pass;
  egress_entry_t demapper_egress_entry;
  logic egress_regs_retire_valid;
  channel_t egress_regs_retire_channel;
  logic egress_regs_retire_phase_lock;
  logic egress_regs_beat_sent;
  frame_status_t frame_regs_status;

  // Testbench state
  transfer_t source_queue[$];
  bit source_hold = 0;
  int sink_ready_percent = 100;
  egress_entry_t pipeline[PASS_LATENCY];
  timed_request_t request_queue[$];
  frame_status_t frame_status_queue[$];
  lock_change_t lock_changes[NUM_CHANNELS][$];
  int issue_index[NUM_CHANNELS];

  // Directed requests of the collision phase
  int hold_channel = -1;
  timed_request_t held_requests[$];
  bit release_armed = 0;
  int unsigned release_cycle;
  bit own_armed = 0;
  int unsigned own_cycle;
  commit_request_t own_request;

  // End the hold and put the held requests ahead of the queue, oldest first
  function automatic void release_held();
    while (held_requests.size() > 0) request_queue.push_front(held_requests.pop_back());
    hold_channel  = -1;
    release_armed = 0;
  endfunction

  // Model of the channel state
  bit [NUM_CHANNELS-1:0] model_enable;
  bit [NUM_CHANNELS-1:0] selection_enable;
  bit [NUM_CHANNELS-1:0] model_loop_hold;
  bit [NUM_CHANNELS-1:0] model_commit_pending;
  bit [NUM_CHANNELS-1:0] model_restart_busy;
  bit [NUM_CHANNELS-1:0] model_drain_busy;
  bit [NUM_CHANNELS-1:0] model_decided;
  bit [NUM_CHANNELS-1:0] model_copy_queued;
  bit [NUM_CHANNELS-1:0] model_drain_open;
  chan_config_t model_drain_config[NUM_CHANNELS];
  int model_apply_index[NUM_CHANNELS];
  int model_index[NUM_CHANNELS];
  sample_count_t model_sample_count[NUM_CHANNELS];
  chan_config_t model_shadow[NUM_CHANNELS];
  chan_config_t model_active[NUM_CHANNELS];
  expected_pass_t expected_passes[NUM_CHANNELS][$];
  expected_beat_t expected_beats[NUM_CHANNELS][$];
  int drain_passes_seen[NUM_CHANNELS];
  int in_flight[NUM_CHANNELS];
  int unsigned last_issue[NUM_CHANNELS];
  bit [NUM_CHANNELS-1:0] issued_before;
  int unsigned model_discards = 0;
  int unsigned model_inputs = 0;
  int unsigned beats_received = 0;
  int unsigned lookup_pending = 0;
  channel_t lookup_channel;
  logic [31:0] lookup_data;
  int unsigned lookup_cycle[NUM_CHANNELS][int];
  int unsigned decision_request_cycle[NUM_CHANNELS];
  int unsigned last_write_cycle = 0;

  // Reference of the restart rules
  bit [NUM_CHANNELS-1:0] model_fresh_due;
  int unsigned ready_age[NUM_CHANNELS];
  int last_cleared;
  bit clear_before;
  int unsigned last_clear_cycle;
  logic [CLEAR_WAIT_LIMIT-1:0] pass_history;
  int clear_channels[$];
  int unsigned clear_cycles[$];
  int unsigned clear_ready_ages[$];
  bit clear_forced[$];
  int unsigned forced_clears = 0;
  int unsigned order_checks = 0;
  int unsigned fresh_passes = 0;

  // Host write awaiting its response
  bit write_open = 0;
  int unsigned write_address;
  logic [31:0] write_data;

  // Measurements
  int unsigned clears_seen = 0;
  int unsigned drains_seen = 0;
  int unsigned requests_seen = 0;
  int unsigned frame_applies = 0;
  int unsigned unlocked_applies = 0;
  int unsigned lookup_applies = 0;
  int unsigned window_trials = 0;
  int unsigned copy_issues = 0;
  int unsigned copies_reset = 0;
  int unsigned clear_copy_waits = 0;
  int unsigned engine_copies = 0;
  int unsigned exact_collisions = 0;
  int unsigned own_collisions = 0;
  int unsigned stall_cycles = 0;
  int unsigned transfers = 0;
  bit measure = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  jd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  jd_regs u_regs (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .ctx_regs_ready                 (1'b1),
      .host_dmd_awaddr                (host_dmd_awaddr),
      .host_dmd_awprot                (host_dmd_awprot),
      .host_dmd_awvalid               (host_dmd_awvalid),
      .dmd_host_awready               (dmd_host_awready),
      .host_dmd_wdata                 (host_dmd_wdata),
      .host_dmd_wstrb                 (host_dmd_wstrb),
      .host_dmd_wvalid                (host_dmd_wvalid),
      .dmd_host_wready                (dmd_host_wready),
      .dmd_host_bresp                 (dmd_host_bresp),
      .dmd_host_bvalid                (dmd_host_bvalid),
      .host_dmd_bready                (host_dmd_bready),
      .host_dmd_araddr                (host_dmd_araddr),
      .host_dmd_arprot                (host_dmd_arprot),
      .host_dmd_arvalid               (host_dmd_arvalid),
      .dmd_host_arready               (dmd_host_arready),
      .dmd_host_rdata                 (dmd_host_rdata),
      .dmd_host_rresp                 (dmd_host_rresp),
      .dmd_host_rvalid                (dmd_host_rvalid),
      .host_dmd_rready                (host_dmd_rready),
      .dmd_host_irq                   (dmd_host_irq),
      .regs_ingress_enable            (regs_ingress_enable),
      .regs_ingress_loop_hold         (regs_ingress_loop_hold),
      .regs_ingress_commit_pending    (regs_ingress_commit_pending),
      .regs_ingress_restart_busy      (regs_ingress_restart_busy),
      .regs_ingress_drain_busy        (regs_ingress_drain_busy),
      .regs_ingress_ready             (regs_ingress_ready),
      .ingress_regs_config_read       (ingress_regs_config_read),
      .regs_ingress_config            (regs_ingress_config),
      .ingress_regs_busy              (ingress_regs_busy),
      .ingress_regs_drain_done_valid  (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel(ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted   (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded  (ingress_regs_sample_discarded),
      .ingress_ctx_clear              (ingress_ctx_clear),
      .agc_regs_status                ('0),
      .timing_regs_status             ('0),
      .phase_regs_status              ('0),
      .frame_regs_status              (frame_regs_status),
      .snr_regs_status                ('0),
      .output_regs_status             ('0),
      .egress_regs_retire_valid       (egress_regs_retire_valid),
      .egress_regs_retire_channel     (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock  (egress_regs_retire_phase_lock),
      .egress_regs_beat_sent          (egress_regs_beat_sent)
  );

  jd_ingress u_ingress (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .chz_dmd_tdata                  (chz_dmd_tdata),
      .chz_dmd_tdest                  (chz_dmd_tdest),
      .chz_dmd_tvalid                 (chz_dmd_tvalid),
      .dmd_chz_tready                 (dmd_chz_tready),
      .ctx_ingress_ready              (regs_ingress_ready),
      .regs_ingress_enable            (regs_ingress_enable),
      .regs_ingress_loop_hold         (regs_ingress_loop_hold),
      .regs_ingress_commit_pending    (regs_ingress_commit_pending),
      .regs_ingress_restart_busy      (regs_ingress_restart_busy),
      .regs_ingress_drain_busy        (regs_ingress_drain_busy),
      .ingress_regs_config_read       (ingress_regs_config_read),
      .regs_ingress_config            (regs_ingress_config),
      .ingress_regs_busy              (ingress_regs_busy),
      .ingress_regs_drain_done_valid  (ingress_regs_drain_done_valid),
      .ingress_regs_drain_done_channel(ingress_regs_drain_done_channel),
      .ingress_regs_sample_accepted   (ingress_regs_sample_accepted),
      .ingress_regs_sample_discarded  (ingress_regs_sample_discarded),
      .frame_ingress_commit_request   (frame_ingress_commit_request),
      .egress_ingress_retire_valid    (egress_ingress_retire_valid),
      .egress_ingress_retire_channel  (egress_ingress_retire_channel),
      .egress_ingress_credit_return   (egress_ingress_credit_return),
      .ingress_agc_pass               (ingress_agc_pass),
      .ingress_ctx_clear              (ingress_ctx_clear)
  );

  jd_egress u_egress (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .demapper_egress_entry        (demapper_egress_entry),
      .dmd_dec_tdata                (dmd_dec_tdata),
      .dmd_dec_tuser                (dmd_dec_tuser),
      .dmd_dec_tdest                (dmd_dec_tdest),
      .dmd_dec_tvalid               (dmd_dec_tvalid),
      .dec_dmd_tready               (dec_dmd_tready),
      .egress_ingress_retire_valid  (egress_ingress_retire_valid),
      .egress_ingress_retire_channel(egress_ingress_retire_channel),
      .egress_ingress_credit_return (egress_ingress_credit_return),
      .egress_regs_retire_valid     (egress_regs_retire_valid),
      .egress_regs_retire_channel   (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock(egress_regs_retire_phase_lock),
      .egress_regs_beat_sent        (egress_regs_beat_sent)
  );

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Turn a pass into its retire entry, with a beat for even samples and drains
  function automatic egress_entry_t retire_entry(input issue_pass_t pass);
    egress_entry_t entry;
    entry = '0;
    entry.retire = 1'b1;
    entry.beat_valid = pass.drain || !pass.sample_count[0];
    entry.beat.tdest = pass.channel;
    entry.beat.tdata = {pass.sample_count, pass.drain, 7'd0, pass.sample};
    entry.beat.tuser.phase_lock = pass.sample.i[0];
    return entry;
  endfunction

  // Stand in for the pipeline with a fixed delay from issue to retire
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int k = 0; k < PASS_LATENCY; k++) pipeline[k] <= '0;
      demapper_egress_entry <= '0;
    end else begin
      demapper_egress_entry <= pipeline[PASS_LATENCY-1];
      for (int k = PASS_LATENCY - 1; k > 0; k--) pipeline[k] <= pipeline[k-1];
      pipeline[0] <= ingress_agc_pass.valid ? retire_entry(ingress_agc_pass) : '0;
    end
  end

  // Frame lock of a channel's sample, by its index since the last clear
  function automatic bit lock_at(input int channel, input int index);
    bit lock = 0;
    foreach (lock_changes[channel][k]) begin
      if (lock_changes[channel][k].index <= index) lock = lock_changes[channel][k].lock;
    end
    return lock;
  endfunction

  // Even samples carry the symbols, and every 64th sample starts a frame
  function automatic bit commit_point(input int channel, input int index);
    return index % 2 == 0 && (!lock_at(channel, index) || index % FRAME_SAMPLES == 0);
  endfunction

  // Stand in for frame sync and request a commit from every pass that may decide it
  always @(posedge clk) begin
    frame_ingress_commit_request <= '0;
    frame_regs_status <= '0;
    if (rst_sync_n) begin
      if (ingress_agc_pass.valid && !ingress_agc_pass.drain) begin
        automatic int c = int'(ingress_agc_pass.channel);
        if (ingress_agc_pass.commit_pending && commit_point(c, issue_index[c])) begin
          timed_request_t timed;
          timed.due = cycle + FRAME_SYNC_LATENCY;
          timed.request = '{
              valid: 1'b1,
              channel: ingress_agc_pass.channel,
              apply_count: ingress_agc_pass.sample_count + sample_count_t'(COMMIT_LEAD_SAMPLES)
          };
          if (c == hold_channel) held_requests.push_back(timed);
          else request_queue.push_back(timed);
        end
        issue_index[c]++;
      end
      if (ingress_ctx_clear.valid) issue_index[ingress_ctx_clear.channel] = 0;

      // Present a directed request in its own cycle, ahead of the queue. The
      // requests held behind it follow as soon as the port is free.
      if (release_armed && cycle + 1 == release_cycle && held_requests.size() > 0) begin
        frame_ingress_commit_request <= held_requests.pop_front().request;
        release_held();
        requests_seen++;
      end else if (own_armed && cycle + 1 == own_cycle) begin
        frame_ingress_commit_request <= own_request;
        own_armed = 0;
        requests_seen++;
      end else if (request_queue.size() > 0 && request_queue[0].due <= cycle) begin
        frame_ingress_commit_request <= request_queue.pop_front().request;
        requests_seen++;
      end
      if (frame_status_queue.size() > 0) begin
        frame_regs_status <= frame_status_queue.pop_front();
      end
    end else begin
      request_queue.delete();
      held_requests.delete();
      for (int c = 0; c < NUM_CHANNELS; c++) issue_index[c] = 0;
    end
  end

  // Source of samples. Drop a transfer held when rst_n falls and keep TVALID low until reset
  // ends, as the AXI4-Stream reset rule asks, so that no stale sample is the first after reset.
  initial begin
    chz_dmd_tvalid = 1'b0;
    chz_dmd_tdata  = '0;
    chz_dmd_tdest  = '0;
    forever begin
      if (!rst_n || source_queue.size() == 0 || source_hold) begin
        chz_dmd_tvalid <= 1'b0;
        @(posedge clk);
      end else begin
        transfer_t transfer;
        transfer = source_queue.pop_front();
        repeat (transfer.gap) begin
          chz_dmd_tvalid <= 1'b0;
          @(posedge clk);
        end
        if (rst_n) begin
          chz_dmd_tvalid <= 1'b1;
          chz_dmd_tdest  <= transfer.channel;
          chz_dmd_tdata  <= transfer.data;
          do @(posedge clk); while (!dmd_chz_tready && rst_n);
        end
      end
    end
  end

  // Sink with random backpressure
  always @(posedge clk) begin
    dec_dmd_tready <= $urandom_range(0, 99) < sink_ready_percent;
  end

  // Apply a completed host write to the model
  task automatic model_write(input int unsigned address, input logic [31:0] data);
    int channel;
    if (address < 'h1000 || address >= 'h2000) return;
    channel = (address - 'h1000) / 'h40;
    case (address % 'h40)
      'h00: begin
        if (model_enable[channel] && !data[0]) begin
          model_drain_busy[channel]   = 1;
          model_restart_busy[channel] = 1;
        end
        model_enable[channel] = data[0];
        model_loop_hold[channel] = data[1];
        if (data[8]) model_commit_pending[channel] = 1;
        if (data[9]) model_restart_busy[channel] = 1;
        if (data[10]) model_drain_busy[channel] = 1;
      end
      'h04: begin
        model_shadow[channel].constellation_mode = constellation_mode_e'(data[2:0]);
        model_shadow[channel].detector = detector_e'(data[6:4]);
        model_shadow[channel].hierarchical = data[8];
        model_shadow[channel].frame_miss_limit = data[11:9];
        model_shadow[channel].freq_blocks_log2 = data[13:12];
        model_shadow[channel].gain_freeze = data[16];
      end
      'h08: begin
        model_shadow[channel].phase_alpha = data[7:0];
        model_shadow[channel].phase_beta  = data[15:8];
      end
      'h0C: begin
        model_shadow[channel].timing_alpha = data[7:0];
        model_shadow[channel].timing_beta  = data[15:8];
      end
      'h10: begin
        model_shadow[channel].gain_initial = data[15:0];
        model_shadow[channel].gain_target = data[23:16];
        model_shadow[channel].gain_block_code = data[26:24];
      end
      default: begin
      end
    endcase
  endtask

  // Reset the model
  task automatic model_reset();
    model_enable = '0;
    selection_enable = '0;
    model_loop_hold = '0;
    model_commit_pending = '0;
    model_restart_busy = '0;
    model_drain_busy = '0;
    model_decided = '0;
    copies_reset += $countones(model_copy_queued);
    model_copy_queued = '0;
    model_drain_open  = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model_apply_index[c] = 0;
      model_index[c] = 0;
      lock_changes[c].delete();
      lookup_cycle[c].delete();
      model_sample_count[c] = '0;
      model_shadow[c] = CONFIG_RESET;
      model_active[c] = CONFIG_RESET;
      expected_passes[c].delete();
      expected_beats[c].delete();
      drain_passes_seen[c] = 0;
      in_flight[c] = 0;
      last_issue[c] = 0;
    end
    issued_before  = '0;
    model_fresh_due = '1;
    for (int c = 0; c < NUM_CHANNELS; c++) ready_age[c] = 0;
    last_cleared = NUM_CHANNELS - 1;
    clear_before = 0;
    pass_history = '0;
    model_discards = 0;
    model_inputs   = 0;
    beats_received = 0;
    lookup_pending = 0;
  endtask

  // Look up one accepted sample
  task automatic model_lookup(input channel_t channel, input logic [31:0] data);
    bit apply;
    int index;
    expected_pass_t pass;
    model_inputs++;
    if (!model_enable[channel] || model_restart_busy[channel] || model_drain_busy[channel]) begin
      model_discards++;
      return;
    end
    index = model_index[channel];
    lookup_cycle[channel][index] = cycle;
    apply = model_commit_pending[channel] && model_decided[channel]
        && index == model_apply_index[channel];
    pass.sample_count = model_sample_count[channel];
    pass.loop_hold = model_loop_hold[channel];
    pass.commit_pending = model_commit_pending[channel] && !apply && !model_copy_queued[channel];
    pass.copy = apply;
    pass.fresh = model_fresh_due[channel];
    pass.sample = data;
    model_fresh_due[channel] = 0;
    if (apply) begin
      lookup_applies++;
      if (lock_at(channel, index - COMMIT_LEAD_SAMPLES)) frame_applies++;
      else unlocked_applies++;
      model_copy_queued[channel] = 1;
      model_decided[channel] = 0;
    end else if (pass.commit_pending && !model_decided[channel] && commit_point(
            channel, index
        )) begin
      model_decided[channel] = 1;
      model_apply_index[channel] = index + COMMIT_LEAD_SAMPLES;
    end
    expected_passes[channel].push_back(pass);
    if (!pass.sample_count[0]) begin
      expected_beats[channel].push_back('{drain: 1'b0, sample_count: pass.sample_count,
                                        sample : data});
    end
    model_sample_count[channel]++;
    model_index[channel]++;
  endtask

  // Time the request that decides its channel's commit, and count the
  // requests that meet an applying lookup
  function automatic void model_request(input int applying);
    int c = int'(frame_ingress_commit_request.channel);
    if (c == applying) begin
      own_collisions++;
    end else if (model_commit_pending[c] && model_decided[c]
        && frame_ingress_commit_request.apply_count == sample_count_t'(model_apply_index[c])) begin
      if (decision_request_cycle[c] == 0) decision_request_cycle[c] = cycle;
      if (applying >= 0) exact_collisions++;
    end
  endfunction

  // Step the model once per cycle, in the order of the ingress rules
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !rst_sync_n) begin
      model_reset();
    end else begin
      automatic int apply_channel = -1;

      // Check the passes and beats of this cycle. A pass read its
      // configuration in the previous cycle, so it is checked before this
      // cycle's write, and a COMMIT set by that write survives the copy.
      model_issue();
      model_output();

      // Keep ENABLE as the selection of this cycle reads it, before this
      // cycle's write, for the pass that it issues in the next cycle
      selection_enable = model_enable;

      // Take the host write whose response appears in this cycle
      if (dmd_host_bvalid && write_open) begin
        write_open = 0;
        last_write_cycle = cycle;
        model_write(write_address, write_data);
      end

      // Look up the sample accepted in the previous cycle
      if (lookup_pending != 0) begin
        automatic int unsigned applies_before = lookup_applies;
        model_lookup(lookup_channel, lookup_data);
        if (lookup_applies != applies_before) apply_channel = int'(lookup_channel);
        lookup_pending = 0;
      end
      if (frame_ingress_commit_request.valid) model_request(apply_channel);

      // Copy while disabled once no sample of the channel waits. While a
      // drain is requested, the copy is left to the clear or to the first
      // drain pass (see model_issue).
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model_commit_pending[c] && !model_enable[c] && !model_drain_busy[c]
            && expected_passes[c].size() == 0) begin
          model_active[c] = model_shadow[c];
          model_commit_pending[c] = 0;
          model_decided[c] = 0;
          engine_copies++;
        end
      end
      if (ingress_ctx_clear.valid && u_ingress.copy_channels != '0) clear_copy_waits++;

      // Complete drains and restarts seen at the ingress outputs
      if (ingress_regs_drain_done_valid) begin
        automatic channel_t c = ingress_regs_drain_done_channel;
        check(model_drain_busy[c], $sformatf("drain done for idle channel %0d", c));
        check(drain_passes_seen[c] == HOLD_DEPTH, $sformatf(
              "channel %0d drained with %0d passes", c, drain_passes_seen[c]));
        drain_passes_seen[c] = 0;
        model_drain_busy[c]  = 0;
        model_drain_open[c]  = 0;
        drains_seen++;
      end
      if (ingress_ctx_clear.valid) begin
        automatic channel_t c = ingress_ctx_clear.channel;
        check(model_restart_busy[c] && !model_drain_busy[c], $sformatf(
              "clear of channel %0d without a restart", c));
        check(expected_passes[c].size() == 0 && in_flight[c] == 0, $sformatf(
              "clear of channel %0d with %0d samples waiting and %0d passes in flight",
              c,
              expected_passes[c].size(),
              in_flight[c]
              ));
        model_restart_busy[c] = 0;
        clears_seen++;
        lock_changes[c].delete();
        lookup_cycle[c].delete();
        check(!model_copy_queued[c], $sformatf("clear of channel %0d with a copy queued", c));
        if (model_commit_pending[c]) begin
          model_active[c] = model_shadow[c];
          model_commit_pending[c] = 0;
        end
        model_sample_count[c] = '0;
        model_index[c] = 0;
        model_decided[c] = 0;
        model_fresh_due[c] = 1;
        check_clear(c);
      end

      // Age the ready channels and record the passes of this cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model_restart_busy[c] && !model_drain_busy[c] && expected_passes[c].size() == 0
            && in_flight[c] == 0) begin
          ready_age[c]++;
        end else begin
          ready_age[c] = 0;
        end
      end
      pass_history = {pass_history[CLEAR_WAIT_LIMIT-2:0], ingress_agc_pass.valid};

      // Record this cycle's handshake
      if (chz_dmd_tvalid && dmd_chz_tready) begin
        lookup_pending = 1;
        lookup_channel = chz_dmd_tdest;
        lookup_data = chz_dmd_tdata;
        transfers++;
      end
      if (measure && chz_dmd_tvalid && !dmd_chz_tready) stall_cycles++;
    end
  end

  // Distance of a channel from the first in round-robin order
  function automatic int rotation_distance(input int channel);
    return (channel - last_cleared - 1 + NUM_CHANNELS) % NUM_CHANNELS;
  endfunction

  // Check a clear against the restart rules and record it
  function automatic void check_clear(input int channel);
    bit forced;
    check(!ingress_agc_pass.valid, $sformatf("clear of channel %0d with a pass issued", channel));
    if (clear_before) begin
      check(cycle - last_clear_cycle >= CLEAR_SPAN + 1, $sformatf(
            "clear of channel %0d %0d cycles after the last", channel, cycle - last_clear_cycle));
    end

    // Expect no channel ready all along that comes earlier in the rotation
    for (int d = 0; d < NUM_CHANNELS; d++) begin
      if (d != channel && ready_age[d] >= ORDER_WINDOW) begin
        order_checks++;
        check(rotation_distance(d) > rotation_distance(channel), $sformatf(
              "clear of channel %0d ahead of channel %0d, ready for %0d cycles, after channel %0d",
              channel, d, ready_age[d], last_cleared));
      end
    end

    // Call the clear forced when every selection of the wait issued a pass
    forced = &pass_history;
    if (forced) forced_clears++;
    clear_channels.push_back(channel);
    clear_cycles.push_back(cycle);
    clear_ready_ages.push_back(ready_age[channel]);
    clear_forced.push_back(forced);
    last_cleared = channel;
    last_clear_cycle = cycle;
    clear_before = 1;
  endfunction

  // Compare every issued pass with the model
  task automatic model_issue();
    if (ingress_agc_pass.valid) begin
      channel_t c = ingress_agc_pass.channel;
      check(!issued_before[c] || cycle - last_issue[c] >= MIN_SPACING, $sformatf(
            "channel %0d issued %0d cycles after its last pass", c, cycle - last_issue[c]));
      issued_before[c] = 1;
      last_issue[c] = cycle;
      in_flight[c]++;
      if (ingress_agc_pass.drain) begin
        check(model_drain_busy[c], $sformatf("drain pass for channel %0d", c));
        check(!ingress_agc_pass.fresh, $sformatf("drain pass of channel %0d marked fresh", c));
        check(expected_passes[c].size() == 0, $sformatf(
              "drain pass ahead of queued samples of channel %0d", c));

        // A disabled channel's commit may have been copied before its drain
        // started, or is left for the clear. Both are allowed, but every
        // drain pass must then carry the same word.
        if (!model_drain_open[c]) begin
          if (model_commit_pending[c] && !selection_enable[c]
              && ingress_agc_pass.configuration == model_shadow[c]) begin
            model_active[c] = model_shadow[c];
            model_commit_pending[c] = 0;
            model_decided[c] = 0;
            engine_copies++;
          end
          model_drain_open[c]   = 1;
          model_drain_config[c] = model_active[c];
        end
        check(ingress_agc_pass.configuration == model_drain_config[c], $sformatf(
              "channel %0d drain pass %0d configuration 0x%h, expected 0x%h",
              c,
              drain_passes_seen[c],
              ingress_agc_pass.configuration,
              model_drain_config[c]
              ));
        drain_passes_seen[c]++;
        expected_beats[c].push_back('{drain: 1'b1, sample_count: ingress_agc_pass.sample_count,
                                    sample : '0});
      end else if (expected_passes[c].size() == 0) begin
        check(0, $sformatf("channel %0d issued a sample the model does not hold", c));
      end else begin
        expected_pass_t pass;
        chan_config_t   expected_configuration;
        pass = expected_passes[c].pop_front();

        // Copy the shadow at the applying sample's issue
        if (pass.copy) begin
          check(model_commit_pending[c], $sformatf(
                "channel %0d copies a commit that is not pending", c));
          model_active[c] = model_shadow[c];
          model_commit_pending[c] = 0;
          model_copy_queued[c] = 0;
          copy_issues++;
        end
        expected_configuration = model_active[c];
        check(ingress_agc_pass.sample_count == pass.sample_count, $sformatf(
              "channel %0d sample count %0d, expected %0d",
              c,
              ingress_agc_pass.sample_count,
              pass.sample_count
              ));
        check(ingress_agc_pass.sample == pass.sample, $sformatf(
              "channel %0d sample 0x%08h, expected 0x%08h", c, ingress_agc_pass.sample, pass.sample
              ));
        check(ingress_agc_pass.loop_hold == pass.loop_hold, $sformatf("channel %0d loop hold", c));
        check(ingress_agc_pass.fresh == pass.fresh, $sformatf(
              "channel %0d sample %0d fresh %0d, expected %0d",
              c,
              pass.sample_count,
              ingress_agc_pass.fresh,
              pass.fresh
              ));
        if (pass.fresh) begin
          fresh_passes++;
          check(ingress_agc_pass.sample_count == '0, $sformatf(
                "channel %0d first sample after a clear counts %0d", c,
                ingress_agc_pass.sample_count));
        end
        check(ingress_agc_pass.commit_pending == pass.commit_pending, $sformatf(
              "channel %0d sample %0d commit pending %0d, expected %0d",
              c,
              pass.sample_count,
              ingress_agc_pass.commit_pending,
              pass.commit_pending
              ));
        check(ingress_agc_pass.configuration == expected_configuration, $sformatf(
              "channel %0d sample %0d configuration 0x%h, expected 0x%h",
              c,
              pass.sample_count,
              ingress_agc_pass.configuration,
              expected_configuration
              ));
      end
    end
    if (egress_ingress_retire_valid) begin
      in_flight[egress_ingress_retire_channel]--;
    end
  endtask

  // Compare every output beat with the model
  task automatic model_output();
    if (dmd_dec_tvalid && dec_dmd_tready) begin
      channel_t c = dmd_dec_tdest;
      beats_received++;
      if (expected_beats[c].size() == 0) begin
        check(0, $sformatf("unexpected beat for channel %0d", c));
      end else begin
        expected_beat_t beat;
        beat = expected_beats[c].pop_front();
        check(
            dmd_dec_tdata[47:40] == beat.sample_count && dmd_dec_tdata[39] == beat.drain
              && dmd_dec_tdata[31:0] == beat.sample,
            $sformatf(
            "channel %0d beat 0x%012h, expected count %0d drain %0d sample 0x%08h",
            c,
            dmd_dec_tdata,
            beat.sample_count,
            beat.drain,
            beat.sample
            ));
      end
    end
  endtask

  // Host access
  tb_axil_if u_host (.clk(clk));

  `include "tb_axil_connect.svh"

  task automatic axi_write(input int unsigned address, input logic [31:0] data, input bit fast = 0);
    logic [1:0] response;
    write_address = address;
    write_data = data;
    write_open = 1;
    u_host.valid_delay_max = fast ? 0 : 2;
    u_host.ready_delay_max = fast ? 0 : 1;
    u_host.write(14'(address), data, response);
    check(response == RESP_OKAY, $sformatf("write 0x%04h refused", address));
    @(negedge clk);
  endtask

  task automatic axi_read(input int unsigned address, output logic [31:0] data);
    logic [1:0] response;
    u_host.valid_delay_max = 0;
    u_host.ready_delay_max = 0;
    u_host.read(14'(address), data, response);
  endtask

  function automatic int unsigned channel_address(input int channel, input int unsigned offset);
    return 32'h1000 + 32'h40 * channel + offset;
  endfunction

  // Give a channel's samples frame lock from the next lookup on, and report it
  task automatic set_frame_lock(input int channel, input bit lock);
    lock_changes[channel].push_back('{index: model_index[channel], lock: lock});
    frame_status_queue.push_back('{valid: 1'b1, channel: channel_t'(channel), frame_lock: lock,
                                 rotation: 3'd0, lock_acquired: lock, lock_lost: !lock,
                                 slip: 1'b0, correction: 1'b0});
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_command_done(input int channel);
    logic [31:0] data;
    int polls = 0;
    do begin
      axi_read(channel_address(channel, 'h00), data);
      polls++;
      repeat (20) @(posedge clk);
    end while ((data & 32'h700) != 0 && polls < 2000);
    check(polls < 2000, $sformatf("channel %0d command never completes", channel));
  endtask

  task automatic wait_idle();
    int waited = 0;
    source_hold = 0;
    while (source_queue.size() != 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    repeat (PASS_LATENCY + 1200) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(expected_passes[c].size() == 0, $sformatf(
            "channel %0d keeps %0d samples never issued", c, expected_passes[c].size()));
      check(expected_beats[c].size() == 0, $sformatf(
            "channel %0d keeps %0d beats never sent", c, expected_beats[c].size()));
    end
  endtask

  function automatic void add_random_traffic(input int count, input int channels,
                                             input int max_gap);
    for (int i = 0; i < count; i++) begin
      source_queue.push_back('{channel: channel_t'($urandom_range(0, channels - 1)),
                             data: $urandom, gap: $urandom_range(0, max_gap)});
    end
  endfunction

  // Mix of random traffic, configuration and commits
  task automatic test_random_traffic();
    $display("[%0d] random traffic with backpressure", cycle);
    sink_ready_percent = 60;
    add_random_traffic(3000, 16, 2);
    for (int i = 0; i < 40; i++) begin
      int channel = $urandom_range(0, 15);
      repeat ($urandom_range(10, 60)) @(posedge clk);
      case ($urandom_range(
          0, 4
      ))
        0: axi_write(channel_address(channel, 'h04), 32'h600 | $urandom_range(0, 4));
        1: axi_write(channel_address(channel, 'h08), $urandom & 32'hFFFF);
        2: axi_write(channel_address(channel, 'h00), 32'h101 | ($urandom_range(0, 1) << 1));
        3: axi_write(channel_address(channel, 'h10), $urandom & 32'h07FF_FFFF);
        default: axi_write(channel_address(channel, 'h00), 32'h1 | ($urandom_range(0, 1) << 1));
      endcase
    end
    wait_idle();
    sink_ready_percent = 100;
  endtask

  // Stall the sink until the egress FIFO fills, then release it
  task automatic test_sink_stall();
    $display("[%0d] sink stalled until the egress is full", cycle);
    sink_ready_percent = 0;
    add_random_traffic(1500, 16, 0);
    repeat (3000) @(posedge clk);
    check(!dmd_chz_tready, "input still ready with the sink stalled and the egress full");
    sink_ready_percent = 100;
    wait_idle();
  endtask

  // Alternate gaps of 3 and 5 on one carrier with others filling the stream
  task automatic test_uneven_gaps();
    int other = 1;
    int next_carrier = 0;
    int carrier_gap = 3;
    int slots = 4000;
    int unsigned start_cycle;
    int unsigned start_transfers;
    real rate;
    $display("[%0d] 3/5 gap schedule at one sample per cycle", cycle);
    sink_ready_percent = 100;
    source_hold = 1;
    for (int slot = 0; slot < slots; slot++) begin
      channel_t channel;
      if (slot == next_carrier) begin
        channel = '0;
        next_carrier += carrier_gap;
        carrier_gap = carrier_gap == 3 ? 5 : 3;
      end else begin
        channel = channel_t'(other);
        other   = other == NUM_CHANNELS - 1 ? 1 : other + 1;
      end
      source_queue.push_back('{channel: channel, data: $urandom, gap: 0});
    end
    @(posedge clk);
    stall_cycles = 0;
    start_transfers = transfers;
    start_cycle = cycle;
    measure = 1;
    source_hold = 0;
    while (source_queue.size() != 0) @(posedge clk);
    @(posedge clk);
    measure = 0;
    rate = real'(transfers - start_transfers) / real'(cycle - start_cycle);
    $display("[%0d] 3/5 schedule: %0d transfers in %0d cycles, %0d stalled cycles, rate %0.4f",
             cycle, transfers - start_transfers, cycle - start_cycle, stall_cycles, rate);
    check(stall_cycles <= 2, $sformatf(
          "input stalled %0d cycles at one sample per cycle", stall_cycles));
    wait_idle();
  endtask

  // Restart a full-rate channel at each phase of its spacing
  task automatic test_restart_phases();
    $display("[%0d] restart at every phase of a full-rate channel", cycle);
    axi_write(channel_address(5, 'h04), 32'h622);
    axi_write(channel_address(5, 'h00), 32'h101);
    for (int phase = 0; phase < 8; phase++) begin
      int other = 6;
      set_frame_lock(5, 1);
      source_hold = 1;
      for (int slot = 0; slot < 600; slot++) begin
        channel_t channel;
        if (slot % 4 == 0) begin
          channel = 6'd5;
        end else begin
          channel = channel_t'(other);
          other   = other == 30 ? 6 : other + 1;
        end
        source_queue.push_back('{channel: channel, data: $urandom, gap: 0});
      end
      source_hold = 0;
      do @(posedge clk); while (!(chz_dmd_tvalid && dmd_chz_tready && chz_dmd_tdest == 6'd5));
      repeat (100 + phase) @(posedge clk);
      if (phase == 3) begin
        axi_write(channel_address(5, 'h04), 32'h623, 1);
        axi_write(channel_address(5, 'h00), 32'h301, 1);
      end else begin
        axi_write(channel_address(5, 'h00), 32'h201, 1);
      end
      wait_command_done(5);
      wait_idle();
    end
  endtask

  // Wait for a number of clears after a given count, or give up
  task automatic wait_clears(input int unsigned first, input int count, input int limit);
    int waited = 0;
    while (clear_channels.size() < first + count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(clear_channels.size() >= first + count, $sformatf(
          "%0d of %0d clears seen in %0d cycles", clear_channels.size() - first, count, limit));
  endtask

  // Restart idle channels during another channel's span, so that they are
  // ready together at the next pick, and expect their clears in rotation
  // after that channel, one span apart
  task automatic test_restart_order();
    int unsigned first;
    int expected[$];
    $display("[%0d] restart of idle channels ready together", cycle);
    first = clear_channels.size();
    axi_write(channel_address(ORDER_LEADER, 'h00), 32'h201, 1);
    wait_clears(first, 1, 200);
    expected.push_back(ORDER_LEADER);
    foreach (ORDER_CHANNELS[i]) axi_write(channel_address(ORDER_CHANNELS[i], 'h00), 32'h201, 1);
    check(cycle - last_clear_cycle < CLEAR_SPAN, "restarts written after the leader's span");
    foreach (ORDER_CHANNELS[i]) expected.push_back(ORDER_CHANNELS[i]);
    expected.sort() with ((item - ORDER_LEADER + NUM_CHANNELS) % NUM_CHANNELS);
    wait_clears(first, expected.size(), 2000);
    for (int i = 0; i < expected.size() && first + i < clear_channels.size(); i++) begin
      check(clear_channels[first+i] == expected[i], $sformatf(
            "clear %0d of channel %0d, expected channel %0d", i,
            clear_channels[first+i], expected[i]));
      if (i > 0) begin
        check(clear_cycles[first+i] - clear_cycles[first+i-1] == CLEAR_SPAN + 1, $sformatf(
              "idle clears %0d cycles apart, expected %0d",
              clear_cycles[first+i] - clear_cycles[first+i-1], CLEAR_SPAN + 1));
      end
      $display("[%0d] clear of channel %0d in cycle %0d, ready for %0d cycles", cycle,
               clear_channels[first+i], clear_cycles[first+i], clear_ready_ages[first+i]);
    end
    wait_idle();
  endtask

  // Restart an idle channel while other channels fill every issue slot, so
  // that only a forced free cycle can send its clear
  task automatic test_restart_full_load();
    int unsigned first = clear_channels.size();
    int other = 0;
    $display("[%0d] restart under constant eligible traffic", cycle);
    for (int c = 0; c <= LOAD_CHANNELS; c++) axi_write(channel_address(c, 'h00), 32'h1);
    source_hold = 1;
    for (int slot = 0; slot < 1200; slot++) begin
      source_queue.push_back('{channel: channel_t'(LOAD_RESTART_CHANNEL + 1 + other),
                             data: $urandom, gap: 0});
      other = (other + 1) % LOAD_CHANNELS;
    end
    source_hold = 0;
    repeat (300) @(posedge clk);
    axi_write(channel_address(LOAD_RESTART_CHANNEL, 'h00), 32'h201, 1);
    wait_clears(first, 1, 200);
    if (clear_channels.size() > first) begin
      $display("[%0d] clear of channel %0d %0d cycles after it became ready, forced %0d", cycle,
               clear_channels[first], clear_ready_ages[first], clear_forced[first]);
      check(clear_channels[first] == LOAD_RESTART_CHANNEL && clear_forced[first], $sformatf(
            "clear of channel %0d under full load was not sent by a forced free cycle",
            clear_channels[first]));
      check(clear_ready_ages[first] <= CLEAR_WAIT_LIMIT + 4, $sformatf(
            "clear under full load %0d cycles after readiness, limit %0d",
            clear_ready_ages[first], CLEAR_WAIT_LIMIT + 4));
    end
    check(source_queue.size() != 0, "traffic ran out before the clear under full load");
    wait_idle();
  endtask

  // Disable and re-enable with a commit pending
  task automatic test_disable_with_commit();
    logic [31:0] data;
    int polls;
    $display("[%0d] disable and re-enable with a commit pending", cycle);
    set_frame_lock(9, 1);
    add_random_traffic(400, 12, 1);
    repeat (200) @(posedge clk);
    axi_write(channel_address(9, 'h08), 32'h3333);
    axi_write(channel_address(9, 'h00), 32'h101);
    repeat (50) @(posedge clk);
    axi_write(channel_address(9, 'h00), 32'h0);
    axi_write(channel_address(9, 'h00), 32'h1);
    wait_command_done(9);

    // Commit while disabled, then enable
    set_frame_lock(10, 1);
    axi_write(channel_address(10, 'h00), 32'h0);
    axi_write(channel_address(10, 'h0C), 32'h4444);
    axi_write(channel_address(10, 'h00), 32'h100);
    axi_write(channel_address(10, 'h00), 32'h1);
    wait_command_done(10);
    add_random_traffic(400, 12, 1);
    wait_idle();

    // Commit while disabled and idle, copied before the channel is enabled again
    axi_write(channel_address(11, 'h00), 32'h0);
    wait_command_done(11);
    axi_write(channel_address(11, 'h08), 32'h2727);
    axi_write(channel_address(11, 'h00), 32'h100, 1);
    polls = 0;
    do begin
      axi_read(channel_address(11, 'h00), data);
      polls++;
    end while (data[8] && polls < 10);
    check(!data[8], "COMMIT of a disabled idle channel still reads 1 after ten reads");
    axi_write(channel_address(11, 'h00), 32'h1);
    add_random_traffic(400, 12, 1);
    wait_idle();
  endtask

  // Drain by command under traffic
  task automatic test_drain_command();
    $display("[%0d] drain by command", cycle);
    sink_ready_percent = 70;
    add_random_traffic(1500, 24, 1);
    repeat (300) @(posedge clk);
    axi_write(channel_address(20, 'h00), 32'h401);
    axi_write(channel_address(21, 'h00), 32'h401);
    wait_command_done(20);
    wait_command_done(21);
    wait_idle();

    // Start a drain while the channel's samples wait in the queue
    for (int i = 0; i < 8; i++) begin
      source_queue.push_back('{channel: 6'd22, data: $urandom, gap: 0});
    end
    do @(posedge clk); while (!(chz_dmd_tvalid && dmd_chz_tready && chz_dmd_tdest == 6'd22));
    repeat (3) @(posedge clk);
    axi_write(channel_address(22, 'h00), 32'h401, 1);
    wait_command_done(22);
    wait_idle();
    sink_ready_percent = 100;
  endtask

  // Commit at the frame start of a locked channel
  task automatic test_frame_commit();
    $display("[%0d] commit at the frame start", cycle);
    set_frame_lock(12, 1);
    set_frame_lock(13, 1);
    for (int round = 0; round < 4; round++) begin
      int other = 14;
      for (int slot = 0; slot < 1200; slot++) begin
        channel_t channel;
        if (slot % 4 == 0) channel = 6'd12;
        else if (slot % 8 == 1) channel = 6'd13;
        else begin
          channel = channel_t'(other);
          other   = other == 40 ? 14 : other + 1;
        end
        source_queue.push_back('{channel: channel, data: $urandom, gap: 0});
      end
      repeat (50 + 37 * round) @(posedge clk);
      axi_write(channel_address(12, 'h04), 32'h620 | round);
      axi_write(channel_address(12, 'h00), 32'h101);
      axi_write(channel_address(13, 'h10), 32'h0100_0000 | round);
      axi_write(channel_address(13, 'h00), 32'h101);
      repeat (40) @(posedge clk);
      axi_write(channel_address(12, 'h04), 32'h630 | round);
      wait_command_done(12);
      wait_command_done(13);
      wait_idle();
    end
  endtask

  // Write COMMIT in every cycle of a window around the sample at which frame
  // lock is acquired or lost. The loss follows a frame start by two samples.
  // The model predicts the applying sample from the write cycle and the
  // lookups, and every pass is compared with it. A second commit follows the
  // first apply at once, while passes that carried the first are still in
  // flight and their requests must be ignored.
  task automatic test_commit_lock_window();
    int channel = WINDOW_CHANNEL;
    logic [31:0] data;
    for (int loss = 0; loss < 2; loss++) begin
      bit offsets_seen[int];
      int unsigned frame_before = frame_applies;
      int unsigned unlocked_before = unlocked_applies;
      int window_index = loss ? LOSS_INDEX : ACQUIRE_INDEX;
      $display("[%0d] commit around frame-lock %s at sample %0d", cycle,
               loss ? "loss" : "acquisition", window_index);
      for (int delay = 0; delay < WINDOW_DELAYS; delay++) begin
        int other = channel + 1;
        int unsigned write_cycle;
        int offset;

        // Start from sample 0 with the trial's lock schedule and shadow
        axi_write(channel_address(channel, 'h00), 32'h201);
        wait_command_done(channel);
        window_trials++;
        if (loss) begin
          lock_changes[channel].push_back('{index: 0, lock: 1'b1});
          lock_changes[channel].push_back('{index: window_index, lock: 1'b0});
        end else begin
          lock_changes[channel].push_back('{index: window_index, lock: 1'b1});
        end
        axi_write(channel_address(channel, 'h0C), 32'h0000_0100 | 32'(loss * 64 + delay));

        // Run the channel every fourth transfer among eight others
        source_hold = 1;
        for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
          channel_t source_channel;
          if (slot % 4 == 0) begin
            source_channel = channel_t'(channel);
          end else begin
            source_channel = channel_t'(other);
            other = other == channel + 8 ? channel + 1 : other + 1;
          end
          source_queue.push_back('{channel: source_channel, data: $urandom, gap: 0});
        end
        source_hold = 0;

        // Write COMMIT a growing number of cycles after an early sample
        while (model_index[channel] < window_index - 8) @(posedge clk);
        repeat (delay) @(posedge clk);
        axi_write(channel_address(channel, 'h00), 32'h101, 1);
        write_cycle = last_write_cycle;
        while (model_commit_pending[channel]) @(posedge clk);
        axi_write(channel_address(channel, 'h0C), 32'h0000_0200 | 32'(loss * 64 + delay), 1);
        axi_write(channel_address(channel, 'h00), 32'h101, 1);
        while (source_queue.size() != 0) @(posedge clk);
        repeat (20) @(posedge clk);
        offset = int'(write_cycle) - int'(lookup_cycle[channel][window_index]);
        offsets_seen[offset] = 1;
        check(!model_commit_pending[channel], $sformatf(
              "commit written %0d cycles from sample %0d has no applying sample in the trial",
              offset,
              window_index
              ));
        axi_read(channel_address(channel, 'h00), data);
        check(data[8] == model_commit_pending[channel], $sformatf(
              "COMMIT reads %0d after a commit written %0d cycles from sample %0d",
              data[8],
              offset,
              window_index
              ));
      end
      for (int offset = -WINDOW_HALF; offset <= WINDOW_HALF; offset++) begin
        check(offsets_seen.exists(offset), $sformatf(
              "no commit written %0d cycles from sample %0d", offset, window_index));
      end
      $display("[%0d] window: %0d applies at a frame start, %0d without frame lock", cycle,
               frame_applies - frame_before, unlocked_applies - unlocked_before);
      check(frame_applies > frame_before && unlocked_applies > unlocked_before,
            "the window did not reach both outcomes");
    end
    wait_idle();
  endtask

  // Queue samples of one channel every fourth transfer among three others
  task automatic run_channel_samples(input int channel, input int count);
    int other = channel - 3;
    source_hold = 1;
    for (int slot = 0; slot < 4 * count; slot++) begin
      channel_t source_channel;
      if (slot % 4 == 0) begin
        source_channel = channel_t'(channel);
      end else begin
        source_channel = channel_t'(other);
        other = other == channel - 1 ? channel - 3 : other + 1;
      end
      source_queue.push_back('{channel: source_channel, data: $urandom, gap: 0});
    end
    source_hold = 0;
    while (source_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Apply a commit at sample 40, restart ten samples later while passes that
  // carried it may still send requests, and commit again after the clear. The
  // new commit is decided by sample 0 of the restarted channel and applies at
  // sample 32, whatever the sample count of the apply before the restart.
  task automatic test_commit_after_restart();
    int channel = RESTART_CHANNEL;
    int unsigned unlocked_before = unlocked_applies;
    logic [31:0] data;
    $display("[%0d] commit after a restart inside the stale-request window", cycle);
    axi_write(channel_address(channel, 'h00), 32'h201);
    wait_command_done(channel);

    // Decide the first commit at sample 8, applying at sample 40
    run_channel_samples(channel, 8);
    check(model_index[channel] == 8, $sformatf(
          "channel %0d looked up %0d samples, expected 8", channel, model_index[channel]));
    axi_write(channel_address(channel, 'h08), 32'h5151, 1);
    axi_write(channel_address(channel, 'h00), 32'h101, 1);
    run_channel_samples(channel, 43);
    check(!model_commit_pending[channel] && model_apply_index[channel] == 40, $sformatf(
          "first commit applied at sample %0d, expected 40", model_apply_index[channel]));

    // Restart ten samples after the apply, then commit the next shadow
    axi_write(channel_address(channel, 'h00), 32'h201, 1);
    wait_command_done(channel);
    axi_write(channel_address(channel, 'h08), 32'h5252, 1);
    axi_write(channel_address(channel, 'h00), 32'h101, 1);
    run_channel_samples(channel, 80);
    wait_idle();
    $display("[%0d] second commit applied at sample %0d of the restarted channel", cycle,
             model_apply_index[channel]);
    check(!model_commit_pending[channel] && model_apply_index[channel] == COMMIT_LEAD_SAMPLES,
          $sformatf(
          "commit after the restart applied at sample %0d, expected %0d",
          model_apply_index[channel],
          COMMIT_LEAD_SAMPLES
          ));
    check(unlocked_applies == unlocked_before + 2, "a commit around the restart was not applied");
    axi_read(channel_address(channel, 'h00), data);
    check(data[8] == 1'b0, "COMMIT still reads 1 after the commit following the restart");
  endtask

  // Restart an idle channel at a growing delay after the lookup before a
  // commit's applying sample, so that its clear meets the copy at issue
  task automatic test_copy_at_clear();
    int channel = COPY_CHANNEL;
    int other = COPY_CHANNEL + 1;
    int unsigned waits_before = clear_copy_waits;
    $display("[%0d] commit copies around channel clears", cycle);
    source_hold = 1;
    for (int slot = 0; slot < 4 * 60 * COPY_TRIALS; slot++) begin
      channel_t source_channel;
      if (slot % 4 == 0) begin
        source_channel = channel_t'(channel);
      end else begin
        source_channel = channel_t'(other);
        other = other == channel + 8 ? channel + 1 : other + 1;
      end
      source_queue.push_back('{channel: source_channel, data: $urandom, gap: 0});
    end
    source_hold = 0;
    for (int trial = 0; trial < COPY_TRIALS; trial++) begin
      int target;
      axi_write(channel_address(channel, 'h08), 32'h3100 | 32'(trial), 1);
      axi_write(channel_address(channel, 'h00), 32'h101, 1);
      while (!model_decided[channel]) @(posedge clk);
      target = model_apply_index[channel];
      while (model_index[channel] < target - 1) @(posedge clk);
      repeat (trial) @(posedge clk);
      axi_write(channel_address(COPY_RESTART_FIRST + trial, 'h00), 32'h201, 1);
      while (model_commit_pending[channel]) @(posedge clk);
    end
    wait_idle();
    $display("[%0d] %0d clear cycles with a copy queued", cycle, clear_copy_waits - waits_before);
  endtask

  // Present one channel's first commit request at an offset from the lookup
  // of another channel's applying sample, and return the offset measured by
  // the model
  task automatic collision_trial(input int applying, input int requesting, input int offset,
                                 input int trial, output int measured);
    int commit_index;
    int apply_index;
    int filler = COLLISION_FILLER;
    int unsigned predicted;
    int unsigned arrival;
    logic [31:0] data;

    // Give both channels a new shadow
    axi_write(channel_address(applying, 'h08), 32'h6000 | 32'(2 * trial));
    axi_write(channel_address(requesting, 'h08), 32'h6001 | 32'(2 * trial));

    // Place the requesting channel's commit point, at a frame start with frame lock
    commit_index = model_index[requesting] + COLLISION_LEAD + 4;
    if (lock_at(requesting, commit_index)) begin
      commit_index = (commit_index + FRAME_SAMPLES - 1) / FRAME_SAMPLES * FRAME_SAMPLES;
    end

    // Run both channels every fourth transfer until the later apply is past
    source_hold = 1;
    for (int group = model_index[requesting]; group < commit_index + 48; group++) begin
      source_queue.push_back('{channel: channel_t'(applying), data: $urandom, gap: 0});
      source_queue.push_back('{channel: channel_t'(requesting), data: $urandom, gap: 0});
      for (int k = 0; k < 2; k++) begin
        source_queue.push_back('{channel: channel_t'(filler), data: $urandom, gap: 0});
        filler = filler == COLLISION_FILLER + 3 ? COLLISION_FILLER : filler + 1;
      end
    end
    source_hold = 0;

    // Schedule the first commit so that it applies after the second is requested
    while (model_index[requesting] < commit_index - COLLISION_LEAD) @(posedge clk);
    axi_write(channel_address(applying, 'h00), 32'h101, 1);
    while (!model_decided[applying]) @(posedge clk);
    apply_index = model_apply_index[applying];

    // Hold the second channel's requests from its COMMIT write on
    while (model_index[requesting] < commit_index - 4) @(posedge clk);
    hold_channel = requesting;
    decision_request_cycle[requesting] = 0;
    axi_write(channel_address(requesting, 'h00), 32'h101, 1);

    // Predict the applying lookup from the one before it, four transfers earlier
    do @(negedge clk); while (!lookup_cycle[applying].exists(apply_index - 1));
    predicted = lookup_cycle[applying][apply_index-1] + 4;
    release_cycle = predicted + offset;
    release_armed = 1;
    if (offset != 0) begin
      own_request = '{
          valid: 1'b1,
          channel: channel_t'(applying),
          apply_count: sample_count_t'(apply_index + 2)
      };
      own_cycle = predicted;
      own_armed = 1;
    end

    // Let both commits apply and the stream run out
    while (source_queue.size() != 0) @(posedge clk);
    repeat (PASS_LATENCY + FRAME_SYNC_LATENCY) @(posedge clk);

    // Release any request still held, so that later phases see every request
    check(!release_armed && !own_armed, $sformatf(
          "trial %0d: a directed request of channel %0d or %0d was never presented",
          trial,
          requesting,
          applying
          ));
    if (release_armed) release_held();
    own_armed = 0;

    // Check both applies and measure the request's offset from the first
    check(!model_commit_pending[applying] && !model_commit_pending[requesting], $sformatf(
          "trial %0d: a commit of channel %0d or %0d did not apply", trial, applying, requesting));
    arrival = decision_request_cycle[requesting];
    check(arrival != 0 && arrival < lookup_cycle[requesting][model_apply_index[requesting]],
          $sformatf(
          "trial %0d: the request of channel %0d did not arrive before sample %0d",
          trial,
          requesting,
          model_apply_index[requesting]
          ));
    measured = int'(arrival) - int'(lookup_cycle[applying][apply_index]);
    axi_read(channel_address(requesting, 'h00), data);
    check(!data[8], $sformatf("trial %0d: COMMIT of channel %0d still reads 1", trial, requesting));
    $display(
        "[%0d] request of channel %0d at %0d cycles from the apply of channel %0d, apply at sample %0d",
        cycle, requesting, measured, applying, model_apply_index[requesting]);
  endtask

  // Sweep the first commit request of one channel across the lookup cycle of
  // another channel's applying sample, with and without frame lock
  task automatic test_commit_collision();
    int unsigned exact_before = exact_collisions;
    int unsigned own_before = own_collisions;
    int trial = 0;
    $display("[%0d] commit requests around another channel's apply", cycle);
    for (int pair = 0; pair < COLLISION_PAIRS; pair++) begin
      int applying = COLLISION_CHANNELS[pair][0];
      int requesting = COLLISION_CHANNELS[pair][1];
      for (int lock = 0; lock < 2; lock++) begin
        bit offsets_seen[int];
        if (lock) set_frame_lock(requesting, 1);
        for (int offset = -COLLISION_SWEEP; offset <= COLLISION_SWEEP; offset++) begin
          int measured;
          collision_trial(applying, requesting, offset, trial, measured);
          offsets_seen[measured] = 1;
          trial++;
        end
        for (int offset = -COLLISION_SWEEP; offset <= COLLISION_SWEEP; offset++) begin
          check(offsets_seen.exists(offset), $sformatf(
                "channel %0d made no request %0d cycles from the apply of channel %0d%s",
                requesting,
                offset,
                applying,
                lock ? " with frame lock" : ""
                ));
        end
        if (lock) set_frame_lock(requesting, 0);
      end
    end
    wait_idle();
    $display("[%0d] %0d requests in another channel's apply, %0d in their own channel's", cycle,
             exact_collisions - exact_before, own_collisions - own_before);
  endtask

  // Reset in traffic and access every port in the first cycle after it
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    $display("[%0d] reset in traffic", cycle);
    sink_ready_percent = 50;
    add_random_traffic(2000, 32, 0);
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!dmd_chz_tready && !dmd_dec_tvalid && !dmd_host_awready && !dmd_host_arready,
          "a port is ready in reset");
    source_queue.delete();
    source_queue.push_back('{channel: 6'd3, data: 32'hCAFE_0003, gap: 0});
    source_queue.push_back('{channel: 6'd3, data: 32'hCAFE_0004, gap: 0});
    u_host.awaddr  <= 14'(channel_address(3, 'h00));
    u_host.awvalid <= 1'b1;
    u_host.wdata   <= 32'h1;
    u_host.wstrb   <= 4'hF;
    u_host.wvalid  <= 1'b1;
    u_host.bready  <= 1'b1;
    u_host.araddr  <= 14'(channel_address(3, 'h04));
    u_host.arvalid <= 1'b1;
    u_host.rready  <= 1'b1;
    write_address = channel_address(3, 'h00);
    write_data = 32'h1;
    write_open = 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!rst_sync_n);
    check(!dmd_chz_tready && !dmd_host_awready && !dmd_host_wready && !dmd_host_arready,
          "a port is ready in the first cycle after reset");
    fork
      begin
        do @(posedge clk); while (!(host_dmd_awvalid && dmd_host_awready));
        u_host.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(host_dmd_wvalid && dmd_host_wready));
        u_host.wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(host_dmd_arvalid && dmd_host_arready));
        u_host.arvalid <= 1'b0;
        do @(posedge clk); while (!dmd_host_rvalid);
        check(dmd_host_rdata == 32'h621, "first read after reset");
      end
      begin
        do @(posedge clk); while (!dmd_host_bvalid);
        @(posedge clk);
      end
    join
    u_host.bready <= 1'b0;
    u_host.rready <= 1'b0;
    wait_idle();
    // Expect both samples kept, because the first is accepted in cycle 65 and looked up in cycle
    // 66, after the ENABLE write of cycle 64 is in force from cycle 65
    axi_read(32'h024, data);
    check(data == model_inputs && model_inputs == 2, $sformatf(
          "INPUT_COUNT after reset %0d, model %0d, expected 2", data, model_inputs));
    axi_read(32'h020, data);
    check(data == model_discards && model_discards == 0, $sformatf(
          "DISCARD_COUNT after reset %0d, model %0d, expected 0", data, model_discards));
  endtask

  task automatic enable_all();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      axi_write(channel_address(c, 'h00), 32'h1);
    end
  endtask

  task automatic check_counts();
    logic [31:0] data;
    axi_read(32'h020, data);
    check(data == model_discards, $sformatf("DISCARD_COUNT %0d, expected %0d", data, model_discards
          ));
    axi_read(32'h024, data);
    check(data == model_inputs, $sformatf("INPUT_COUNT %0d, expected %0d", data, model_inputs));
    axi_read(32'h028, data);
    check(data == beats_received, $sformatf("OUTPUT_COUNT %0d, expected %0d", data, beats_received
          ));
    $display("[%0d] counts: %0d accepted, %0d discarded, %0d beats", cycle, model_inputs,
             model_discards, beats_received);
  endtask

  initial begin
    $display("tb_ingress: start");
    rst_n = 1'b0;
    u_host.configure($urandom, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    enable_all();
    test_random_traffic();
    test_sink_stall();
    check_counts();
    test_uneven_gaps();
    test_restart_phases();
    test_restart_order();
    test_restart_full_load();
    test_disable_with_commit();
    test_drain_command();
    test_frame_commit();
    test_commit_lock_window();
    test_commit_after_restart();
    test_copy_at_clear();
    test_commit_collision();
    check_counts();
    test_reset_in_traffic();
    enable_all();
    add_random_traffic(1000, 64, 1);
    wait_idle();
    check_counts();
    $display(
        "[%0d] events: %0d clears, %0d drains, %0d commit requests, %0d frame-start applies, %0d applies without frame lock, %0d applies in all",
        cycle, clears_seen, drains_seen, requests_seen, frame_applies, unlocked_applies,
        lookup_applies);
    $display("[%0d] copies: %0d at issue, %0d while disabled, %0d clear cycles with a copy queued",
             cycle, copy_issues, engine_copies, clear_copy_waits);
    $display("[%0d] restarts: %0d forced clears, %0d order checks, %0d fresh sample passes",
             cycle, forced_clears, order_checks, fresh_passes);
    check(forced_clears >= 1 && order_checks >= 1 && fresh_passes >= 1,
          "no forced clear, no clear among ready channels, or no fresh pass was seen");
    $display(
        "[%0d] collisions: %0d first requests in another channel's applying lookup, %0d requests of the applying channel in its own",
        cycle, exact_collisions, own_collisions);
    check(
        clears_seen == 13 + $size(ORDER_CHANNELS) + 2 + COPY_TRIALS + window_trials
            && drains_seen == 6 && frame_applies >= 8
            && unlocked_applies >= 1 && lookup_applies == frame_applies + unlocked_applies,
        "a scenario did not reach its restart, drain or commit");
    check(copy_issues + copies_reset == lookup_applies && engine_copies >= 1,
          "an applying sample did not copy its commit at issue, or no disabled copy was made");
    // Expect per pair and lock state one request exactly in the other channel's
    // applying lookup, and four requests of the applying channel in its own
    check(exact_collisions >= 2 * COLLISION_PAIRS && own_collisions >= 8 * COLLISION_PAIRS,
          $sformatf(
          "%0d first requests met another channel's apply and %0d its own, expected %0d and %0d",
          exact_collisions,
          own_collisions,
          2 * COLLISION_PAIRS,
          8 * COLLISION_PAIRS
          ));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $error("tb_ingress: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    #4000000;
    $display("TEST FAILED: time-out");
    $error("tb_ingress: time-out");
    $finish;
  end

endmodule
