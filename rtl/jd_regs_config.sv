// Shadow and active configuration RAMs
module jd_regs_config
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep
    input logic     init_valid,
    input channel_t init_channel,

    // Host CFG accesses, field 0 to 3 for CFG_MODE to CFG_GAIN
    input  logic                           host_write_valid,
    input  channel_t                       host_write_channel,
    input  logic     [                1:0] host_write_field,
    input  logic     [AXIL_DATA_WIDTH-1:0] host_write_data,
    input  logic     [AXIL_STRB_WIDTH-1:0] host_write_strobe,
    input  logic                           host_read_request,
    input  channel_t                       host_read_channel,
    input  logic     [                1:0] host_read_field,
    output logic                           host_read_grant,
    output logic     [AXIL_DATA_WIDTH-1:0] host_read_data_s1,

    // Channel controls
    input logic [CHANNELS-1:0] enable,
    input logic [CHANNELS-1:0] commit_pending,

    // Ingress
    input  config_read_t                  ingress_regs_config_read,
    output chan_config_t                  regs_ingress_config,
    input  logic           [CHANNELS-1:0] ingress_regs_busy,
    input  channel_clear_t                ingress_ctx_clear,

    // Channel whose shadow row a copy reads in this cycle
    output logic [CHANNELS-1:0] copy_onehot
);

  // A row holds the configuration word itself
  localparam int unsigned ROW_WIDTH = $bits(chan_config_t);
  localparam chan_config_t RESET_ROW = CONFIG_RESET;

  // Place a host word, or a mask in the same layout, in the fields of its register. The
  // reserved bits of each register have no field and drop out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_config_t field_row(input logic [1:0] field,
                                             input logic [AXIL_DATA_WIDTH-1:0] word);
    chan_config_t configuration;
    configuration = '0;
    case (field)
      2'd0: begin
        configuration.constellation_mode = constellation_mode_e'(word[2:0]);
        configuration.detector = detector_e'(word[6:4]);
        configuration.hierarchical = word[8];
        configuration.frame_miss_limit = word[11:9];
        configuration.freq_blocks_log2 = word[13:12];
        configuration.gain_freeze = word[16];
        configuration.iq_enable = word[20];
        configuration.iq_hold = word[21];
        configuration.iq_rate = word[23:22];
      end
      2'd1: begin
        configuration.phase_alpha = word[7:0];
        configuration.phase_beta  = word[15:8];
      end
      2'd2: begin
        configuration.timing_alpha = word[7:0];
        configuration.timing_beta  = word[15:8];
      end
      default: begin
        configuration.gain_initial = word[15:0];
        configuration.gain_target = word[23:16];
        configuration.gain_block_code = word[26:24];
      end
    endcase
    return configuration;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Give the register image of one field
  function automatic logic [AXIL_DATA_WIDTH-1:0] field_word(input logic [1:0] field,
                                                            input chan_config_t configuration);
    logic [AXIL_DATA_WIDTH-1:0] word;
    word = '0;
    case (field)
      2'd0: begin
        word[2:0] = configuration.constellation_mode;
        word[6:4] = configuration.detector;
        word[8] = configuration.hierarchical;
        word[11:9] = configuration.frame_miss_limit;
        word[13:12] = configuration.freq_blocks_log2;
        word[16] = configuration.gain_freeze;
        word[20] = configuration.iq_enable;
        word[21] = configuration.iq_hold;
        word[23:22] = configuration.iq_rate;
      end
      2'd1: word[15:0] = {configuration.phase_beta, configuration.phase_alpha};
      2'd2: word[15:0] = {configuration.timing_beta, configuration.timing_alpha};
      default: begin
        word[26:0] = {
          configuration.gain_block_code, configuration.gain_target, configuration.gain_initial
        };
      end
    endcase
    return word;
  endfunction

  // Keep the lowest set bit, with a prefix OR of the bits below each bit
  function automatic logic [CHANNELS-1:0] lowest_onehot(input logic [CHANNELS-1:0] candidates);
    logic [CHANNELS-1:0] below;
    below = candidates << 1;
    for (int unsigned shift = 1; shift < CHANNELS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return candidates & ~below;
  endfunction

  function automatic channel_t channel_of(input logic [CHANNELS-1:0] onehot);
    channel_t channel;
    channel = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (onehot[c]) begin
        channel = channel | channel_t'(c);
      end
    end
    return channel;
  endfunction

  logic                               issue_copy;
  logic                               clear_copy;
  logic                               engine_copy;
  logic         [       CHANNELS-1:0] engine_candidates;
  logic         [       CHANNELS-1:0] engine_onehot;
  logic                               copy_valid;
  channel_t                           copy_channel;
  channel_t                           engine_channel;
  logic         [AXIL_DATA_WIDTH-1:0] host_write_bits;

  logic                               shadow_read_enable;
  channel_t                           shadow_read_address;
  chan_config_t                       shadow_read_data;
  logic                               shadow_write_enable;
  channel_t                           shadow_write_address;
  chan_config_t                       shadow_write_data;
  chan_config_t                       shadow_write_mask;

  logic                               active_read_enable;
  chan_config_t                       active_read_data;
  logic                               active_write_enable;
  channel_t                           active_write_address;
  chan_config_t                       active_write_data;

  logic                               copy_s1;
  channel_t                           copy_channel_s1;
  logic                               issue_copy_s1;
  logic         [                1:0] host_read_field_s1;

  // Share the shadow read port: issue copy, clear copy, engine copy, host read
  assign issue_copy = ingress_regs_config_read.valid && ingress_regs_config_read.copy;
  assign clear_copy = ingress_ctx_clear.valid && commit_pending[ingress_ctx_clear.channel]
      && !issue_copy;
  assign engine_candidates = commit_pending & ~enable & ~ingress_regs_busy;
  assign engine_onehot = lowest_onehot(engine_candidates);
  assign engine_channel = channel_of(engine_onehot);
  assign engine_copy = |engine_candidates && !issue_copy && !clear_copy;
  assign host_read_grant = host_read_request && !issue_copy && !clear_copy && !engine_copy;

  assign copy_valid = issue_copy || clear_copy || engine_copy;
  always_comb begin
    if (issue_copy) begin
      copy_channel = ingress_regs_config_read.channel;
      copy_onehot  = CHANNELS'(1) << ingress_regs_config_read.channel;
    end else if (clear_copy) begin
      copy_channel = ingress_ctx_clear.channel;
      copy_onehot  = CHANNELS'(1) << ingress_ctx_clear.channel;
    end else begin
      copy_channel = engine_channel;
      copy_onehot  = engine_onehot;
    end
  end

  assign shadow_read_enable = copy_valid || host_read_grant;
  assign shadow_read_address = copy_valid ? copy_channel : host_read_channel;

  // Write the host's bytes of one field, or a reset row during the sweep
  assign host_write_bits = {
    {8{host_write_strobe[3]}},
    {8{host_write_strobe[2]}},
    {8{host_write_strobe[1]}},
    {8{host_write_strobe[0]}}
  };
  assign shadow_write_enable = init_valid || host_write_valid;
  assign shadow_write_address = init_valid ? init_channel : host_write_channel;
  assign shadow_write_data = init_valid ? RESET_ROW : field_row(host_write_field, host_write_data);
  assign shadow_write_mask = init_valid ? '1 : field_row(host_write_field, host_write_bits);

  jd_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(CHANNELS)
  ) u_shadow (
      .clk          (clk),
      .read_enable  (shadow_read_enable),
      .read_address (shadow_read_address),
      .read_data    (shadow_read_data),
      .write_enable (shadow_write_enable),
      .write_address(shadow_write_address),
      .write_data   (shadow_write_data),
      .write_mask   (shadow_write_mask)
  );

  // Track the shadow word's user into the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_s1 <= 1'b0;
      copy_channel_s1 <= '0;
      issue_copy_s1 <= 1'b0;
      host_read_field_s1 <= '0;
    end else begin
      copy_s1 <= copy_valid;
      issue_copy_s1 <= issue_copy;
      if (copy_valid) begin
        copy_channel_s1 <= copy_channel;
      end
      if (host_read_grant) begin
        host_read_field_s1 <= host_read_field;
      end
    end
  end

  // Read the active row at issue, write it with a copied shadow row
  assign active_read_enable = ingress_regs_config_read.valid && !ingress_regs_config_read.copy;
  assign active_write_enable = init_valid || copy_s1;
  assign active_write_address = init_valid ? init_channel : copy_channel_s1;
  assign active_write_data = init_valid ? RESET_ROW : shadow_read_data;

  jd_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(CHANNELS)
  ) u_active (
      .clk          (clk),
      .read_enable  (active_read_enable),
      .read_address (ingress_regs_config_read.channel),
      .read_data    (active_read_data),
      .write_enable (active_write_enable),
      .write_address(active_write_address),
      .write_data   (active_write_data),
      .write_mask   ('1)
  );

  // Answer the issue read and the host read
  assign regs_ingress_config = issue_copy_s1 ? shadow_read_data : active_read_data;
  assign host_read_data_s1   = field_word(host_read_field_s1, shadow_read_data);

endmodule
