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

    // Channel controls and configuration toward the ingress
    output logic                          regs_ingress_ready,
    output logic           [CHANNELS-1:0] regs_ingress_enable,
    output logic           [CHANNELS-1:0] regs_ingress_loop_hold,
    output logic           [CHANNELS-1:0] regs_ingress_commit_pending,
    output logic           [CHANNELS-1:0] regs_ingress_restart_busy,
    output logic           [CHANNELS-1:0] regs_ingress_drain_busy,
    input  config_read_t                  ingress_regs_config_read,
    output chan_config_t                  regs_ingress_config,
    input  logic           [CHANNELS-1:0] ingress_regs_busy,
    input  logic                          ingress_regs_drain_done_valid,
    input  channel_t                      ingress_regs_drain_done_channel,
    input  logic                          ingress_regs_sample_accepted,
    input  logic                          ingress_regs_sample_discarded,
    input  channel_clear_t                ingress_ctx_clear,

    // Status from the units
    input agc_status_t       agc_regs_status,
    input timing_status_t    timing_regs_status,
    input phase_status_t     phase_regs_status,
    input frame_status_t     frame_regs_status,
    input snr_status_t       snr_regs_status,
    input output_status_t    output_regs_status,
    input class_event_t      frame_regs_class_event,
    input lock_event_t       phase_regs_lock,
    input derotator_status_t derotator_regs_status,

    // Retired beats and output count from the egress
    input logic     egress_regs_retire_valid,
    input channel_t egress_regs_retire_channel,
    input logic     egress_regs_retire_phase_lock,
    input logic     egress_regs_beat_sent
);

  localparam logic [31:0] BLOCK_ID = 32'h4A44_0300;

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

  // CORRECTION_COUNT of channel c is global word 0x040 + c
  localparam logic [3:0] GLOBAL_CORRECTION_PAGE = 4'h1;

  // IQ_COEFF of channel c is word c of the coefficient block at 0x2000
  localparam logic [1:0] BLOCK_GLOBAL = 2'd0;
  localparam logic [1:0] BLOCK_CHANNEL = 2'd1;
  localparam logic [1:0] BLOCK_COEFFICIENT = 2'd2;
  localparam logic [3:0] COEFFICIENT_PAGE = 4'h0;
  localparam int unsigned COEFFICIENT_HALF_WIDTH = AXIL_DATA_WIDTH / 2;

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
    logic            global_block;
    logic            channel_block;
    logic [9:0]      word;
    channel_t        channel;
    channel_offset_e offset;
    logic            mapped;
    logic            config_word;
    logic            status_word;
    logic            correction_word;
    logic            coefficient_word;
  } decoded_address_t;

  // Decode a byte address. The two low address bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decoded_address_t decode(input logic [AXIL_ADDR_WIDTH-1:0] address);
    decoded_address_t decoded;
    decoded.global_block = address[13:12] == BLOCK_GLOBAL;
    decoded.channel_block = address[13:12] == BLOCK_CHANNEL;
    decoded.word = address[11:2];
    decoded.correction_word = decoded.global_block && address[11:8] == GLOBAL_CORRECTION_PAGE
        && 32'(address[7:2]) < CHANNELS;
    decoded.coefficient_word = address[13:12] == BLOCK_COEFFICIENT
        && address[11:8] == COEFFICIENT_PAGE && 32'(address[7:2]) < CHANNELS;
    decoded.channel = decoded.channel_block ? address[11:6] : address[7:2];
    decoded.offset = channel_offset_e'(address[5:2]);
    if (decoded.global_block) begin
      decoded.mapped = decoded.correction_word || decoded.word inside {GLOBAL_ID,
          GLOBAL_CAPABILITY, GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE, GLOBAL_IRQ_CHANNEL_LO,
          GLOBAL_IRQ_CHANNEL_HI, GLOBAL_DISCARD_COUNT, GLOBAL_INPUT_COUNT, GLOBAL_OUTPUT_COUNT};
    end else begin
      decoded.mapped = decoded.coefficient_word
          || (decoded.channel_block && 32'(decoded.channel) < CHANNELS);
    end
    decoded.config_word = decoded.mapped && decoded.channel_block
        && decoded.offset inside {CHANNEL_CFG_MODE, CHANNEL_CFG_PHASE_LOOP,
                                  CHANNEL_CFG_TIMING_LOOP, CHANNEL_CFG_GAIN};
    decoded.status_word = decoded.correction_word || decoded.coefficient_word
        || (decoded.mapped && decoded.channel_block
        && decoded.offset inside {[CHANNEL_SCURVE_SUM : CHANNEL_LOCK_COUNT]});
    return decoded;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep
  logic                                   sweep_active;
  channel_t                               sweep_channel;
  logic                                   sweep_done;
  logic                                   ports_open;

  // Host accesses
  logic                                   write_perform;
  logic             [AXIL_ADDR_WIDTH-1:0] write_address;
  logic             [AXIL_DATA_WIDTH-1:0] write_data;
  logic             [AXIL_STRB_WIDTH-1:0] write_strobe;
  decoded_address_t                       write_decoded;
  logic                                   write_global;
  logic             [       CHANNELS-1:0] write_channel_hit;
  logic                                   write_config;
  logic                                   read_pending;
  logic             [AXIL_ADDR_WIDTH-1:0] read_address;
  decoded_address_t                       read_decoded;
  logic                                   read_perform;
  logic                                   config_read_grant;
  logic             [AXIL_DATA_WIDTH-1:0] config_read_data_s1;
  logic             [AXIL_DATA_WIDTH-1:0] read_flop_word;
  logic             [AXIL_DATA_WIDTH-1:0] read_flop_word_s1;
  logic                                   read_status_s1;
  logic                                   read_config_s1;
  logic                                   read_correction_s1;
  logic                                   read_coefficient_s1;
  channel_offset_e                        read_offset_s1;
  logic             [AXIL_DATA_WIDTH-1:0] read_status_word_s1;
  logic             [AXIL_DATA_WIDTH-1:0] read_word_s1;

  // Channel controls and events
  logic             [       CHANNELS-1:0] enable;
  logic             [       CHANNELS-1:0] loop_hold;
  logic             [       CHANNELS-1:0] commit_pending;
  logic             [       CHANNELS-1:0] restart_busy;
  logic             [       CHANNELS-1:0] drain_busy;
  logic             [       CHANNELS-1:0] ctrl_written;
  logic             [AXIL_DATA_WIDTH-1:0] ctrl_word;
  logic             [       CHANNELS-1:0] copy_onehot;
  event_bits_t      [       CHANNELS-1:0] event_flags;
  event_bits_t      [       CHANNELS-1:0] event_mask;
  logic                                   scurve_clear_valid;
  logic                                   status_events_valid;
  channel_t                               status_events_channel;
  event_bits_t                            status_events_raised;
  status_row_t                            status_host_read_data;

  // Global state
  logic                                   irq_enable;
  logic             [               31:0] discard_count;
  logic             [               31:0] input_count;
  logic             [               31:0] output_count;
  logic             [       CHANNELS-1:0] irq_channels;
  logic                                   irq_pending;

  // Protection types and the status flags of a write are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   unused_inputs;
  assign unused_inputs = ^{
    host_dmd_awprot,
    host_dmd_arprot,
    write_decoded.status_word,
    write_decoded.correction_word,
    write_decoded.coefficient_word
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep the RAMs once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_channel <= '0;
      sweep_done <= 1'b0;
      ports_open <= 1'b0;
    end else begin
      if (sweep_active) begin
        sweep_channel <= sweep_channel + 1'b1;
        if (32'(sweep_channel) == CHANNELS - 1) begin
          sweep_active <= 1'b0;
          sweep_done   <= 1'b1;
        end
      end
      ports_open <= ctx_regs_ready && (sweep_done
          || (sweep_active && 32'(sweep_channel) == CHANNELS - 1));
    end
  end

  assign regs_ingress_ready = sweep_done;

  // Host port
  jd_regs_axil u_axil (
      .clk             (clk),
      .rst_n           (rst_n),
      .ports_open      (ports_open),
      .host_dmd_awaddr (host_dmd_awaddr),
      .host_dmd_awvalid(host_dmd_awvalid),
      .dmd_host_awready(dmd_host_awready),
      .host_dmd_wdata  (host_dmd_wdata),
      .host_dmd_wstrb  (host_dmd_wstrb),
      .host_dmd_wvalid (host_dmd_wvalid),
      .dmd_host_wready (dmd_host_wready),
      .dmd_host_bresp  (dmd_host_bresp),
      .dmd_host_bvalid (dmd_host_bvalid),
      .host_dmd_bready (host_dmd_bready),
      .host_dmd_araddr (host_dmd_araddr),
      .host_dmd_arvalid(host_dmd_arvalid),
      .dmd_host_arready(dmd_host_arready),
      .dmd_host_rdata  (dmd_host_rdata),
      .dmd_host_rresp  (dmd_host_rresp),
      .dmd_host_rvalid (dmd_host_rvalid),
      .host_dmd_rready (host_dmd_rready),
      .write_perform   (write_perform),
      .write_address   (write_address),
      .write_data      (write_data),
      .write_strobe    (write_strobe),
      .write_error     (!write_decoded.mapped),
      .read_pending    (read_pending),
      .read_address    (read_address),
      .read_perform    (read_perform),
      .read_error      (!read_decoded.mapped),
      .read_word_s1    (read_word_s1)
  );

  // Decode the write
  assign write_decoded = decode(write_address);
  assign write_global = write_perform && write_decoded.mapped && write_decoded.global_block;
  assign write_config = write_perform && write_decoded.config_word;
  assign ctrl_word = write_data & {{16{1'b0}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}};

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      write_channel_hit[c] = write_perform && write_decoded.mapped && write_decoded.channel_block
          && write_decoded.channel == channel_t'(c);
      ctrl_written[c] = write_channel_hit[c] && write_decoded.offset == CHANNEL_CTRL;
    end
  end

  // Report LOOP_HOLD written from 0 to 1 in the cycle of the write
  assign scurve_clear_valid = ctrl_written[write_decoded.channel] && write_strobe[0]
      && ctrl_word[CTRL_LOOP_HOLD] && !loop_hold[write_decoded.channel];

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
        logic disabled;
        disabled = ctrl_written[c] && write_strobe[0] && enable[c] && !ctrl_word[CTRL_ENABLE];
        if (ctrl_written[c] && write_strobe[0]) begin
          enable[c] <= ctrl_word[CTRL_ENABLE];
          loop_hold[c] <= ctrl_word[CTRL_LOOP_HOLD];
        end

        // Let a new request win over a completion in the same cycle
        if (ctrl_written[c] && ctrl_word[CTRL_COMMIT]) begin
          commit_pending[c] <= 1'b1;
        end else if (copy_onehot[c]) begin
          commit_pending[c] <= 1'b0;
        end
        if (ctrl_written[c] && (ctrl_word[CTRL_RESTART] || disabled)) begin
          restart_busy[c] <= 1'b1;
        end else if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == channel_t'(c)) begin
          restart_busy[c] <= 1'b0;
        end
        if (ctrl_written[c] && (ctrl_word[CTRL_DRAIN] || disabled)) begin
          drain_busy[c] <= 1'b1;
        end else if (ingress_regs_drain_done_valid
            && ingress_regs_drain_done_channel == channel_t'(c)) begin
          drain_busy[c] <= 1'b0;
        end
      end
    end
  end

  // Configuration RAMs
  jd_regs_config #(
      .CHANNELS(CHANNELS)
  ) u_config (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_valid              (sweep_active),
      .init_channel            (sweep_channel),
      .host_write_valid        (write_config),
      .host_write_channel      (write_decoded.channel),
      .host_write_field        (2'(write_decoded.offset - CHANNEL_CFG_MODE)),
      .host_write_data         (write_data),
      .host_write_strobe       (write_strobe),
      .host_read_request       (read_pending && read_decoded.config_word),
      .host_read_channel       (read_decoded.channel),
      .host_read_field         (2'(read_decoded.offset - CHANNEL_CFG_MODE)),
      .host_read_grant         (config_read_grant),
      .host_read_data_s1       (config_read_data_s1),
      .enable                  (enable),
      .commit_pending          (commit_pending),
      .ingress_regs_config_read(ingress_regs_config_read),
      .regs_ingress_config     (regs_ingress_config),
      .ingress_regs_busy       (ingress_regs_busy),
      .ingress_ctx_clear       (ingress_ctx_clear),
      .copy_onehot             (copy_onehot)
  );

  // Status RAM
  jd_regs_status #(
      .CHANNELS(CHANNELS)
  ) u_status (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .init_valid                   (sweep_active),
      .init_channel                 (sweep_channel),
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
      .scurve_clear_channel         (write_decoded.channel),
      .host_read_valid              (read_perform && read_decoded.status_word),
      .host_read_channel            (read_decoded.channel),
      .status_host_read_data        (status_host_read_data),
      .status_events_valid          (status_events_valid),
      .status_events_channel        (status_events_channel),
      .status_events_raised         (status_events_raised)
  );

  // Set events from the updates, then let the host clear them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_flags <= '0;
      event_mask  <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        event_bits_t raised;
        event_bits_t cleared;
        raised  = '0;
        cleared = '0;
        if (status_events_valid && status_events_channel == channel_t'(c)) begin
          raised = status_events_raised;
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
      if (write_global && write_decoded.word == GLOBAL_IRQ_ENABLE && write_strobe[0]) begin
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

  // Perform a read at once, or a CFG read once the shadow read port is free
  assign read_decoded = decode(read_address);
  assign read_perform = read_pending && (!read_decoded.config_word || config_read_grant);

  // Sample the flops in the read cycle
  always_comb begin
    channel_t c;
    c = read_decoded.channel;
    read_flop_word = '0;
    if (read_decoded.mapped && read_decoded.global_block) begin
      case (read_decoded.word)
        GLOBAL_ID: read_flop_word = BLOCK_ID;
        GLOBAL_CAPABILITY: read_flop_word = {16'(HOLD_DEPTH), 8'(LOOP_DELAY), 8'(CHANNELS)};
        GLOBAL_IRQ_STATUS: read_flop_word = 32'(irq_pending);
        GLOBAL_IRQ_ENABLE: read_flop_word = 32'(irq_enable);
        GLOBAL_IRQ_CHANNEL_LO: read_flop_word = 32'(64'(irq_channels));
        GLOBAL_IRQ_CHANNEL_HI: read_flop_word = 32'(64'(irq_channels) >> 32);
        GLOBAL_DISCARD_COUNT: read_flop_word = discard_count;
        GLOBAL_INPUT_COUNT: read_flop_word = input_count;
        GLOBAL_OUTPUT_COUNT: read_flop_word = output_count;
        default: read_flop_word = '0;
      endcase
    end else if (read_decoded.mapped && read_decoded.channel_block) begin
      case (read_decoded.offset)
        CHANNEL_CTRL, CHANNEL_STATUS: begin
          read_flop_word[CTRL_ENABLE] = enable[c];
          read_flop_word[CTRL_LOOP_HOLD] = loop_hold[c] && read_decoded.offset == CHANNEL_CTRL;
          read_flop_word[CTRL_COMMIT] = commit_pending[c];
          read_flop_word[CTRL_RESTART] = restart_busy[c];
          read_flop_word[CTRL_DRAIN] = drain_busy[c];
        end
        CHANNEL_EVENT: read_flop_word = 32'(event_flags[c]);
        CHANNEL_EVENT_MASK: read_flop_word = 32'(event_mask[c]);
        default: read_flop_word = '0;
      endcase
    end
  end

  // Load the read every cycle it waits, which keeps the port grant off these enables. A
  // waiting read holds one address, and only a CFG read waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_flop_word_s1 <= '0;
      read_status_s1 <= 1'b0;
      read_config_s1 <= 1'b0;
      read_correction_s1 <= 1'b0;
      read_coefficient_s1 <= 1'b0;
      read_offset_s1 <= CHANNEL_CTRL;
    end else if (read_pending) begin
      read_flop_word_s1 <= read_flop_word;
      read_status_s1 <= read_decoded.status_word;
      read_config_s1 <= read_decoded.config_word;
      read_correction_s1 <= read_decoded.correction_word;
      read_coefficient_s1 <= read_decoded.coefficient_word;
      read_offset_s1 <= read_decoded.offset;
    end
  end

  // Select the status field in the cycle after the read
  always_comb begin
    status_row_t row;
    row = status_host_read_data;
    read_status_word_s1 = '0;
    case (read_offset_s1)
      CHANNEL_SCURVE_SUM: read_status_word_s1 = row.scurve_sum;
      CHANNEL_SCURVE_COUNT: read_status_word_s1 = row.scurve_count;
      CHANNEL_CLASS_COUNT: read_status_word_s1 = {row.ambiguous_frames, row.class_changes};
      CHANNEL_STATUS: begin
        read_status_word_s1[1] = row.frame_lock;
        read_status_word_s1[2] = row.phase_lock;
        read_status_word_s1[4:3] = row.constellation;
        read_status_word_s1[7:5] = row.rotation;
        read_status_word_s1[11] = row.hold_filled;
        read_status_word_s1[13:12] = row.class_constellation;
        read_status_word_s1[14] = row.winner_found;
      end
      CHANNEL_SNR: read_status_word_s1 = {row.llr_scale, row.noise};
      CHANNEL_FREQ: read_status_word_s1 = row.freq;
      CHANNEL_GAIN: read_status_word_s1 = 32'(row.gain);
      CHANNEL_SYMBOL_COUNT: read_status_word_s1 = row.symbol_count;
      CHANNEL_LOCK_COUNT: read_status_word_s1 = {row.lock_losses, row.slips};
      default: read_status_word_s1 = '0;
    endcase

    // Take the field of a global or coefficient read over the offset's field
    if (read_correction_s1) begin
      read_status_word_s1 = 32'(row.corrections);
    end
    if (read_coefficient_s1) begin
      read_status_word_s1 = {
        COEFFICIENT_HALF_WIDTH'(signed'(row.iq_coeff.q)),
        COEFFICIENT_HALF_WIDTH'(signed'(row.iq_coeff.i))
      };
    end
  end

  always_comb begin
    if (read_config_s1) begin
      read_word_s1 = config_read_data_s1;
    end else if (read_status_s1) begin
      read_word_s1 = read_flop_word_s1 | read_status_word_s1;
    end else begin
      read_word_s1 = read_flop_word_s1;
    end
  end

  // Drive the controls toward the ingress
  assign regs_ingress_enable = enable;
  assign regs_ingress_loop_hold = loop_hold;
  assign regs_ingress_commit_pending = commit_pending;
  assign regs_ingress_restart_busy = restart_busy;
  assign regs_ingress_drain_busy = drain_busy;

endmodule
