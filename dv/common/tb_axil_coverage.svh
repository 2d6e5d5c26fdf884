// Host port coverage

// Register classes of the map
localparam int COVER_REG_ID = 0;
localparam int COVER_REG_CAPABILITY = 1;
localparam int COVER_REG_IRQ_STATUS = 2;
localparam int COVER_REG_IRQ_ENABLE = 3;
localparam int COVER_REG_IRQ_CHANNEL_LO = 4;
localparam int COVER_REG_IRQ_CHANNEL_HI = 5;
localparam int COVER_REG_DISCARD_COUNT = 6;
localparam int COVER_REG_INPUT_COUNT = 7;
localparam int COVER_REG_OUTPUT_COUNT = 8;
localparam int COVER_REG_CHANNEL = 9;
localparam int COVER_REG_UNMAPPED = 25;
localparam int COVER_REG_CORRECTION_COUNT = 26;
localparam int COVER_REG_IQ_COEFF = 27;
localparam int COVER_CHANNELS = 64;
localparam int COVER_EVENT_BITS = 8;

// Bus state seen at the port
bit cover_aw_held = 0;
bit cover_w_held = 0;
bit cover_ar_pending = 0;
longint cover_edges = 0;
longint cover_aw_edge;
longint cover_w_edge;
longint cover_ar_edge;
longint cover_rvalid_edge;
logic [13:0] cover_aw_address;
logic [13:0] cover_ar_address;
logic [31:0] cover_w_data;
logic [3:0] cover_w_strobe;

// Configuration written by the host, as the shadow and as last committed
logic [31:0] cover_shadow_mode[COVER_CHANNELS];
logic [31:0] cover_active_mode[COVER_CHANNELS];
logic [31:0] cover_shadow_gain[COVER_CHANNELS];
logic [31:0] cover_active_gain[COVER_CHANNELS];

// Sampled values
int cover_access_register;
bit cover_access_write;
int cover_access_response;
int cover_write_order;
bit cover_overlap;
int cover_read_latency;
bit cover_read_config;
int cover_event_bit;

covergroup cg_host_access;
  cp_register: coverpoint cover_access_register {
    bins id = {COVER_REG_ID};
    bins capability = {COVER_REG_CAPABILITY};
    bins irq_status = {COVER_REG_IRQ_STATUS};
    bins irq_enable = {COVER_REG_IRQ_ENABLE};
    bins irq_channel_lo = {COVER_REG_IRQ_CHANNEL_LO};
    bins irq_channel_hi = {COVER_REG_IRQ_CHANNEL_HI};
    bins discard_count = {COVER_REG_DISCARD_COUNT};
    bins input_count = {COVER_REG_INPUT_COUNT};
    bins output_count = {COVER_REG_OUTPUT_COUNT};
    bins ctrl = {COVER_REG_CHANNEL + 0};
    bins cfg_mode = {COVER_REG_CHANNEL + 1};
    bins cfg_phase_loop = {COVER_REG_CHANNEL + 2};
    bins cfg_timing_loop = {COVER_REG_CHANNEL + 3};
    bins cfg_gain = {COVER_REG_CHANNEL + 4};
    bins scurve_sum = {COVER_REG_CHANNEL + 5};
    bins scurve_count = {COVER_REG_CHANNEL + 6};
    bins class_count = {COVER_REG_CHANNEL + 7};
    bins status = {COVER_REG_CHANNEL + 8};
    bins snr = {COVER_REG_CHANNEL + 9};
    bins freq = {COVER_REG_CHANNEL + 10};
    bins gain = {COVER_REG_CHANNEL + 11};
    bins symbol_count = {COVER_REG_CHANNEL + 12};
    bins lock_count = {COVER_REG_CHANNEL + 13};
    bins event_bits = {COVER_REG_CHANNEL + 14};
    bins event_mask = {COVER_REG_CHANNEL + 15};
    bins correction_count = {COVER_REG_CORRECTION_COUNT};
    bins iq_coeff = {COVER_REG_IQ_COEFF};
    bins unmapped = {COVER_REG_UNMAPPED};
  }
  cp_direction: coverpoint cover_access_write {bins read = {0}; bins write = {1};}
  cp_response: coverpoint cover_access_response {
    bins okay = {0}; bins slverr = {2}; ignore_bins exokay = {1}; ignore_bins decerr = {3};
  }
  x_register_direction: cross cp_register, cp_direction;
  x_response_direction: cross cp_response, cp_direction;
endgroup

covergroup cg_host_collision;
  cp_write_order: coverpoint cover_write_order iff (cover_access_write) {
    bins address_first = {0}; bins data_first = {1}; bins same_cycle = {2};
  }
  cp_read_write_overlap: coverpoint cover_overlap {bins overlap = {1};}
  cp_config_read_latency: coverpoint cover_read_latency iff (!cover_access_write && cover_read_config) {
    bins at_three = {3}; bins behind_copies = {[4 : $]};
  }
endgroup

covergroup cg_event_read;
  cp_event: coverpoint cover_event_bit {
    bins frame_lock_acquired = {0};
    bins frame_lock_lost = {1};
    bins phase_lock_lost = {2};
    bins slip = {3};
    bins constellation_change = {4};
    bins ambiguity = {5};
    bins false_lock_correction = {6};
    bins coefficient_clamp = {7};
  }
endgroup

cg_host_access cover_host_access = new();
cg_host_collision cover_host_collision = new();
cg_event_read cover_event_read = new();

