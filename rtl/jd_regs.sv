// Control and status registers
module jd_regs
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,
    input logic ctx_regs_ready,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_awaddr,
    input  logic [                2:0] host_dmd_awprot,
    input  logic                       host_dmd_awvalid,
    output logic                       dmd_host_awready,
    input  logic [AXIL_DATA_WIDTH-1:0] host_dmd_wdata,
    input  logic [AXIL_STRB_WIDTH-1:0] host_dmd_wstrb,
    input  logic                       host_dmd_wvalid,
    output logic                       dmd_host_wready,
    output logic [                1:0] dmd_host_bresp,
    output logic                       dmd_host_bvalid,
    input  logic                       host_dmd_bready,
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_araddr,
    input  logic [                2:0] host_dmd_arprot,
    input  logic                       host_dmd_arvalid,
    output logic                       dmd_host_arready,
    output logic [AXIL_DATA_WIDTH-1:0] dmd_host_rdata,
    output logic [                1:0] dmd_host_rresp,
    output logic                       dmd_host_rvalid,
    input  logic                       host_dmd_rready,
    output logic                       dmd_host_irq,

    // Channel controls toward the ingress
    output logic           [CHANNELS-1:0] regs_ingress_enable,
    output logic           [CHANNELS-1:0] regs_ingress_loop_hold,
    output logic           [CHANNELS-1:0] regs_ingress_commit_pending,
    output logic           [CHANNELS-1:0] regs_ingress_restart_busy,
    output logic           [CHANNELS-1:0] regs_ingress_drain_busy,
    output chan_config_t   [CHANNELS-1:0] regs_ingress_config_active,
    output chan_config_t   [CHANNELS-1:0] regs_ingress_config_shadow,
    input  logic                          ingress_regs_commit_apply_valid,
    input  channel_t                      ingress_regs_commit_apply_channel,
    input  logic                          ingress_regs_drain_done_valid,
    input  channel_t                      ingress_regs_drain_done_channel,
    input  logic                          ingress_regs_sample_accepted,
    input  logic                          ingress_regs_sample_discarded,
    input  channel_clear_t                ingress_ctx_clear,

    // Status from the units
    input agc_status_t    agc_regs_status,
    input timing_status_t timing_regs_status,
    input phase_status_t  phase_regs_status,
    input frame_status_t  frame_regs_status,
    input snr_status_t    snr_regs_status,
    input output_status_t output_regs_status,
    input class_event_t   frame_regs_class_event,
    // Only a lost phase lock raises an event
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_event_t    phase_regs_lock,
    /* verilator lint_on UNUSEDSIGNAL */

    // Retired beats and output count from the egress
    input logic     egress_regs_retire_valid,
    input channel_t egress_regs_retire_channel,
    input logic     egress_regs_retire_phase_lock,
    input logic     egress_regs_beat_sent
);

  localparam logic [31:0] BLOCK_ID = 32'h4A44_0100;
  localparam logic [1:0] RESPONSE_OKAY = 2'b00;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;

  // Word offsets of the global registers
  localparam logic [9:0] GLOBAL_ID = 10'h000;
  localparam logic [9:0] GLOBAL_CAPABILITY = 10'h001;
  localparam logic [9:0] GLOBAL_IRQ_STATUS = 10'h004;
  localparam logic [9:0] GLOBAL_IRQ_ENABLE = 10'h005;
  localparam logic [9:0] GLOBAL_IRQ_CHANNEL_LO = 10'h006;
  localparam logic [9:0] GLOBAL_IRQ_CHANNEL_HI = 10'h007;
  localparam logic [9:0] GLOBAL_DISCARD_COUNT = 10'h008;
  localparam logic [9:0] GLOBAL_INPUT_COUNT = 10'h009;
  localparam logic [9:0] GLOBAL_OUTPUT_COUNT = 10'h00A;

  // Word offsets within a channel block
  typedef enum logic [3:0] {
    CHANNEL_CTRL            = 4'h0,
    CHANNEL_CFG_MODE        = 4'h1,
    CHANNEL_CFG_PHASE_LOOP  = 4'h2,
    CHANNEL_CFG_TIMING_LOOP = 4'h3,
    CHANNEL_CFG_GAIN        = 4'h4,
    CHANNEL_SCURVE_SUM      = 4'h5,
    CHANNEL_SCURVE_COUNT    = 4'h6,
    CHANNEL_CLASS_COUNT     = 4'h7,
    CHANNEL_STATUS          = 4'h8,
    CHANNEL_SNR             = 4'h9,
    CHANNEL_FREQ            = 4'hA,
    CHANNEL_GAIN            = 4'hB,
    CHANNEL_SYMBOL_COUNT    = 4'hC,
    CHANNEL_LOCK_COUNT      = 4'hD,
    CHANNEL_EVENT           = 4'hE,
    CHANNEL_EVENT_MASK      = 4'hF
  } channel_offset_e;

  // CTRL bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_LOOP_HOLD = 1;
  localparam int unsigned CTRL_COMMIT = 8;
  localparam int unsigned CTRL_RESTART = 9;
  localparam int unsigned CTRL_DRAIN = 10;

  typedef struct packed {
    logic [AXIL_ADDR_WIDTH-1:0] address;
    logic                       global_block;
    channel_t                   channel;
    channel_offset_e            offset;
    logic                       mapped;
  } decoded_address_t;

  typedef struct packed {
    logic                         frame_lock;
    logic                         phase_lock;
    constellation_e               constellation;
    logic [ROTATION_WIDTH-1:0]    rotation;
    logic                         hold_filled;
    logic                         winner_found;
    constellation_e               class_constellation;
    logic [NOISE_WIDTH-1:0]       noise;
    llr_scale_t                   llr_scale;
    logic [FREQ_STATUS_WIDTH-1:0] freq;
    gain_t                        gain;
  } mirror_t;

  typedef struct packed {
    logic [31:0]                 symbol_count;
    logic [HALF_COUNT_WIDTH-1:0] slips;
    logic [HALF_COUNT_WIDTH-1:0] lock_losses;
    logic [HALF_COUNT_WIDTH-1:0] class_changes;
    logic [HALF_COUNT_WIDTH-1:0] ambiguous_frames;
    logic [31:0]                 scurve_sum;
    logic [31:0]                 scurve_count;
  } counters_t;

  // Decode a byte address
  function automatic decoded_address_t decode(input logic [AXIL_ADDR_WIDTH-1:0] address);
    decoded_address_t decoded;
    logic [9:0] word;
    decoded.address = address;
    decoded.global_block = address[13:12] == 2'd0;
    decoded.channel = address[11:6];
    decoded.offset = channel_offset_e'(address[5:2]);
    word = address[11:2];
    if (decoded.global_block) begin
      decoded.mapped = word inside {GLOBAL_ID, GLOBAL_CAPABILITY, GLOBAL_IRQ_STATUS,
          GLOBAL_IRQ_ENABLE, GLOBAL_IRQ_CHANNEL_LO, GLOBAL_IRQ_CHANNEL_HI,
          GLOBAL_DISCARD_COUNT, GLOBAL_INPUT_COUNT, GLOBAL_OUTPUT_COUNT};
    end else begin
      decoded.mapped = address[13:12] == 2'd1 && 32'(decoded.channel) < CHANNELS;
    end
    return decoded;
  endfunction

  // Register images of the configuration. Each image takes the whole
  // configuration and uses only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] mode_word(input chan_config_t configuration);
    logic [31:0] word;
    word = '0;
    word[2:0] = configuration.constellation_mode;
    word[6:4] = configuration.detector;
    word[8] = configuration.hierarchical;
    word[11:9] = configuration.frame_miss_limit;
    word[13:12] = configuration.freq_blocks_log2;
    word[16] = configuration.gain_freeze;
    return word;
  endfunction

  function automatic logic [31:0] loop_word(input loop_gain_t alpha, input loop_gain_t beta);
    return {16'd0, beta, alpha};
  endfunction

  function automatic logic [31:0] gain_word(input chan_config_t configuration);
    return {
      5'd0, configuration.gain_block_code, configuration.gain_target, configuration.gain_initial
    };
  endfunction

  // Merge the strobed bytes of a write
  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] data,
                                        input logic [AXIL_STRB_WIDTH-1:0] strobe);
    logic [31:0] word;
    for (int unsigned b = 0; b < AXIL_STRB_WIDTH; b++) begin
      word[8*b+:8] = strobe[b] ? data[8*b+:8] : old_word[8*b+:8];
    end
    return word;
  endfunction

  function automatic chan_config_t write_config(
      input chan_config_t configuration, input channel_offset_e offset, input logic [31:0] data,
      input logic [AXIL_STRB_WIDTH-1:0] strobe);
    chan_config_t updated;
    logic [31:0] word;
    updated = configuration;
    case (offset)
      CHANNEL_CFG_MODE: begin
        word = merge(mode_word(configuration), data, strobe);
        updated.constellation_mode = constellation_mode_e'(word[2:0]);
        updated.detector = detector_e'(word[6:4]);
        updated.hierarchical = word[8];
        updated.frame_miss_limit = word[11:9];
        updated.freq_blocks_log2 = word[13:12];
        updated.gain_freeze = word[16];
      end
      CHANNEL_CFG_PHASE_LOOP: begin
        word = merge(loop_word(configuration.phase_alpha, configuration.phase_beta), data, strobe);
        updated.phase_alpha = word[7:0];
        updated.phase_beta = word[15:8];
      end
      CHANNEL_CFG_TIMING_LOOP: begin
        word =
            merge(loop_word(configuration.timing_alpha, configuration.timing_beta), data, strobe);
        updated.timing_alpha = word[7:0];
        updated.timing_beta = word[15:8];
      end
      CHANNEL_CFG_GAIN: begin
        word = merge(gain_word(configuration), data, strobe);
        updated.gain_initial = word[15:0];
        updated.gain_target = word[23:16];
        updated.gain_block_code = word[26:24];
      end
      default: begin
      end
    endcase
    return updated;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Write channel
  logic                                                     ready;
  logic                                                     write_address_held;
  logic                                                     write_data_held;
  logic             [ AXIL_ADDR_WIDTH-1:0]                  write_address;
  logic             [ AXIL_DATA_WIDTH-1:0]                  write_data;
  logic             [ AXIL_STRB_WIDTH-1:0]                  write_strobe;
  logic                                                     write_perform;
  decoded_address_t                                         write_decoded;
  logic                                                     write_global;
  logic                                                     write_channel_block;
  logic             [        CHANNELS-1:0]                  write_channel_hit;

  // Read channel
  logic                                                     read_address_held;
  logic             [ AXIL_ADDR_WIDTH-1:0]                  read_address;
  logic                                                     read_perform;
  decoded_address_t                                         read_decoded;
  logic             [                31:0]                  read_word;

  // Per-channel state
  logic             [        CHANNELS-1:0]                  enable;
  logic             [        CHANNELS-1:0]                  loop_hold;
  logic             [        CHANNELS-1:0]                  commit_pending;
  logic             [        CHANNELS-1:0]                  restart_busy;
  logic             [        CHANNELS-1:0]                  drain_busy;
  chan_config_t     [        CHANNELS-1:0]                  config_shadow;
  chan_config_t     [        CHANNELS-1:0]                  config_active;
  mirror_t          [        CHANNELS-1:0]                  mirror;
  counters_t        [        CHANNELS-1:0]                  counters;
  logic             [        CHANNELS-1:0][EVENT_WIDTH-1:0] event_flags;
  logic             [        CHANNELS-1:0][EVENT_WIDTH-1:0] event_mask;
  logic             [        CHANNELS-1:0]                  commit_apply;
  logic             [        CHANNELS-1:0]                  clear_hit;

  // Registered status reports
  agc_status_t                                              agc_status_s1;
  timing_status_t                                           timing_status_s1;
  phase_status_t                                            phase_status_s1;
  frame_status_t                                            frame_status_s1;
  snr_status_t                                              snr_status_s1;
  output_status_t                                           output_status_s1;
  class_event_t                                             class_event_s1;
  logic                                                     lock_lost_s1;
  channel_t                                                 lock_channel_s1;
  logic                                                     retire_valid_s1;
  channel_t                                                 retire_channel_s1;
  logic                                                     retire_phase_lock_s1;

  // Shared counter updates
  logic             [                31:0]                  symbol_count_next;
  logic             [HALF_COUNT_WIDTH-1:0]                  slips_next;
  logic             [HALF_COUNT_WIDTH-1:0]                  lock_losses_next;
  logic             [HALF_COUNT_WIDTH-1:0]                  class_changes_next;
  logic             [HALF_COUNT_WIDTH-1:0]                  ambiguous_frames_next;
  logic             [                31:0]                  scurve_sum_next;
  logic             [                31:0]                  scurve_count_next;
  logic             [     EVENT_WIDTH-1:0]                  frame_events;
  logic             [     EVENT_WIDTH-1:0]                  class_events;

  // Global state
  logic                                                     irq_enable;
  logic             [                31:0]                  discard_count;
  logic             [                31:0]                  input_count;
  logic             [                31:0]                  output_count;
  logic             [        CHANNELS-1:0]                  irq_channels;
  logic                                                     irq_pending;

  // Protection types and the address bits above the word are not decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     unused_inputs;
  assign unused_inputs = ^{host_dmd_awprot, host_dmd_arprot, read_decoded.address};
  /* verilator lint_on UNUSEDSIGNAL */

  // Open the ports once the context is ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= ctx_regs_ready;
    end
  end

  // Accept the write address and data independently
  assign dmd_host_awready = ready && !write_address_held && !dmd_host_bvalid;
  assign dmd_host_wready = ready && !write_data_held && !dmd_host_bvalid;
  assign write_perform = write_address_held && write_data_held && !dmd_host_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_held <= 1'b0;
      write_data_held <= 1'b0;
      dmd_host_bvalid <= 1'b0;
      dmd_host_bresp <= RESPONSE_OKAY;
    end else begin
      if (host_dmd_awvalid && dmd_host_awready) begin
        write_address_held <= 1'b1;
      end else if (write_perform) begin
        write_address_held <= 1'b0;
      end
      if (host_dmd_wvalid && dmd_host_wready) begin
        write_data_held <= 1'b1;
      end else if (write_perform) begin
        write_data_held <= 1'b0;
      end
      if (write_perform) begin
        dmd_host_bvalid <= 1'b1;
        dmd_host_bresp  <= write_decoded.mapped ? RESPONSE_OKAY : RESPONSE_SLVERR;
      end else if (host_dmd_bready) begin
        dmd_host_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_dmd_awvalid && dmd_host_awready) begin
      write_address <= host_dmd_awaddr;
    end
    if (host_dmd_wvalid && dmd_host_wready) begin
      write_data   <= host_dmd_wdata;
      write_strobe <= host_dmd_wstrb;
    end
  end

  // Decode the write
  assign write_decoded = decode(write_address);
  assign write_global = write_perform && write_decoded.mapped && write_decoded.global_block;
  assign write_channel_block = write_perform && write_decoded.mapped && !write_decoded.global_block;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      write_channel_hit[c] = write_channel_block && write_decoded.channel == channel_t'(c);
    end
  end

  // Register the status reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_status_s1 <= '0;
      timing_status_s1 <= '0;
      phase_status_s1 <= '0;
      frame_status_s1 <= '0;
      snr_status_s1 <= '0;
      output_status_s1 <= '0;
      class_event_s1 <= '0;
      lock_lost_s1 <= 1'b0;
      lock_channel_s1 <= '0;
      retire_valid_s1 <= 1'b0;
      retire_channel_s1 <= '0;
      retire_phase_lock_s1 <= 1'b0;
    end else begin
      agc_status_s1 <= agc_regs_status;
      timing_status_s1 <= timing_regs_status;
      phase_status_s1 <= phase_regs_status;
      frame_status_s1 <= frame_regs_status;
      snr_status_s1 <= snr_regs_status;
      output_status_s1 <= output_regs_status;
      class_event_s1 <= frame_regs_class_event;
      lock_lost_s1 <= phase_regs_lock.valid && phase_regs_lock.lost;
      lock_channel_s1 <= phase_regs_lock.channel;
      retire_valid_s1 <= egress_regs_retire_valid;
      retire_channel_s1 <= egress_regs_retire_channel;
      retire_phase_lock_s1 <= egress_regs_retire_phase_lock;
    end
  end

  // Decide the commit copies of this cycle
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      clear_hit[c] = ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c);
      commit_apply[c] = commit_pending[c] && (!enable[c] || clear_hit[c]
          || (ingress_regs_commit_apply_valid
              && ingress_regs_commit_apply_channel == channel_t'(c)));
    end
  end

  // Update the channel controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
      loop_hold <= '0;
      commit_pending <= '0;
      restart_busy <= '0;
      drain_busy <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        logic written;
        logic [31:0] ctrl_word;
        written   = write_channel_hit[c] && write_decoded.offset == CHANNEL_CTRL;
        ctrl_word = write_data & {{16{1'b0}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}};
        if (written && write_strobe[0]) begin
          enable[c] <= ctrl_word[CTRL_ENABLE];
          loop_hold[c] <= ctrl_word[CTRL_LOOP_HOLD];
        end

        // Let a new request win over a completion in the same cycle
        if (written && ctrl_word[CTRL_COMMIT]) begin
          commit_pending[c] <= 1'b1;
        end else if (commit_apply[c]) begin
          commit_pending[c] <= 1'b0;
        end
        if (written && (ctrl_word[CTRL_RESTART]
            || (write_strobe[0] && enable[c] && !ctrl_word[CTRL_ENABLE]))) begin
          restart_busy[c] <= 1'b1;
        end else if (clear_hit[c]) begin
          restart_busy[c] <= 1'b0;
        end
        if (written && (ctrl_word[CTRL_DRAIN]
            || (write_strobe[0] && enable[c] && !ctrl_word[CTRL_ENABLE]))) begin
          drain_busy[c] <= 1'b1;
        end else if (ingress_regs_drain_done_valid
            && ingress_regs_drain_done_channel == channel_t'(c)) begin
          drain_busy[c] <= 1'b0;
        end
      end
    end
  end

  // Write the shadow and copy it on a commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        config_shadow[c] <= CONFIG_RESET;
        config_active[c] <= CONFIG_RESET;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (write_channel_hit[c] && write_decoded.offset inside {CHANNEL_CFG_MODE,
            CHANNEL_CFG_PHASE_LOOP, CHANNEL_CFG_TIMING_LOOP, CHANNEL_CFG_GAIN}) begin
          config_shadow[c] <=
              write_config(config_shadow[c], write_decoded.offset, write_data, write_strobe);
        end
        if (commit_apply[c]) begin
          config_active[c] <= config_shadow[c];
        end
      end
    end
  end

  // Collect the events of this cycle
  assign frame_events = {
    2'b00, frame_status_s1.slip, 1'b0, frame_status_s1.lock_lost, frame_status_s1.lock_acquired
  };
  always_comb begin
    class_events = '0;
    class_events[EVENT_CONSTELLATION_CHANGE] = class_event_s1.change;
    class_events[EVENT_AMBIGUITY] = class_event_s1.ambiguous;
  end

  // Update the status mirror
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (clear_hit[c]) begin
          mirror[c] <= '0;
        end else begin
          if (agc_status_s1.valid && agc_status_s1.channel == channel_t'(c)) begin
            mirror[c].gain <= agc_status_s1.gain;
          end
          if (phase_status_s1.valid && phase_status_s1.channel == channel_t'(c)) begin
            mirror[c].freq <= phase_status_s1.freq;
          end
          if (frame_status_s1.valid && frame_status_s1.channel == channel_t'(c)) begin
            mirror[c].frame_lock <= frame_status_s1.frame_lock;
            mirror[c].rotation   <= frame_status_s1.rotation;
          end
          if (snr_status_s1.valid && snr_status_s1.channel == channel_t'(c)) begin
            mirror[c].noise <= snr_status_s1.noise;
            mirror[c].llr_scale <= snr_status_s1.llr_scale;
          end
          if (output_status_s1.valid && output_status_s1.channel == channel_t'(c)) begin
            mirror[c].constellation <= output_status_s1.constellation;
            mirror[c].hold_filled   <= output_status_s1.hold_filled;
          end
          if (class_event_s1.valid && class_event_s1.channel == channel_t'(c)) begin
            mirror[c].winner_found <= mirror[c].winner_found || !class_event_s1.ambiguous;
            mirror[c].class_constellation <= class_event_s1.constellation;
          end
          if (retire_valid_s1 && retire_channel_s1 == channel_t'(c)) begin
            mirror[c].phase_lock <= retire_phase_lock_s1;
          end
        end
      end
    end
  end

  // Compute the counter updates once for the reporting channel
  assign symbol_count_next = counters[timing_status_s1.channel].symbol_count + 1'b1;
  assign slips_next = counters[frame_status_s1.channel].slips
      + HALF_COUNT_WIDTH'(&counters[frame_status_s1.channel].slips == 1'b0);
  assign lock_losses_next = counters[frame_status_s1.channel].lock_losses
      + HALF_COUNT_WIDTH'(&counters[frame_status_s1.channel].lock_losses == 1'b0);
  assign class_changes_next = counters[class_event_s1.channel].class_changes
      + HALF_COUNT_WIDTH'(&counters[class_event_s1.channel].class_changes == 1'b0);
  assign ambiguous_frames_next = counters[class_event_s1.channel].ambiguous_frames
      + HALF_COUNT_WIDTH'(&counters[class_event_s1.channel].ambiguous_frames == 1'b0);
  assign scurve_sum_next = counters[phase_status_s1.channel].scurve_sum
      + 32'(signed'(phase_status_s1.error));
  assign scurve_count_next = counters[phase_status_s1.channel].scurve_count + 1'b1;

  // Update the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        counters[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (timing_status_s1.valid && timing_status_s1.strobe
            && timing_status_s1.channel == channel_t'(c)) begin
          counters[c].symbol_count <= symbol_count_next;
        end
        if (frame_status_s1.valid && frame_status_s1.channel == channel_t'(c)) begin
          if (frame_status_s1.slip) begin
            counters[c].slips <= slips_next;
          end
          if (frame_status_s1.lock_lost) begin
            counters[c].lock_losses <= lock_losses_next;
          end
        end
        if (class_event_s1.valid && class_event_s1.channel == channel_t'(c)) begin
          if (class_event_s1.change) begin
            counters[c].class_changes <= class_changes_next;
          end
          if (class_event_s1.ambiguous) begin
            counters[c].ambiguous_frames <= ambiguous_frames_next;
          end
        end

        // Clear the S-curve sums when LOOP_HOLD is written from 0 to 1
        if (write_channel_hit[c] && write_decoded.offset == CHANNEL_CTRL && write_strobe[0]
            && write_data[CTRL_LOOP_HOLD] && !loop_hold[c]) begin
          counters[c].scurve_sum   <= '0;
          counters[c].scurve_count <= '0;
        end else if (phase_status_s1.valid && phase_status_s1.loop_hold
            && phase_status_s1.channel == channel_t'(c)) begin
          counters[c].scurve_sum   <= scurve_sum_next;
          counters[c].scurve_count <= scurve_count_next;
        end
      end
    end
  end

  // Set events, then let the host clear them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_flags <= '0;
      event_mask  <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        logic [EVENT_WIDTH-1:0] raised;
        logic [EVENT_WIDTH-1:0] cleared;
        raised  = '0;
        cleared = '0;
        if (frame_status_s1.valid && frame_status_s1.channel == channel_t'(c)) begin
          raised = raised | frame_events;
        end
        if (class_event_s1.valid && class_event_s1.channel == channel_t'(c)) begin
          raised = raised | class_events;
        end
        if (lock_lost_s1 && lock_channel_s1 == channel_t'(c)) begin
          raised[EVENT_PHASE_LOCK_LOST] = 1'b1;
        end
        if (write_channel_hit[c] && write_decoded.offset == CHANNEL_EVENT && write_strobe[0]) begin
          cleared = write_data[EVENT_WIDTH-1:0];
        end
        event_flags[c] <= (event_flags[c] & ~cleared) | raised;
        if (write_channel_hit[c] && write_decoded.offset == CHANNEL_EVENT_MASK
            && write_strobe[0]) begin
          event_mask[c] <= write_data[EVENT_WIDTH-1:0];
        end
      end
    end
  end

  // Raise the interrupt from masked events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_channels <= '0;
      dmd_host_irq <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        irq_channels[c] <= |(event_flags[c] & event_mask[c]);
      end
      dmd_host_irq <= irq_enable && irq_pending;
    end
  end

  assign irq_pending = |irq_channels;

  // Update the global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= 1'b0;
      discard_count <= '0;
      input_count <= '0;
      output_count <= '0;
    end else begin
      if (write_global && write_decoded.address[11:2] == GLOBAL_IRQ_ENABLE && write_strobe[0]) begin
        irq_enable <= write_data[0];
      end
      if (ingress_regs_sample_discarded && discard_count != '1) begin
        discard_count <= discard_count + 1'b1;
      end
      if (ingress_regs_sample_accepted) begin
        input_count <= input_count + 1'b1;
      end
      if (egress_regs_beat_sent) begin
        output_count <= output_count + 1'b1;
      end
    end
  end

  // Accept one read at a time
  assign dmd_host_arready = ready && !read_address_held && !dmd_host_rvalid;
  assign read_perform = read_address_held && !dmd_host_rvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_held <= 1'b0;
      dmd_host_rvalid <= 1'b0;
      dmd_host_rresp <= RESPONSE_OKAY;
      dmd_host_rdata <= '0;
    end else begin
      if (host_dmd_arvalid && dmd_host_arready) begin
        read_address_held <= 1'b1;
      end else if (read_perform) begin
        read_address_held <= 1'b0;
      end
      if (read_perform) begin
        dmd_host_rvalid <= 1'b1;
        dmd_host_rresp  <= read_decoded.mapped ? RESPONSE_OKAY : RESPONSE_SLVERR;
        dmd_host_rdata  <= read_word;
      end else if (host_dmd_rready) begin
        dmd_host_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_dmd_arvalid && dmd_host_arready) begin
      read_address <= host_dmd_araddr;
    end
  end

  // Select the read word
  assign read_decoded = decode(read_address);

  always_comb begin
    channel_t c;
    c = (32'(read_decoded.channel) < CHANNELS) ? read_decoded.channel : '0;
    read_word = '0;
    if (!read_decoded.mapped) begin
      read_word = '0;
    end else if (read_decoded.global_block) begin
      case (read_address[11:2])
        GLOBAL_ID: read_word = BLOCK_ID;
        GLOBAL_CAPABILITY: read_word = {16'(HOLD_DEPTH), 8'(LOOP_DELAY), 8'(CHANNELS)};
        GLOBAL_IRQ_STATUS: read_word = 32'(irq_pending);
        GLOBAL_IRQ_ENABLE: read_word = 32'(irq_enable);
        GLOBAL_IRQ_CHANNEL_LO: read_word = 32'(64'(irq_channels));
        GLOBAL_IRQ_CHANNEL_HI: read_word = 32'(64'(irq_channels) >> 32);
        GLOBAL_DISCARD_COUNT: read_word = discard_count;
        GLOBAL_INPUT_COUNT: read_word = input_count;
        GLOBAL_OUTPUT_COUNT: read_word = output_count;
        default: read_word = '0;
      endcase
    end else begin
      case (read_decoded.offset)
        CHANNEL_CTRL: begin
          read_word[CTRL_ENABLE] = enable[c];
          read_word[CTRL_LOOP_HOLD] = loop_hold[c];
          read_word[CTRL_COMMIT] = commit_pending[c];
          read_word[CTRL_RESTART] = restart_busy[c];
          read_word[CTRL_DRAIN] = drain_busy[c];
        end
        CHANNEL_CFG_MODE: read_word = mode_word(config_shadow[c]);
        CHANNEL_CFG_PHASE_LOOP:
        read_word = loop_word(config_shadow[c].phase_alpha, config_shadow[c].phase_beta);
        CHANNEL_CFG_TIMING_LOOP:
        read_word = loop_word(config_shadow[c].timing_alpha, config_shadow[c].timing_beta);
        CHANNEL_CFG_GAIN: read_word = gain_word(config_shadow[c]);
        CHANNEL_SCURVE_SUM: read_word = counters[c].scurve_sum;
        CHANNEL_SCURVE_COUNT: read_word = counters[c].scurve_count;
        CHANNEL_STATUS: begin
          read_word[0] = enable[c];
          read_word[1] = mirror[c].frame_lock;
          read_word[2] = mirror[c].phase_lock;
          read_word[4:3] = mirror[c].constellation;
          read_word[7:5] = mirror[c].rotation;
          read_word[8] = commit_pending[c];
          read_word[9] = restart_busy[c];
          read_word[10] = drain_busy[c];
          read_word[11] = mirror[c].hold_filled;
          read_word[13:12] = mirror[c].class_constellation;
          read_word[14] = mirror[c].winner_found;
        end
        CHANNEL_SNR: read_word = {mirror[c].llr_scale, mirror[c].noise};
        CHANNEL_FREQ: read_word = mirror[c].freq;
        CHANNEL_GAIN: read_word = 32'(mirror[c].gain);
        CHANNEL_SYMBOL_COUNT: read_word = counters[c].symbol_count;
        CHANNEL_LOCK_COUNT: read_word = {counters[c].lock_losses, counters[c].slips};
        CHANNEL_CLASS_COUNT: read_word = {counters[c].ambiguous_frames, counters[c].class_changes};
        CHANNEL_EVENT: read_word = 32'(event_flags[c]);
        CHANNEL_EVENT_MASK: read_word = 32'(event_mask[c]);
        default: read_word = '0;
      endcase
    end
  end

  // Drive the controls toward the ingress
  assign regs_ingress_enable = enable;
  assign regs_ingress_loop_hold = loop_hold;
  assign regs_ingress_commit_pending = commit_pending;
  assign regs_ingress_restart_busy = restart_busy;
  assign regs_ingress_drain_busy = drain_busy;
  assign regs_ingress_config_active = config_active;
  assign regs_ingress_config_shadow = config_shadow;

endmodule
