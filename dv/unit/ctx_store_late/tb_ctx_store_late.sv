// Late producers caught by the checkers
module tb_ctx_store_late;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned COUNT_WIDTH = 8;
  localparam int unsigned LATE_LATENCY = jd_pkg::MIN_SPACING * jd_pkg::ERROR_SLOTS;
  localparam int unsigned SYMBOLS = 12;
  localparam int unsigned WATCHDOG_CYCLES = 1000;

  logic clk;
  logic rst_n;

  logic consumer_queue_read;
  jd_pkg::channel_t consumer_queue_channel;
  logic [COUNT_WIDTH-1:0] consumer_queue_count;
  logic [WIDTH-1:0] queue_consumer_error;
  logic producer_queue_write;
  jd_pkg::channel_t producer_queue_channel;
  logic [COUNT_WIDTH-1:0] producer_queue_count;
  logic [WIDTH-1:0] producer_queue_error;

  logic producer_slot_write;
  jd_pkg::channel_t producer_slot_channel;
  logic [WIDTH-1:0] producer_slot_value;
  logic [COUNT_WIDTH-1:0] producer_slot_apply_count;
  logic consumer_slot_read;
  jd_pkg::channel_t consumer_slot_channel;
  logic [COUNT_WIDTH-1:0] consumer_slot_count;
  logic slot_consumer_due;
  logic [WIDTH-1:0] slot_consumer_value;

  jd_pkg::channel_clear_t ingress_ctx_clear;

  jd_ctx_queue #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .consumer_queue_read   (consumer_queue_read),
      .consumer_queue_channel(consumer_queue_channel),
      .consumer_queue_count  (consumer_queue_count),
      .queue_consumer_error  (queue_consumer_error),
      .producer_queue_write  (producer_queue_write),
      .producer_queue_channel(producer_queue_channel),
      .producer_queue_count  (producer_queue_count),
      .producer_queue_error  (producer_queue_error),
      .ingress_ctx_clear     (ingress_ctx_clear)
  );

  jd_ctx_slot #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .producer_slot_write      (producer_slot_write),
      .producer_slot_channel    (producer_slot_channel),
      .producer_slot_value      (producer_slot_value),
      .producer_slot_apply_count(producer_slot_apply_count),
      .consumer_slot_read       (consumer_slot_read),
      .consumer_slot_channel    (consumer_slot_channel),
      .consumer_slot_count      (consumer_slot_count),
      .slot_consumer_due        (slot_consumer_due),
      .slot_consumer_value      (slot_consumer_value),
      .ingress_ctx_clear        (ingress_ctx_clear)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $error("tb_ctx_store_late: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic drive_idle();
    consumer_queue_read = 1'b0;
    consumer_queue_channel = '0;
    consumer_queue_count = '0;
    producer_queue_write = 1'b0;
    producer_queue_channel = '0;
    producer_queue_count = '0;
    producer_queue_error = '0;
    producer_slot_write = 1'b0;
    producer_slot_channel = '0;
    producer_slot_value = '0;
    producer_slot_apply_count = '0;
    consumer_slot_read = 1'b0;
    consumer_slot_channel = '0;
    consumer_slot_count = '0;
    ingress_ctx_clear = '0;
  endtask

  initial begin
    int unsigned queue_late;
    int unsigned slot_late;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Wait out the sweep of both stores
    $display("tb_ctx_store_late: waiting %0d cycles for the sweep after reset", NUM_CHANNELS);
    repeat (NUM_CHANNELS) @(negedge clk);

    // Queue with symbols every four cycles, each error written sixteen cycles after its read
    $display("tb_ctx_store_late: error queue producer %0d cycles after the read", LATE_LATENCY);
    u_queue.u_checker.late_expected = 1'b1;
    for (
        int unsigned cycle = 0; cycle < SYMBOLS * jd_pkg::MIN_SPACING + LATE_LATENCY; cycle++
    ) begin
      @(negedge clk);
      drive_idle();
      if (cycle % jd_pkg::MIN_SPACING == 0 && cycle / jd_pkg::MIN_SPACING < SYMBOLS) begin
        consumer_queue_read  = 1'b1;
        consumer_queue_count = COUNT_WIDTH'(cycle / jd_pkg::MIN_SPACING);
      end
      if (cycle >= LATE_LATENCY && (cycle - LATE_LATENCY) % jd_pkg::MIN_SPACING == 0) begin
        producer_queue_write = 1'b1;
        producer_queue_count = COUNT_WIDTH'((cycle - LATE_LATENCY) / jd_pkg::MIN_SPACING);
        producer_queue_error = WIDTH'(cycle);
      end
    end
    @(negedge clk);
    drive_idle();
    @(negedge clk);
    u_queue.u_checker.late_expected = 1'b0;
    queue_late = u_queue.u_checker.late_seen;
    $display("tb_ctx_store_late: error queue checker reported %0d late events", queue_late);

    // Slot with a value written for a count the consumer has already read
    $display("tb_ctx_store_late: pending slot written after its due read");
    u_slot.u_checker.late_expected = 1'b1;
    for (int unsigned count = 0; count < 3; count++) begin
      @(negedge clk);
      drive_idle();
      consumer_slot_read  = 1'b1;
      consumer_slot_count = COUNT_WIDTH'(count);
      repeat (jd_pkg::MIN_SPACING - 1) begin
        @(negedge clk);
        drive_idle();
      end
    end
    producer_slot_write = 1'b1;
    producer_slot_value = 12'h5a5;
    producer_slot_apply_count = COUNT_WIDTH'(2);
    @(negedge clk);
    drive_idle();
    @(negedge clk);
    u_slot.u_checker.late_expected = 1'b0;
    slot_late = u_slot.u_checker.late_seen;
    $display("tb_ctx_store_late: pending slot checker reported %0d late writes", slot_late);

    if (queue_late == SYMBOLS && slot_late == 1) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb_ctx_store_late: late producers not caught (queue %0d, slot %0d)", queue_late,
             slot_late);
    end
    $finish;
  end

endmodule