// Class of an address, or unmapped
function automatic int cover_register_of(input logic [13:0] address, output int channel);
  logic [13:0] word;
  word = {address[13:2], 2'b00};
  channel = -1;
  if (word >= 14'h2000 && word < 14'h2100) begin
    channel = int'(word[7:2]);
    return COVER_REG_IQ_COEFF;
  end
  if (word >= 14'h2000) return COVER_REG_UNMAPPED;
  if (word >= 14'h1000) begin
    channel = int'(word[11:6]);
    return COVER_REG_CHANNEL + int'(word[5:2]);
  end
  if (word >= 14'h100 && word < 14'h200) begin
    channel = int'(word[7:2]);
    return COVER_REG_CORRECTION_COUNT;
  end
  case (word)
    14'h000: return COVER_REG_ID;
    14'h004: return COVER_REG_CAPABILITY;
    14'h010: return COVER_REG_IRQ_STATUS;
    14'h014: return COVER_REG_IRQ_ENABLE;
    14'h018: return COVER_REG_IRQ_CHANNEL_LO;
    14'h01C: return COVER_REG_IRQ_CHANNEL_HI;
    14'h020: return COVER_REG_DISCARD_COUNT;
    14'h024: return COVER_REG_INPUT_COUNT;
    14'h028: return COVER_REG_OUTPUT_COUNT;
    default: return COVER_REG_UNMAPPED;
  endcase
endfunction

// Follow the handshakes of every channel of the port
always @(posedge clk) begin
  int channel;
  int register;
  cover_edges++;
  if (!rst_n) begin
    cover_aw_held = 0;
    cover_w_held = 0;
    cover_ar_pending = 0;
    cover_reset_modes();
  end else begin
    cover_overlap = (cover_aw_held || cover_w_held || u_host.awvalid || u_host.wvalid)
        && (cover_ar_pending || u_host.arvalid);
    if (cover_overlap) begin
      cover_access_write = 1;
      cover_write_order  = -1;
      cover_read_config  = 0;
      cover_host_collision.sample();
    end

    // Write response taken
    if (u_host.bvalid && u_host.bready && cover_aw_held && cover_w_held) begin
      register = cover_register_of(cover_aw_address, channel);
      cover_access_register = register;
      cover_access_write = 1;
      cover_access_response = int'(u_host.bresp);
      cover_write_order = cover_aw_edge < cover_w_edge ? 0 : cover_aw_edge > cover_w_edge ? 1 : 2;
      cover_host_access.sample();
      cover_host_collision.sample();
      if (channel >= 0 && u_host.bresp == 2'b00) cover_note_write(channel, register);
      cover_aw_held = 0;
      cover_w_held  = 0;
    end

    // Read data taken
    if (u_host.rvalid && cover_ar_pending && cover_rvalid_edge < 0) cover_rvalid_edge = cover_edges;
    if (u_host.rvalid && u_host.rready && cover_ar_pending) begin
      register = cover_register_of(cover_ar_address, channel);
      cover_access_register = register;
      cover_access_write = 0;
      cover_access_response = int'(u_host.rresp);
      cover_read_latency = int'(cover_rvalid_edge - cover_ar_edge);
      cover_read_config = register >= COVER_REG_CHANNEL + 1 && register <= COVER_REG_CHANNEL + 4;
      cover_host_access.sample();
      cover_host_collision.sample();
      if (register == COVER_REG_CHANNEL + 14 && u_host.rresp == 2'b00) begin
        for (int b = 0; b < COVER_EVENT_BITS; b++) begin
          if (u_host.rdata[b]) begin
            cover_event_bit = b;
            cover_event_read.sample();
          end
        end
      end
      cover_ar_pending = 0;
    end

    // Address and data handshakes
    if (u_host.awvalid && u_host.awready) begin
      cover_aw_held = 1;
      cover_aw_address = u_host.awaddr;
      cover_aw_edge = cover_edges;
    end
    if (u_host.wvalid && u_host.wready) begin
      cover_w_held   = 1;
      cover_w_data   = u_host.wdata;
      cover_w_strobe = u_host.wstrb;
      cover_w_edge   = cover_edges;
    end
    if (u_host.arvalid && u_host.arready) begin
      cover_ar_pending = 1;
      cover_ar_address = u_host.araddr;
      cover_ar_edge = cover_edges;
      cover_rvalid_edge = -1;
    end
  end
end

// Keep the shadow mode and gain and copy them on a COMMIT write
function automatic void cover_note_write(input int channel, input int register);
  if (register == COVER_REG_CHANNEL + 1 && cover_w_strobe == 4'hF)
    cover_shadow_mode[channel] = cover_w_data;
  if (register == COVER_REG_CHANNEL + 4) begin
    for (int b = 0; b < 4; b++) begin
      if (cover_w_strobe[b]) cover_shadow_gain[channel][8*b+:8] = cover_w_data[8*b+:8];
    end
  end
  if (register == COVER_REG_CHANNEL && cover_w_strobe[1] && cover_w_data[8]) begin
    cover_active_mode[channel] = cover_shadow_mode[channel];
    cover_active_gain[channel] = cover_shadow_gain[channel];
  end
endfunction

// Take the reset values of CFG_MODE and CFG_GAIN
function automatic void cover_reset_modes();
  for (int c = 0; c < COVER_CHANNELS; c++) begin
    cover_shadow_mode[c] = 32'h0000_0621;
    cover_active_mode[c] = 32'h0000_0621;
    cover_shadow_gain[c] = 32'h0200_1000;
    cover_active_gain[c] = 32'h0200_1000;
  end
endfunction

initial cover_reset_modes();
