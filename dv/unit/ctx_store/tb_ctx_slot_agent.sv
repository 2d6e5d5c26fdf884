// Consumer and producer of one pending slot
module tb_ctx_slot_agent #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned COUNT_WIDTH = 8,
    parameter int unsigned SPACING = jd_pkg::MIN_SPACING,
    parameter int unsigned MAX_LEAD = 6,
    parameter string NAME = "slot"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned WORDS32 = (WIDTH + 31) / 32;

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

  // Sequential reference per channel
  bit reference_pending[NUM_CHANNELS];
  logic [WIDTH-1:0] reference_value[NUM_CHANNELS];
  logic [COUNT_WIDTH-1:0] reference_apply[NUM_CHANNELS];
  bit read_seen[NUM_CHANNELS];
  logic [COUNT_WIDTH-1:0] next_count[NUM_CHANNELS];
  logic [COUNT_WIDTH-1:0] last_count[NUM_CHANNELS];
  longint signed last_read[NUM_CHANNELS];
  longint unsigned cycle;
  bit check_pending;
  bit expected_due;
  logic [WIDTH-1:0] expected_value;
  int unsigned channel_checked;
  int unsigned dues;
  int unsigned same_cycle_dues;
  int unsigned replaced;
  int unsigned clears;
  bit first_cycle;
  int unsigned repeated_counts;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] wide;
    for (int unsigned index = 0; index < WORDS32; index++) begin
      wide[index*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  task automatic drive_idle();
    producer_slot_write = 1'b0;
    producer_slot_channel = '0;
    producer_slot_value = '0;
    producer_slot_apply_count = '0;
    consumer_slot_read = 1'b0;
    consumer_slot_channel = '0;
    consumer_slot_count = '0;
    ingress_ctx_clear = '0;
  endtask

  task automatic restart_channel(input int unsigned channel);
    reference_pending[channel] = 1'b0;
    read_seen[channel] = 1'b0;
    if ($urandom_range(1) == 0) begin
      next_count[channel] = COUNT_WIDTH'($urandom);
    end
  endtask

  task automatic forget_everything();
    check_pending = 1'b0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      next_count[channel] = COUNT_WIDTH'($urandom);
      restart_channel(channel);
      last_read[channel] = -1;
    end
  endtask

  // Write, clear and read in the order the slot applies them
  function automatic bit spacing_met(input int unsigned channel);
    return last_read[channel] < 0 || longint'(cycle) - last_read[channel] >= longint'(SPACING);
  endfunction

  task automatic drive_cycle();
    int unsigned channel;
    bit issue;
    drive_idle();
    if (!run) begin
      return;
    end

    // Producer picks a count a few counts past the consumer's last read
    if ($urandom_range(99) < 30) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
      producer_slot_write = 1'b1;
      producer_slot_channel = jd_pkg::channel_t'(channel);
      producer_slot_value = random_word();
      producer_slot_apply_count = (read_seen[channel] ? last_count[channel] + 1'b1
          : next_count[channel]) + COUNT_WIDTH'($urandom_range(MAX_LEAD - 1));
      if (reference_pending[channel]) begin
        replaced++;
      end
      reference_pending[channel] = 1'b1;
      reference_value[channel]   = producer_slot_value;
      reference_apply[channel]   = producer_slot_apply_count;
    end

    if ($urandom_range(99) < 2) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
      ingress_ctx_clear.valid = 1'b1;
      ingress_ctx_clear.channel = jd_pkg::channel_t'(channel);
      restart_channel(channel);
      clears++;
    end

    // Consumer reads with its count advancing by one
    channel = $urandom_range(NUM_CHANNELS - 1);
    issue   = first_cycle || $urandom_range(99) < 80;
    if (issue && spacing_met(channel)) begin
      logic [COUNT_WIDTH-1:0] count = next_count[channel];
      consumer_slot_read = 1'b1;
      consumer_slot_channel = jd_pkg::channel_t'(channel);
      consumer_slot_count = count;
      check_pending = 1'b1;
      channel_checked = channel;
      expected_due = reference_pending[channel] && reference_apply[channel] == count;
      expected_value = expected_due ? reference_value[channel] : '0;
      if (expected_due) begin
        reference_pending[channel] = 1'b0;
        dues++;
        if (producer_slot_write && producer_slot_channel == jd_pkg::channel_t'(channel)) begin
          same_cycle_dues++;
        end
      end
      read_seen[channel]  = 1'b1;
      last_count[channel] = count;
      if ($urandom_range(99) < 70) begin
        next_count[channel] = count + 1'b1;
      end else begin
        repeated_counts++;
      end
      last_read[channel] = longint'(cycle);
      reads++;
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    cycle = 0;
    dues = 0;
    same_cycle_dues = 0;
    replaced = 0;
    clears = 0;
    first_cycle = 1'b1;
    repeated_counts = 0;
    forget_everything();
    drive_idle();
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) begin
        forget_everything();
        drive_idle();
        first_cycle = 1'b1;
      end else begin
        automatic bit check_now = check_pending;
        automatic bit due_now = expected_due;
        automatic logic [WIDTH-1:0] value_now = expected_value;
        automatic int unsigned channel_now = channel_checked;
        check_pending = 1'b0;
        drive_cycle();
        #1;
        if (check_now && (slot_consumer_due !== due_now || slot_consumer_value !== value_now)) begin
          errors++;
          $error("%s cycle %0d channel %0d: due %b value %h, expected due %b value %h", NAME,
                 cycle, channel_now, slot_consumer_due, slot_consumer_value, due_now, value_now);
        end
        if (!check_now && slot_consumer_due !== 1'b0) begin
          errors++;
          $error("%s cycle %0d: due without a read", NAME, cycle);
        end
        first_cycle = 1'b0;
      end
    end
  end

  final begin
    $display("%s: %0d reads, %0d due (%0d written in the read cycle), %0d replaced, %0d clears,",
             NAME, reads, dues, same_cycle_dues, replaced, clears);
    $display("%s: %0d counts read again, %0d errors", NAME, repeated_counts, errors);
  end

endmodule
