// SNR unit checker
module jd_snr_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  clk,
    input logic                  rst_n,
    input rotated_pass_t         derotator_snr_pass_s10,
    input power_measure_t        snr_agc_power_s13,
    input output_pass_t          snr_hold_pass_s24,
    input snr_status_t           snr_regs_status_s24,
    input logic                  bank_read,
    input channel_t              bank_read_channel,
    input logic                  bank_write,
    input channel_t              bank_write_channel,
    input logic                  error_check_s18,
    input logic signed    [35:0] error_s18
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WARM_CYCLES = SNR_LATENCY + 1;
  localparam int unsigned WRITE_DELAY = 5;
  localparam int unsigned SCALE_LOW = 2050;
  localparam int unsigned SCALE_HIGH = 4088;

  logic symbol_s10;
  logic [$clog2(WARM_CYCLES+1)-1:0] warm_count;
  logic warm;

  assign symbol_s10 = derotator_snr_pass_s10.valid && derotator_snr_pass_s10.strobe
      && !derotator_snr_pass_s10.drain;

  // Count cycles since reset so that $past looks at defined values only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign warm = (warm_count == $bits(warm_count)'(WARM_CYCLES));

  // Delay the input by the unit's latency
  typedef struct packed {
    logic     valid;
    logic     symbol;
    logic     drain;
    logic     strobe;
    logic     blind;
    channel_t channel;
    complex_t value;
  } delayed_t;

  delayed_t delayed[SNR_LATENCY+1];

  assign delayed[0] = '{
          valid: derotator_snr_pass_s10.valid,
          symbol: symbol_s10,
          drain: derotator_snr_pass_s10.drain,
          strobe: derotator_snr_pass_s10.strobe,
          blind: derotator_snr_pass_s10.configuration.constellation_mode == MODE_BLIND,
          channel: derotator_snr_pass_s10.channel,
          value: derotator_snr_pass_s10.symbol
      };

  for (genvar stage = 0; stage < SNR_LATENCY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      delayed[stage+1] <= delayed[stage];
    end
  end

  // Delay the bank reads to their writes
  typedef struct packed {
    logic     read;
    channel_t channel;
  } bank_read_t;

  bank_read_t bank_reads[WRITE_DELAY+1];

  assign bank_reads[0] = '{read: bank_read, channel: bank_read_channel};

  for (genvar stage = 0; stage < WRITE_DELAY; stage++) begin : g_read_delay
    always_ff @(posedge clk) begin
      bank_reads[stage+1] <= bank_reads[stage];
    end
  end

  // Deliver every pass after the unit's latency
  output_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      snr_hold_pass_s24.valid == delayed[SNR_LATENCY].valid
      && (!snr_hold_pass_s24.valid || (snr_hold_pass_s24.channel == delayed[SNR_LATENCY].channel
      && snr_hold_pass_s24.drain == delayed[SNR_LATENCY].drain
      && snr_hold_pass_s24.strobe == delayed[SNR_LATENCY].strobe
      && snr_hold_pass_s24.symbol == delayed[SNR_LATENCY].value)))
  else $error("SNR output pass is not its input pass delayed by %0d", SNR_LATENCY);

  // Carry the classifier's constellation on a blind pass
  blind_constellation :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      snr_hold_pass_s24.valid && delayed[SNR_LATENCY].blind
      |-> snr_hold_pass_s24.constellation == snr_hold_pass_s24.frame.class_constellation)
  else $error("blind pass leaves without the classifier's constellation");

  // Measure power and report status for symbol passes only
  power_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      snr_agc_power_s13.valid == delayed[3].symbol
      && snr_regs_status_s24.valid == delayed[SNR_LATENCY].symbol)
  else $error("SNR power or status without a symbol pass, or a symbol pass without them");

  // Write the noise estimate five cycles after its read
  write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      bank_write |-> bank_reads[WRITE_DELAY].read
      && bank_write_channel == bank_reads[WRITE_DELAY].channel)
  else $error("SNR bank written without its read five cycles earlier");

  // Keep the squared error exact and positive
  error_positive :
  assert property (@(posedge clk) disable iff (!rst_n) error_check_s18 |-> error_s18 >= 0)
  else $error("SNR squared error is negative");

  // Keep the scale mantissa inside the table
  scale_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      snr_regs_status_s24.valid |-> snr_regs_status_s24.llr_scale[11:0] >= 12'(SCALE_LOW)
      && snr_regs_status_s24.llr_scale[11:0] <= 12'(SCALE_HIGH)
      && snr_regs_status_s24.noise[NOISE_WIDTH-1] == 1'b0)
  else $error("SNR scale mantissa outside the table");

endmodule

bind jd_snr jd_snr_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .derotator_snr_pass_s10(derotator_snr_pass_s10),
    .snr_agc_power_s13     (snr_agc_power_s13),
    .snr_hold_pass_s24     (snr_hold_pass_s24),
    .snr_regs_status_s24   (snr_regs_status_s24),
    .bank_read             (u_bank.owner_bank_read),
    .bank_read_channel     (u_bank.owner_bank_read_channel),
    .bank_write            (u_bank.owner_bank_write),
    .bank_write_channel    (u_bank.owner_bank_write_channel),
    .error_check_s18       (symbol_s[18]),
    .error_s18             (error_s18)
);
