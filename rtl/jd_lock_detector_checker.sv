// Lock detector checker
module jd_lock_detector_checker
  import jd_pkg::*;
(
    // A checker reads only the fields that it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk,
    input logic        rst_n,
    input logic        detector_lock_symbol_s0,
    input channel_t    detector_lock_channel_s0,
    input logic        detector_lock_blind_s0,
    input logic        detector_lock_hold_s0,
    input logic        bank_write_s5,
    input channel_t    bank_write_channel_s5,
    input lock_ctx_t   next_s5,
    input logic        tick_s5,
    input lock_event_t lock_registers_event_s5
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WRITE_DELAY = 5;
  localparam int MEAN_LIMIT = 511;
  localparam int unsigned LOCK_TICKS = 8;
  localparam int unsigned LOSS_TICKS = 3;

  typedef struct packed {
    logic     counted;
    channel_t channel;
    logic     blind;
  } trace_t;

  trace_t trace_s0;
  trace_t [WRITE_DELAY:1] trace;
  int written_mean;
  int written_count;

  // Delay the reads to their writes
  assign trace_s0 = '{
          counted: detector_lock_symbol_s0 && !detector_lock_hold_s0,
          channel: detector_lock_channel_s0,
          blind: detector_lock_blind_s0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace <= '0;
    end else begin
      trace <= {trace[WRITE_DELAY-1:1], trace_s0};
    end
  end

  // Write back every counted symbol five cycles after its read
  write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 == trace[WRITE_DELAY].counted
      && (!bank_write_s5 || bank_write_channel_s5 == trace[WRITE_DELAY].channel))
  else $error("lock detector write does not match the read five cycles earlier");

  // Keep the written state in range
  assign written_mean  = int'(next_s5.mean);
  assign written_count = int'(next_s5.count);

  written_state_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 |-> written_mean <= MEAN_LIMIT && written_mean >= -MEAN_LIMIT
      && (next_s5.locked ? written_count < LOSS_TICKS : written_count < LOCK_TICKS))
  else $error("lock detector writes mean %0d count %0d", written_mean, written_count);

  // Hold a blind channel at the default state
  blind_default :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write_s5 && trace[WRITE_DELAY].blind
      |-> next_s5.mean == '0 && next_s5.moment == '1 && !next_s5.locked && next_s5.count == '0)
  else $error("blind channel leaves the default lock state");

  // Report one transition at a time, matching the written state
  event_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_registers_event_s5.valid |-> bank_write_s5
      && bank_write_channel_s5 == lock_registers_event_s5.channel
      && (lock_registers_event_s5.acquired != lock_registers_event_s5.lost)
      && next_s5.locked == lock_registers_event_s5.acquired && next_s5.count == '0
      && next_s5.mean == '0
      && next_s5.moment == (lock_registers_event_s5.acquired ? '0 : '1))
  else $error("lock event does not match the written lock state");

  // Lose the lock only at a tick
  loss_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_registers_event_s5.valid && lock_registers_event_s5.lost |-> tick_s5)
  else $error("lock lost on a symbol that is not a tick");

endmodule

bind jd_lock_detector jd_lock_detector_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .detector_lock_symbol_s0 (detector_lock_symbol_s0),
    .detector_lock_channel_s0(detector_lock_channel_s0),
    .detector_lock_blind_s0  (detector_lock_blind_s0),
    .detector_lock_hold_s0   (detector_lock_hold_s0),
    .bank_write_s5           (bank_write_s5),
    .bank_write_channel_s5   (info[5].channel),
    .next_s5                 (next_s5),
    .tick_s5                 (info[5].tick),
    .lock_registers_event_s5 (lock_registers_event_s5)
);
