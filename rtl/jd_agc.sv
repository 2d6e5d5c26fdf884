// Gain control
module jd_agc
  import jd_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic           clk,
    input  logic           rst_n,
    input  issue_pass_t    ingress_agc_pass_s0,
    output gained_pass_t   agc_timing_pass_s6,
    output agc_status_t    agc_regs_status_s6,
    input  power_measure_t snr_agc_power_p0,
    input  channel_clear_t ingress_ctx_clear
);

  logic                                      gain_bank_read_s0;
  channel_t                                  gain_bank_read_channel_s0;
  agc_gain_ctx_t                             gain_bank_read_data_s1;
  logic                                      gain_bank_write_s2;
  channel_t                                  gain_bank_write_channel_s2;
  agc_gain_ctx_t                             gain_bank_write_data_s2;
  logic                                      slot_read_s0;
  channel_t                                  slot_read_channel_s0;
  logic           [AGC_SLOT_COUNT_WIDTH-1:0] slot_read_count_s0;
  logic                                      slot_due_s1;
  agc_slot_step_t                            slot_step_s1;
  logic                                      power_bank_read_p0;
  channel_t                                  power_bank_read_channel_p0;
  agc_power_ctx_t                            power_bank_read_data_p1;
  logic                                      power_bank_write_p5;
  channel_t                                  power_bank_write_channel_p5;
  agc_power_ctx_t                            power_bank_write_data_p5;
  logic                                      slot_write_p5;
  channel_t                                  slot_write_channel_p5;
  agc_slot_step_t                            slot_write_step_p5;
  logic           [AGC_SLOT_COUNT_WIDTH-1:0] slot_write_apply_count_p5;

  // Sample side
  jd_agc_sample u_sample (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ingress_agc_pass_s0      (ingress_agc_pass_s0),
      .agc_bank_read_s0         (gain_bank_read_s0),
      .agc_bank_read_channel_s0 (gain_bank_read_channel_s0),
      .bank_agc_read_data_s1    (gain_bank_read_data_s1),
      .agc_bank_write_s2        (gain_bank_write_s2),
      .agc_bank_write_channel_s2(gain_bank_write_channel_s2),
      .agc_bank_write_data_s2   (gain_bank_write_data_s2),
      .agc_slot_read_s0         (slot_read_s0),
      .agc_slot_read_channel_s0 (slot_read_channel_s0),
      .agc_slot_read_count_s0   (slot_read_count_s0),
      .slot_agc_due_s1          (slot_due_s1),
      .slot_agc_step_s1         (slot_step_s1),
      .agc_timing_pass_s6       (agc_timing_pass_s6),
      .agc_regs_status_s6       (agc_regs_status_s6)
  );

  jd_ctx_bank #(
      .WIDTH       ($bits(agc_gain_ctx_t)),
      .NUM_CHANNELS(CHANNELS)
  ) u_gain_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (gain_bank_read_s0),
      .owner_bank_read_channel (gain_bank_read_channel_s0),
      .bank_owner_read_data    (gain_bank_read_data_s1),
      .owner_bank_write        (gain_bank_write_s2),
      .owner_bank_write_channel(gain_bank_write_channel_s2),
      .owner_bank_write_data   (gain_bank_write_data_s2),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Pending step from the power side
  jd_ctx_slot #(
      .WIDTH       ($bits(agc_slot_step_t)),
      .NUM_CHANNELS(CHANNELS),
      .COUNT_WIDTH (AGC_SLOT_COUNT_WIDTH)
  ) u_step_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .producer_slot_write      (slot_write_p5),
      .producer_slot_channel    (slot_write_channel_p5),
      .producer_slot_value      (slot_write_step_p5),
      .producer_slot_apply_count(slot_write_apply_count_p5),
      .consumer_slot_read       (slot_read_s0),
      .consumer_slot_channel    (slot_read_channel_s0),
      .consumer_slot_count      (slot_read_count_s0),
      .slot_consumer_due        (slot_due_s1),
      .slot_consumer_value      (slot_step_s1),
      .ingress_ctx_clear        (ingress_ctx_clear)
  );

  // Power side
  jd_agc_power u_power (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .snr_agc_power_p0             (snr_agc_power_p0),
      .agc_bank_read_p0             (power_bank_read_p0),
      .agc_bank_read_channel_p0     (power_bank_read_channel_p0),
      .bank_agc_read_data_p1        (power_bank_read_data_p1),
      .agc_bank_write_p5            (power_bank_write_p5),
      .agc_bank_write_channel_p5    (power_bank_write_channel_p5),
      .agc_bank_write_data_p5       (power_bank_write_data_p5),
      .agc_slot_write_p5            (slot_write_p5),
      .agc_slot_write_channel_p5    (slot_write_channel_p5),
      .agc_slot_write_step_p5       (slot_write_step_p5),
      .agc_slot_write_apply_count_p5(slot_write_apply_count_p5)
  );

  jd_ctx_bank #(
      .WIDTH       ($bits(agc_power_ctx_t)),
      .NUM_CHANNELS(CHANNELS)
  ) u_power_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (power_bank_read_p0),
      .owner_bank_read_channel (power_bank_read_channel_p0),
      .bank_owner_read_data    (power_bank_read_data_p1),
      .owner_bank_write        (power_bank_write_p5),
      .owner_bank_write_channel(power_bank_write_channel_p5),
      .owner_bank_write_data   (power_bank_write_data_p5),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

endmodule
