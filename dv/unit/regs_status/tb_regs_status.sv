// Status RAM testbench
module tb_regs_status;
  import jd_pkg::*;

  // Report stages after issue, as measured on the top level
  localparam int AGC_OFFSET = 6;
  localparam int TIMING_OFFSET = 18;
  localparam int DEROTATOR_OFFSET = 28;
  localparam int SYMBOL_OFFSET = 32;
  localparam int LOCK_OFFSET = 33;
  localparam int SNR_OFFSET = 42;
  localparam int OUTPUT_OFFSET = 44;
  localparam int RETIRE_OFFSET = 61;
  localparam int WRITE_OFFSET = RETIRE_OFFSET + 2;

  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum {
    TRAFFIC_IDLE,
    TRAFFIC_ROUND_ROBIN,
    TRAFFIC_QUAD,
    TRAFFIC_RANDOM,
    TRAFFIC_EVENTS
  } traffic_e;

  // One pass and the reports it makes
  typedef struct {
    channel_t       channel;
    bit             drain;
    bit             strobe;
    gain_t          gain;
    bit             loop_hold;
    phase_error_t   error;
    logic [31:0]    freq;
    bit             frame_lock;
    logic [2:0]     rotation;
    bit             lock_acquired;
    bit             lock_lost;
    bit             slip;
    bit             correction;
    bit             verdict;
    bit             change;
    bit             ambiguous;
    constellation_e verdict_constellation;
    bit             phase_event;
    bit             phase_lost;
    logic [15:0]    noise;
    llr_scale_t     llr_scale;
    constellation_e constellation;
    bit             hold_filled;
    bit             beat;
    bit             phase_lock;
    iq_coeff_t      coeff;
    bit             clamp;
  } pass_t;

  // One expected update between its read and its write
  typedef struct {
    channel_t    channel;
    status_row_t row;
    event_bits_t raised;
    bit          mirror_seen;
    bit          scurve_seen;
    bit          mirror_killed;
    bit          scurve_killed;
  } update_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Ports
  logic init_valid;
  channel_t init_channel;
  agc_status_t agc_regs_status;
  timing_status_t timing_regs_status;
  phase_status_t phase_regs_status;
  frame_status_t frame_regs_status;
  snr_status_t snr_regs_status;
  output_status_t output_regs_status;
  class_event_t frame_regs_class_event;
  lock_event_t phase_regs_lock;
  derotator_status_t derotator_regs_status;
  logic egress_regs_retire_valid;
  channel_t egress_regs_retire_channel;
  logic egress_regs_retire_phase_lock;
  channel_clear_t ingress_ctx_clear;
  logic scurve_clear_valid;
  channel_t scurve_clear_channel;
  logic host_read_valid;
  channel_t host_read_channel;
  status_row_t status_host_read_data;
  logic status_events_valid;
  channel_t status_events_channel;
  event_bits_t status_events_raised;

  // Stimulus state
  int cycle = 0;
  traffic_e traffic = TRAFFIC_IDLE;
  int clear_percent = 0;
  int read_percent = 0;
  int drain_percent = 0;
  int quad_base = 0;
  pass_t passes[int];
  int last_issue[NUM_CHANNELS];
  bit planned_mirror[int];
  channel_t planned_mirror_channel[int];
  bit planned_scurve[int];
  channel_t planned_scurve_channel[int];
  bit planned_read[int];
  channel_t planned_read_channel[int];

  // Reference model
  status_row_t model_row[NUM_CHANNELS];
  bit model_mirror_clear[NUM_CHANNELS];
  bit model_scurve_clear[NUM_CHANNELS];
  update_t in_flight[int];
  bit read_expected;
  status_row_t read_expected_row;
  channel_t read_expected_channel;

  // Tallies
  int errors = 0;
  int checked_updates = 0;
  int checked_reads = 0;
  int reads_on_write = 0;
  int clears_in_flight = 0;
  int saturated_steps = 0;
  int wrapped_steps = 0;
  int clamps_raised = 0;

  jd_regs_status #(
      .CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .init_valid                   (init_valid),
      .init_channel                 (init_channel),
      .agc_regs_status              (agc_regs_status),
      .timing_regs_status           (timing_regs_status),
      .phase_regs_status            (phase_regs_status),
      .frame_regs_status            (frame_regs_status),
      .snr_regs_status              (snr_regs_status),
      .output_regs_status           (output_regs_status),
      .frame_regs_class_event       (frame_regs_class_event),
      .phase_regs_lock              (phase_regs_lock),
      .derotator_regs_status        (derotator_regs_status),
      .egress_regs_retire_valid     (egress_regs_retire_valid),
      .egress_regs_retire_channel   (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock(egress_regs_retire_phase_lock),
      .ingress_ctx_clear            (ingress_ctx_clear),
      .scurve_clear_valid           (scurve_clear_valid),
      .scurve_clear_channel         (scurve_clear_channel),
      .host_read_valid              (host_read_valid),
      .host_read_channel            (host_read_channel),
      .status_host_read_data        (status_host_read_data),
      .status_events_valid          (status_events_valid),
      .status_events_channel        (status_events_channel),
      .status_events_raised         (status_events_raised)
  );

  initial begin
    forever #5 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $error("tb_regs_status: watchdog");
    $finish;
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Model: the fields a channel clear takes to zero
  function automatic status_row_t model_zero_mirror(input status_row_t row);
    status_row_t zeroed = row;
    zeroed.frame_lock = 1'b0;
    zeroed.phase_lock = 1'b0;
    zeroed.constellation = CONST_QPSK;
    zeroed.rotation = '0;
    zeroed.hold_filled = 1'b0;
    zeroed.winner_found = 1'b0;
    zeroed.class_constellation = CONST_QPSK;
    zeroed.noise = '0;
    zeroed.llr_scale = '0;
    zeroed.freq = '0;
    zeroed.gain = '0;
    zeroed.iq_coeff = '0;
    return zeroed;
  endfunction

  function automatic status_row_t model_zero_scurve(input status_row_t row);
    status_row_t zeroed = row;
    zeroed.scurve_sum   = '0;
    zeroed.scurve_count = '0;
    return zeroed;
  endfunction

  function automatic half_count_t model_saturate(input half_count_t count, input bit step);
    if (!step) return count;
    if (count == 16'hFFFF) begin
      saturated_steps++;
      return count;
    end
    return count + 16'd1;
  endfunction

  // Model: one pass's reports applied to the row, from the register descriptions
  function automatic status_row_t model_apply(input status_row_t row, input pass_t pass);
    status_row_t next = row;
    if (!pass.drain) begin
      next.gain = pass.gain;
    end
    if (!pass.drain && pass.strobe) begin
      if (row.symbol_count == 32'hFFFF_FFFF) wrapped_steps++;
      next.symbol_count = row.symbol_count + 32'd1;
      next.freq = pass.freq;
      next.frame_lock = pass.frame_lock;
      next.rotation = pass.rotation;
      next.noise = pass.noise;
      next.llr_scale = pass.llr_scale;
      next.iq_coeff = pass.coeff;
      next.slips = model_saturate(row.slips, pass.slip);
      next.corrections = model_saturate(row.corrections, pass.correction);
      next.lock_losses = model_saturate(row.lock_losses, pass.lock_lost);
      if (pass.loop_hold) begin
        longint sum;
        sum = longint'($signed(row.scurve_sum)) + longint'(pass.error);
        if (sum > 64'sd2147483647 || sum < -64'sd2147483648) wrapped_steps++;
        if (row.scurve_count == 32'hFFFF_FFFF) wrapped_steps++;
        next.scurve_sum   = sum[31:0];
        next.scurve_count = row.scurve_count + 32'd1;
      end
      if (pass.verdict) begin
        next.class_changes = model_saturate(row.class_changes, pass.change);
        next.ambiguous_frames = model_saturate(row.ambiguous_frames, pass.ambiguous);
        next.class_constellation = pass.verdict_constellation;
        if (!pass.ambiguous) next.winner_found = 1'b1;
      end
    end
    if (pass.drain || pass.strobe) begin
      next.constellation = pass.constellation;
      next.hold_filled   = pass.hold_filled;
      if (pass.beat) next.phase_lock = pass.phase_lock;
    end
    return next;
  endfunction

  function automatic event_bits_t model_events(input pass_t pass);
    event_bits_t raised = '0;
    if (!pass.drain && pass.strobe) begin
      raised[0] = pass.lock_acquired;
      raised[1] = pass.lock_lost;
      raised[2] = pass.phase_event && pass.phase_lost;
      raised[3] = pass.slip;
      raised[4] = pass.verdict && pass.change;
      raised[5] = pass.verdict && pass.ambiguous;
      raised[6] = pass.correction;
      raised[7] = pass.clamp;
    end
    return raised;
  endfunction

  // Draw a pass
  function automatic pass_t random_pass(input channel_t channel, input bit drain,
                                        input bit event_heavy);
    pass_t pass;
    int kind;
    pass.channel = channel;
    pass.drain = drain;
    pass.strobe = event_heavy ? 1'b1 : 1'($urandom_range(1));
    pass.gain = gain_t'($urandom);
    pass.loop_hold = 1'($urandom_range(1));
    pass.error = phase_error_t'($urandom);
    if (event_heavy) begin
      pass.loop_hold = 1'b1;
      pass.error = phase_error_t'($urandom_range(511));
      if (channel[0]) pass.error = -pass.error;
    end
    pass.freq = 32'($signed(FREQ_INTEGRATOR_WIDTH'($urandom)));
    pass.frame_lock = 1'($urandom_range(1));
    pass.rotation = 3'($urandom);
    pass.lock_acquired = 1'b0;
    pass.lock_lost = 1'b0;
    kind = $urandom_range(9);
    if (event_heavy || kind == 0) begin
      pass.lock_lost  = 1'b1;
      pass.frame_lock = 1'b0;
    end else if (kind == 1) begin
      pass.lock_acquired = 1'b1;
      pass.frame_lock = 1'b1;
    end
    // Alternate a heavy channel's slips and corrections, which never come together
    pass.slip = event_heavy ? 1'((cycle / MIN_SPACING) % 2 == 0) : chance(10);
    pass.correction = event_heavy ? !pass.slip : !pass.slip && chance(10);
    pass.verdict = event_heavy ? 1'b1 : chance(15);
    kind = $urandom_range(2);
    pass.change = kind == 0;
    pass.ambiguous = kind == 1;
    if (event_heavy) begin
      pass.change = cycle % 2 == 0;
      pass.ambiguous = cycle % 2 == 1;
    end
    pass.verdict_constellation = constellation_e'($urandom_range(3));
    pass.phase_event = chance(15);
    pass.phase_lost = 1'($urandom_range(1));
    pass.noise = 16'($urandom_range(16'h7FFF));
    pass.llr_scale = llr_scale_t'($urandom);
    pass.constellation = constellation_e'($urandom_range(3));
    pass.hold_filled = 1'($urandom_range(1));
    pass.beat = chance(75);
    pass.phase_lock = 1'($urandom_range(1));
    pass.coeff = iq_coeff_t'($urandom);
    pass.clamp = event_heavy ? 1'(cycle % 3 == 0) : chance(10);
    return pass;
  endfunction

  // Pick the channel that issues in this cycle, if any
  function automatic int pick_channel();
    int channel;
    case (traffic)
      TRAFFIC_ROUND_ROBIN: channel = cycle % NUM_CHANNELS;
      TRAFFIC_QUAD, TRAFFIC_EVENTS: channel = quad_base + cycle % MIN_SPACING;
      TRAFFIC_RANDOM: begin
        if (!chance(85)) return -1;
        channel = $urandom_range(NUM_CHANNELS - 1);
        if (chance(50)) channel = channel % 6;
      end
      default: return -1;
    endcase
    if (cycle - last_issue[channel] < MIN_SPACING) return -1;
    return channel;
  endfunction

  // Plan clears and reads around the update of a new pass
  function automatic void plan_around(input int issue, input channel_t channel);
    int read_cycle;
    int clear_cycle;
    if (chance(clear_percent)) begin
      clear_cycle = issue + RETIRE_OFFSET + $urandom_range(4) - 1;
      if (chance(50)) begin
        if (!planned_mirror.exists(clear_cycle)) begin
          planned_mirror[clear_cycle] = 1'b1;
          planned_mirror_channel[clear_cycle] = channel;
        end
      end else if (!planned_scurve.exists(clear_cycle)) begin
        planned_scurve[clear_cycle] = 1'b1;
        planned_scurve_channel[clear_cycle] = channel;
      end
    end
    if (chance(read_percent)) begin
      read_cycle = issue + RETIRE_OFFSET + $urandom_range(4);
      if (chance(50)) read_cycle = issue + WRITE_OFFSET;
      if (!planned_read.exists(read_cycle)) begin
        planned_read[read_cycle] = 1'b1;
        planned_read_channel[read_cycle] = channel;
      end
    end
  endfunction

  // Drive the reports that fall into this cycle
  task automatic drive_reports();
    pass_t pass;
    int issue;
    agc_regs_status <= '{valid: 1'b0, channel: channel_t'($urandom), gain: gain_t'($urandom)};
    timing_regs_status <= '{valid: 1'b0, channel: channel_t'($urandom), strobe: 1'($urandom)};
    derotator_regs_status <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        coeff: iq_coeff_t'($urandom),
        clamp: 1'b1
    };
    phase_regs_status <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        loop_hold: 1'b1,
        error: phase_error_t'($urandom),
        freq: '0
    };
    frame_regs_status <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        frame_lock: 1'b1,
        rotation: 3'($urandom),
        lock_acquired: 1'b1,
        lock_lost: 1'b1,
        slip: 1'b1,
        correction: 1'b1
    };
    frame_regs_class_event <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        change: 1'b1,
        ambiguous: 1'b1,
        constellation: CONST_64QAM
    };
    phase_regs_lock <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        acquired: 1'b1,
        lost: 1'b1
    };
    snr_regs_status <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        noise: '0,
        llr_scale: llr_scale_t'($urandom)
    };
    output_regs_status <= '{
        valid: 1'b0,
        channel: channel_t'($urandom),
        constellation: CONST_64QAM,
        hold_filled: 1'b1
    };
    egress_regs_retire_valid <= 1'b0;
    egress_regs_retire_channel <= channel_t'($urandom);
    egress_regs_retire_phase_lock <= 1'($urandom);

    issue = cycle - AGC_OFFSET;
    if (passes.exists(issue) && !passes[issue].drain) begin
      pass = passes[issue];
      agc_regs_status <= '{valid: 1'b1, channel: pass.channel, gain: pass.gain};
    end
    issue = cycle - TIMING_OFFSET;
    if (passes.exists(issue) && !passes[issue].drain) begin
      pass = passes[issue];
      timing_regs_status <= '{valid: 1'b1, channel: pass.channel, strobe: pass.strobe};
    end
    issue = cycle - DEROTATOR_OFFSET;
    if (passes.exists(issue) && !passes[issue].drain && passes[issue].strobe) begin
      pass = passes[issue];
      derotator_regs_status <= '{
          valid: 1'b1,
          channel: pass.channel,
          coeff: pass.coeff,
          clamp: pass.clamp
      };
    end
    issue = cycle - SYMBOL_OFFSET;
    if (passes.exists(issue) && !passes[issue].drain && passes[issue].strobe) begin
      pass = passes[issue];
      phase_regs_status <= '{
          valid: 1'b1,
          channel: pass.channel,
          loop_hold: pass.loop_hold,
          error: pass.error,
          freq: pass.freq
      };
      frame_regs_status <= '{
          valid: 1'b1,
          channel: pass.channel,
          frame_lock: pass.frame_lock,
          rotation: pass.rotation,
          lock_acquired: pass.lock_acquired,
          lock_lost: pass.lock_lost,
          slip: pass.slip,
          correction: pass.correction
      };
      if (pass.verdict) begin
        frame_regs_class_event <= '{
            valid: 1'b1,
            channel: pass.channel,
            change: pass.change,
            ambiguous: pass.ambiguous,
            constellation: pass.verdict_constellation
        };
      end
    end
    issue = cycle - LOCK_OFFSET;
    if (passes.exists(
            issue
        ) && !passes[issue].drain && passes[issue].strobe && passes[issue].phase_event) begin
      pass = passes[issue];
      phase_regs_lock <= '{
          valid: 1'b1,
          channel: pass.channel,
          acquired: !pass.phase_lost,
          lost: pass.phase_lost
      };
    end
    issue = cycle - SNR_OFFSET;
    if (passes.exists(issue) && !passes[issue].drain && passes[issue].strobe) begin
      pass = passes[issue];
      snr_regs_status <= '{
          valid: 1'b1,
          channel: pass.channel,
          noise: pass.noise,
          llr_scale: pass.llr_scale
      };
    end
    issue = cycle - OUTPUT_OFFSET;
    if (passes.exists(issue) && (passes[issue].drain || passes[issue].strobe)) begin
      pass = passes[issue];
      output_regs_status <= '{
          valid: 1'b1,
          channel: pass.channel,
          constellation: pass.constellation,
          hold_filled: pass.hold_filled
      };
    end

    // Every retiring pass names its channel, a beat also its phase lock
    issue = cycle - RETIRE_OFFSET;
    if (passes.exists(issue)) begin
      pass = passes[issue];
      egress_regs_retire_channel <= pass.channel;
      if ((pass.drain || pass.strobe) && pass.beat) begin
        egress_regs_retire_valid <= 1'b1;
        egress_regs_retire_phase_lock <= pass.phase_lock;
      end
    end
  endtask

  // Drive the clears and the host read of this cycle
  task automatic drive_host();
    ingress_ctx_clear <= '{valid: 1'b0, channel: channel_t'($urandom)};
    scurve_clear_valid <= 1'b0;
    scurve_clear_channel <= channel_t'($urandom);
    host_read_valid <= 1'b0;
    host_read_channel <= channel_t'($urandom);
    if (planned_mirror.exists(cycle)) begin
      ingress_ctx_clear <= '{valid: 1'b1, channel: planned_mirror_channel[cycle]};
    end else if (traffic != TRAFFIC_IDLE && chance(clear_percent / 4)) begin
      ingress_ctx_clear <= '{valid: 1'b1, channel: channel_t'($urandom)};
    end
    if (planned_scurve.exists(cycle)) begin
      scurve_clear_valid   <= 1'b1;
      scurve_clear_channel <= planned_scurve_channel[cycle];
    end else if (traffic != TRAFFIC_IDLE && chance(clear_percent / 4)) begin
      scurve_clear_valid <= 1'b1;
    end
    if (planned_read.exists(cycle)) begin
      host_read_valid   <= 1'b1;
      host_read_channel <= planned_read_channel[cycle];
    end else if (traffic != TRAFFIC_IDLE && chance(read_percent)) begin
      host_read_valid <= 1'b1;
    end
  endtask

  // Check the outputs of the cycle that ends
  task automatic check_outputs();
    int write_issue;
    write_issue = cycle - WRITE_OFFSET;
    if (passes.exists(write_issue)) begin
      update_t update;
      update = in_flight[write_issue];
      checked_updates++;
      if (status_events_valid !== 1'b1 || status_events_channel !== update.channel) begin
        fail($sformatf(
             "update of channel %0d not signalled (valid %b, channel %0d)",
             update.channel,
             status_events_valid,
             status_events_channel
             ));
      end else if (status_events_raised !== update.raised) begin
        fail($sformatf(
             "channel %0d raised %b, expected %b",
             update.channel,
             status_events_raised,
             update.raised
             ));
      end else if (update.raised[7]) begin
        clamps_raised++;
      end
    end else if (status_events_valid !== 1'b0 || status_events_raised !== '0) begin
      fail($sformatf(
           "events without an update (valid %b, raised %b)",
           status_events_valid,
           status_events_raised
           ));
    end
    if (read_expected) begin
      checked_reads++;
      if (status_host_read_data !== read_expected_row) begin
        fail($sformatf(
             "host read of channel %0d returned %h, expected %h",
             read_expected_channel,
             status_host_read_data,
             read_expected_row
             ));
      end
    end
  endtask

  // Advance the model over the cycle that ends
  task automatic model_cycle();
    int read_issue;
    int write_issue;
    bit mirror_set;
    bit scurve_set;

    // Host read of this cycle, against the row and clears as they are in it
    read_expected = host_read_valid;
    if (host_read_valid) begin
      read_expected_channel = host_read_channel;
      read_expected_row = model_row[host_read_channel];
      if (model_mirror_clear[host_read_channel]) begin
        read_expected_row = model_zero_mirror(read_expected_row);
      end
      if (model_scurve_clear[host_read_channel]) begin
        read_expected_row = model_zero_scurve(read_expected_row);
      end
      if (passes.exists(
              cycle - WRITE_OFFSET
          ) && passes[cycle-WRITE_OFFSET].channel == host_read_channel) begin
        reads_on_write++;
      end
    end

    // Update that reads in this cycle
    read_issue = cycle - RETIRE_OFFSET;
    if (passes.exists(read_issue)) begin
      update_t update;
      status_row_t stored;
      pass_t pass;
      pass = passes[read_issue];
      stored = model_row[pass.channel];
      update.channel = pass.channel;
      update.mirror_seen = model_mirror_clear[pass.channel];
      update.scurve_seen = model_scurve_clear[pass.channel];
      update.mirror_killed = 1'b0;
      update.scurve_killed = 1'b0;
      if (update.mirror_seen) stored = model_zero_mirror(stored);
      if (update.scurve_seen) stored = model_zero_scurve(stored);
      update.row = model_apply(stored, pass);
      update.raised = model_events(pass);
      in_flight[read_issue] = update;
    end

    // Sets of this cycle take effect at its end and cancel the release of updates in flight
    mirror_set = ingress_ctx_clear.valid;
    scurve_set = scurve_clear_valid;
    foreach (in_flight[issue]) begin
      if (mirror_set && in_flight[issue].channel == ingress_ctx_clear.channel) begin
        in_flight[issue].mirror_killed = 1'b1;
        if (in_flight[issue].mirror_seen) clears_in_flight++;
      end
      if (scurve_set && in_flight[issue].channel == scurve_clear_channel) begin
        in_flight[issue].scurve_killed = 1'b1;
        if (in_flight[issue].scurve_seen) clears_in_flight++;
      end
    end

    // Write of the update and release of the clears it saw
    write_issue = cycle - WRITE_OFFSET;
    if (in_flight.exists(write_issue)) begin
      update_t update;
      update = in_flight[write_issue];
      model_row[update.channel] = update.row;
      if (update.mirror_seen && !update.mirror_killed) model_mirror_clear[update.channel] = 1'b0;
      if (update.scurve_seen && !update.scurve_killed) model_scurve_clear[update.channel] = 1'b0;
      in_flight.delete(write_issue);
      passes.delete(write_issue);
    end
    if (init_valid) begin
      model_row[init_channel] = '0;
    end
    if (mirror_set) model_mirror_clear[ingress_ctx_clear.channel] = 1'b1;
    if (scurve_set) model_scurve_clear[scurve_clear_channel] = 1'b1;
  endtask

  // Issue a pass in the next cycle and drive its inputs
  task automatic next_cycle();
    int channel;
    channel = pick_channel();
    if (channel >= 0) begin
      bit drain;
      drain = traffic == TRAFFIC_RANDOM && chance(drain_percent);
      passes[cycle] = random_pass(channel_t'(channel), drain, traffic == TRAFFIC_EVENTS);
      last_issue[channel] = cycle;
      plan_around(cycle, channel_t'(channel));
    end
    drive_reports();
    drive_host();
    planned_mirror.delete(cycle);
    planned_scurve.delete(cycle);
    planned_read.delete(cycle);
  endtask

  // Run the model and the stimulus at every edge
  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      check_outputs();
      model_cycle();
      cycle++;
      next_cycle();
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic idle_inputs();
    init_valid <= 1'b0;
    init_channel <= '0;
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
    ingress_ctx_clear <= '0;
    scurve_clear_valid <= 1'b0;
    scurve_clear_channel <= '0;
    host_read_valid <= 1'b0;
    host_read_channel <= '0;
  endtask

  // Reset, then write zero rows one channel per cycle
  task automatic reset_and_sweep();
    @(negedge clk);
    running = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    passes.delete();
    in_flight.delete();
    planned_mirror.delete();
    planned_scurve.delete();
    planned_read.delete();
    foreach (model_row[c]) begin
      model_mirror_clear[c] = 1'b0;
      model_scurve_clear[c] = 1'b0;
      last_issue[c] = cycle - MIN_SPACING;
    end
    read_expected = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      init_valid   <= 1'b1;
      init_channel <= channel_t'(c);
      model_row[c] = '0;
      @(negedge clk);
    end
    init_valid <= 1'b0;
    @(negedge clk);
    running = 1'b1;
  endtask

  // Run one traffic pattern, then let the passes in flight finish
  task automatic run_traffic(input traffic_e pattern, input int cycles, input string label);
    int start_updates;
    start_updates = checked_updates;
    traffic = pattern;
    wait_cycles(cycles);
    traffic = TRAFFIC_IDLE;
    wait_cycles(WRITE_OFFSET + 4);
    $display("tb_regs_status: %s, %0d cycles, %0d updates checked, %0d errors so far", label,
             cycles, checked_updates - start_updates, errors);
  endtask

  // Write a row into both copies through the module's own write port
  channel_t preload_channel;
  status_row_t preload_row;

  task automatic preload(input channel_t channel, input status_row_t row);
    @(negedge clk);
    running = 1'b0;
    idle_inputs();
    force u_dut.status_ram_write_s63 = 1'b1;
    preload_channel = channel;
    preload_row = row;
    force u_dut.status_ram_channel_s63 = preload_channel;
    force u_dut.status_ram_data_s63 = preload_row;
    @(negedge clk);
    release u_dut.status_ram_write_s63;
    release u_dut.status_ram_channel_s63;
    release u_dut.status_ram_data_s63;
    model_row[channel] = row;
    running = 1'b1;
  endtask

  // Read every row from the host side and compare
  task automatic read_all(input string label);
    int start_reads;
    start_reads = checked_reads;
    traffic = TRAFFIC_IDLE;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      planned_read[cycle+1+c] = 1'b1;
      planned_read_channel[cycle+1+c] = channel_t'(c);
    end
    wait_cycles(NUM_CHANNELS + 3);
    $display("tb_regs_status: %s, %0d rows read back", label, checked_reads - start_reads);
  endtask

  // Rows one step below saturation and wrap
  task automatic preload_limits();
    status_row_t row;
    for (int c = 0; c < MIN_SPACING; c++) begin
      row = '0;
      row.symbol_count = 32'hFFFF_FFFF - 32'(c);
      row.slips = 16'hFFFF - 16'(c);
      row.corrections = 16'hFFFF - 16'(c);
      row.lock_losses = 16'hFFFE;
      row.class_changes = 16'hFFFF - 16'(c);
      row.ambiguous_frames = 16'hFFFD;
      row.scurve_sum = (c % 2 == 0) ? 32'h7FFF_FF00 : 32'h8000_0100;
      row.scurve_count = 32'hFFFF_FFFE;
      row.winner_found = 1'b1;
      row.gain = 16'hBEEF;
      preload(channel_t'(c + 8), row);
    end
  endtask

  initial begin
    $display("tb_regs_status: start");
    idle_inputs();
    reset_and_sweep();
    read_all("after the sweep");

    // Sixty-four channels one after the other
    read_percent  = 20;
    clear_percent = 0;
    run_traffic(TRAFFIC_ROUND_ROBIN, 4000, "round robin over 64 channels");

    // Four channels at the closest spacing, near saturation and wrap
    preload_limits();
    read_percent = 30;
    quad_base = 8;
    run_traffic(TRAFFIC_EVENTS, 400, "four channels at 4-cycle spacing with every event");
    read_all("after saturation");
    quad_base = 20;
    clear_percent = 20;
    run_traffic(TRAFFIC_QUAD, 3000, "four channels at 4-cycle spacing with clears");

    // Random channels, drains, clears around updates and reads on writes
    clear_percent = 30;
    read_percent  = 40;
    drain_percent = 5;
    run_traffic(TRAFFIC_RANDOM, 30000, "random traffic with clears and reads");
    read_all("after random traffic");

    // Reset in traffic and sweep again
    traffic = TRAFFIC_RANDOM;
    wait_cycles(500);
    reset_and_sweep();
    read_all("after a reset in traffic");
    run_traffic(TRAFFIC_RANDOM, 5000, "random traffic after the reset");
    read_all("at the end");

    $display("tb_regs_status: %0d updates, %0d host reads (%0d on the write of their row)",
             checked_updates, checked_reads, reads_on_write);
    $display(
        "tb_regs_status: %0d clears met an update in flight, %0d saturated and %0d wrapped steps",
        clears_in_flight, saturated_steps, wrapped_steps);
    $display("tb_regs_status: %0d coefficient clamps raised", clamps_raised);
    if (reads_on_write == 0 || clears_in_flight == 0 || saturated_steps == 0 || wrapped_steps == 0
        || clamps_raised == 0)
    begin
      fail("a targeted case was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $error("tb_regs_status: %0d errors", errors);
    end
    $finish;
  end

endmodule
