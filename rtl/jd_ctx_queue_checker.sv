// Error queue checker
module jd_ctx_queue_checker #(
    parameter int unsigned WIDTH = jd_pkg::LOOP_ERROR_WIDTH,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter int unsigned SLOTS = jd_pkg::ERROR_SLOTS,
    parameter int unsigned COUNT_WIDTH = jd_pkg::SYMBOL_COUNT_WIDTH
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     consumer_queue_read,
    input jd_pkg::channel_t                         consumer_queue_channel,
    input logic                   [COUNT_WIDTH-1:0] consumer_queue_count,
    input logic                   [      WIDTH-1:0] queue_consumer_error,
    input logic                                     producer_queue_write,
    input jd_pkg::channel_t                         producer_queue_channel,
    input logic                   [COUNT_WIDTH-1:0] producer_queue_count,
    input logic                   [      WIDTH-1:0] producer_queue_error,
    input jd_pkg::channel_clear_t                   ingress_ctx_clear,
    input logic                                     queue_ram_write,
    input jd_pkg::channel_t                         queue_ram_write_channel,
    input logic                   [SLOTS*WIDTH-1:0] queue_ram_write_data,
    input logic                   [SLOTS*WIDTH-1:0] queue_ram_write_mask
);

  localparam int unsigned ENTRIES = NUM_CHANNELS * SLOTS;
  localparam longint unsigned WRITE_WINDOW = jd_pkg::MIN_SPACING * SLOTS;

  // A negative test sets this to count producer-late failures instead of stopping.
  bit late_expected = 1'b0;
  int unsigned late_seen = 0;

  // Reads waiting for the error of their own symbol
  logic [ENTRIES-1:0] outstanding;
  logic [COUNT_WIDTH-1:0] outstanding_count[ENTRIES];
  longint unsigned outstanding_cycle[ENTRIES];
  longint unsigned cycle;
  int unsigned read_entry;
  int unsigned write_entry;
  logic write_matches_read_now;
  logic write_outstanding;
  logic [COUNT_WIDTH-1:0] write_expected_count;
  longint unsigned write_age;

  // Expected error of the read from the writes seen so far
  logic [WIDTH-1:0] stored_error[ENTRIES];
  logic [COUNT_WIDTH-1:0] stored_count[ENTRIES];
  logic [ENTRIES-1:0] stored_written;
  logic read_s1;
  logic [WIDTH-1:0] expected_error_s1;
  logic expected_written_s1;
  logic [COUNT_WIDTH-1:0] expected_count_s1;
  logic [COUNT_WIDTH-1:0] read_count_s1;

  int unsigned reset_cycles;
  logic in_sweep;
  logic sweep_row_due;

  logic wipe_waiting;
  jd_pkg::channel_t wipe_waiting_channel;
  logic wipe_landing;
  jd_pkg::channel_t wipe_landing_channel;
  int unsigned wipe_age;
  logic wipe_request;
  jd_pkg::channel_t wipe_request_channel;
  logic wipe_free_cycle;

  assign read_entry = int'(consumer_queue_channel) * SLOTS + int'(consumer_queue_count) % SLOTS;
  assign write_entry = int'(producer_queue_channel) * SLOTS + int'(producer_queue_count) % SLOTS;

  // Pair the write with the read of its symbol, this cycle's read included
  assign write_matches_read_now = consumer_queue_read && (read_entry == write_entry);
  assign write_outstanding = write_matches_read_now || outstanding[write_entry];
  assign write_expected_count = write_matches_read_now ? consumer_queue_count
      : outstanding_count[write_entry];
  assign write_age = write_matches_read_now ? 0 : cycle - outstanding_cycle[write_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      outstanding <= '0;
      stored_written <= '0;
      read_s1 <= 1'b0;
    end else begin
      cycle   <= cycle + 1;
      read_s1 <= consumer_queue_read;
      if (consumer_queue_read) begin
        expected_error_s1 <= stored_written[read_entry] ? stored_error[read_entry] : '0;
        expected_written_s1 <= stored_written[read_entry];
        expected_count_s1 <= stored_count[read_entry];
        read_count_s1 <= consumer_queue_count;
        outstanding[read_entry] <= 1'b1;
        outstanding_count[read_entry] <= consumer_queue_count;
        outstanding_cycle[read_entry] <= cycle;
      end
      if (producer_queue_write) begin
        outstanding[write_entry] <= 1'b0;
        stored_error[write_entry] <= producer_queue_error;
        stored_count[write_entry] <= producer_queue_count;
        stored_written[write_entry] <= 1'b1;
      end
      if (ingress_ctx_clear.valid) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          outstanding[int'(ingress_ctx_clear.channel)*SLOTS+slot] <= 1'b0;
          stored_written[int'(ingress_ctx_clear.channel)*SLOTS+slot] <= 1'b0;
        end
      end
    end
  end

  // Count the sweep cycles after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles <= 0;
    end else if (reset_cycles <= NUM_CHANNELS) begin
      reset_cycles <= reset_cycles + 1;
    end
  end

  assign in_sweep = reset_cycles < NUM_CHANNELS;
  assign sweep_row_due = reset_cycles >= 1 && reset_cycles <= NUM_CHANNELS;

  // Follow each wipe to the first cycle without a producer write, and into the RAM a cycle later
  assign wipe_request = wipe_waiting || ingress_ctx_clear.valid;
  assign wipe_request_channel = wipe_waiting ? wipe_waiting_channel : ingress_ctx_clear.channel;
  assign wipe_free_cycle = !producer_queue_write && !in_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_waiting <= 1'b0;
      wipe_waiting_channel <= '0;
      wipe_landing <= 1'b0;
      wipe_landing_channel <= '0;
      wipe_age <= 0;
    end else begin
      wipe_landing <= wipe_request && wipe_free_cycle;
      wipe_landing_channel <= wipe_request_channel;
      wipe_waiting <= wipe_request && !wipe_free_cycle;
      wipe_waiting_channel <= wipe_request_channel;
      wipe_age <= wipe_waiting ? wipe_age + 1 : 1;
    end
  end

  // Channels in range
  read_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      consumer_queue_read |-> int'(consumer_queue_channel) < NUM_CHANNELS)
  else $error("error queue read of channel %0d", $sampled(consumer_queue_channel));

  write_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      producer_queue_write |-> int'(producer_queue_channel) < NUM_CHANNELS)
  else $error("error queue write of channel %0d", $sampled(producer_queue_channel));

  // Producer late
  producer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      producer_queue_write |-> write_outstanding && write_expected_count == producer_queue_count
      && write_age < WRITE_WINDOW)
  else begin
    if (late_expected) begin
      late_seen++;
      $display("%t: expected failure: error queue producer late on channel %0d symbol %0d", $time,
               $sampled(producer_queue_channel), $sampled(producer_queue_count));
    end else begin
      $error("error queue producer late on channel %0d symbol %0d",
             $sampled(producer_queue_channel), $sampled(producer_queue_count));
    end
  end

  read_not_overtaking :
  assert property (@(posedge clk) disable iff (!rst_n)
      consumer_queue_read && !(producer_queue_write && write_entry == read_entry)
      |-> !outstanding[read_entry])
  else begin
    if (late_expected) begin
      late_seen++;
      $display("%t: expected failure: error queue read overtook symbol %0d on channel %0d", $time,
               $sampled(outstanding_count[read_entry]), $sampled(consumer_queue_channel));
    end else begin
      $error("error queue channel %0d symbol %0d read before symbol %0d was written",
             $sampled(consumer_queue_channel), $sampled(consumer_queue_count),
             $sampled(outstanding_count[read_entry]));
    end
  end

  // Error of symbol n minus SLOTS
  read_error_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> queue_consumer_error == expected_error_s1)
  else begin
    $error("error queue returned %h, expected %h", $sampled(queue_consumer_error),
           $sampled(expected_error_s1));
  end

  // A late producer leaves the older error in its slot, which the late-producer
  // test counts through the two assertions above only.
  read_count_lag :
  assert property (@(posedge clk) disable iff (!rst_n || late_expected)
      read_s1 && expected_written_s1 |-> expected_count_s1 == read_count_s1 - COUNT_WIDTH'(SLOTS))
  else
    $error(
        "error queue returned the error of symbol %0d at symbol %0d",
        expected_count_s1,
        read_count_s1
    );

  // Sweep after reset
  no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sweep |-> !consumer_queue_read && !producer_queue_write && !ingress_ctx_clear.valid)
  else
    $error("error queue accessed %0d cycles after reset, during its sweep", $sampled(reset_cycles));

  sweep_clears_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_row_due |-> queue_ram_write && queue_ram_write_data == '0
      && queue_ram_write_mask == '1 && int'(queue_ram_write_channel) == reset_cycles - 1)
  else $error("error queue sweep missed row %0d", $sampled(reset_cycles) - 1);

  // Wipe after a clear
  clear_after_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_ctx_clear.valid |-> !wipe_waiting)
  else begin
    $error("error queue clear of channel %0d while the wipe of channel %0d waits",
           $sampled(ingress_ctx_clear.channel), $sampled(wipe_waiting_channel));
  end

  write_not_wiped_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      producer_queue_write |-> !(ingress_ctx_clear.valid
      && ingress_ctx_clear.channel == producer_queue_channel)
      && !(wipe_waiting && wipe_waiting_channel == producer_queue_channel))
  else $error("error queue write of channel %0d before its wipe", $sampled(producer_queue_channel));

  wipe_takes_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_landing |-> queue_ram_write && queue_ram_write_channel == wipe_landing_channel
      && queue_ram_write_data == '0 && queue_ram_write_mask == '1)
  else begin
    $error("error queue wipe of channel %0d not written in its first free cycle",
           $sampled(wipe_landing_channel));
  end

  wipe_lands_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_waiting || wipe_landing |-> wipe_age < jd_pkg::CLEAR_SPAN)
  else begin
    $error("error queue wipe of channel %0d still out %0d cycles after its clear",
           $sampled(wipe_waiting ? wipe_waiting_channel : wipe_landing_channel), $sampled(
                                                                                     wipe_age));
  end

  // Traffic seen
  read_while_wipe_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      consumer_queue_read && wipe_waiting && consumer_queue_channel == wipe_waiting_channel);

  wipe_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) wipe_landing && wipe_age > 1);

  write_at_window_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      producer_queue_write && write_age == WRITE_WINDOW - 1);

endmodule

bind jd_ctx_queue jd_ctx_queue_checker #(
    .WIDTH       (WIDTH),
    .NUM_CHANNELS(NUM_CHANNELS),
    .SLOTS       (SLOTS),
    .COUNT_WIDTH (COUNT_WIDTH)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .consumer_queue_read    (consumer_queue_read),
    .consumer_queue_channel (consumer_queue_channel),
    .consumer_queue_count   (consumer_queue_count),
    .queue_consumer_error   (queue_consumer_error),
    .producer_queue_write   (producer_queue_write),
    .producer_queue_channel (producer_queue_channel),
    .producer_queue_count   (producer_queue_count),
    .producer_queue_error   (producer_queue_error),
    .ingress_ctx_clear      (ingress_ctx_clear),
    .queue_ram_write        (ram_write_s1),
    .queue_ram_write_channel(ram_write_channel_s1),
    .queue_ram_write_data   (ram_write_data_s1),
    .queue_ram_write_mask   (ram_write_mask_s1)
);
