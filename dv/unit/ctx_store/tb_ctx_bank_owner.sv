// Read-modify-write owner of one context bank
module tb_ctx_bank_owner #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned WRITE_STAGE = 2,
    parameter int unsigned SPACING = 1,
    parameter logic [WIDTH-1:0] CLEAR_WORD = '0,
    parameter string NAME = "bank"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        run,
    output int unsigned errors,
    output int unsigned passes,
    output int unsigned clears,
    output int unsigned wipe_reads
);

  localparam int unsigned WORDS32 = (WIDTH + 31) / 32;

  typedef struct {
    int unsigned channel;
    longint unsigned read_cycle;
    logic [WIDTH-1:0] stimulus;
    bit writes;
    logic [WIDTH-1:0] new_word;
  } pass_t;

  logic owner_bank_read;
  jd_pkg::channel_t owner_bank_read_channel;
  logic [WIDTH-1:0] bank_owner_read_data;
  logic owner_bank_write;
  jd_pkg::channel_t owner_bank_write_channel;
  logic [WIDTH-1:0] owner_bank_write_data;
  jd_pkg::channel_clear_t ingress_ctx_clear;

  jd_ctx_bank #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CLEAR_WORD  (CLEAR_WORD)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (owner_bank_read),
      .owner_bank_read_channel (owner_bank_read_channel),
      .bank_owner_read_data    (bank_owner_read_data),
      .owner_bank_write        (owner_bank_write),
      .owner_bank_write_channel(owner_bank_write_channel),
      .owner_bank_write_data   (owner_bank_write_data),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Sequential reference, one word per channel
  logic [WIDTH-1:0] reference_word[NUM_CHANNELS];
  bit reference_written[NUM_CHANNELS];
  longint signed last_issue[NUM_CHANNELS];
  longint signed last_clear[NUM_CHANNELS];
  longint signed last_clear_any;
  pass_t in_flight[$];
  longint unsigned cycle;
  longint unsigned cycles_since_reset;
  int unsigned previous_channel;

  // Coverage counters
  int unsigned same_channel_at_spacing;
  int unsigned written_reads;
  int unsigned clear_word_reads;
  int unsigned clears_after_write;
  int unsigned clears_beside_write;
  int unsigned first_reads_after_sweep;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] wide;
    for (int unsigned index = 0; index < WORDS32; index++) begin
      wide[index*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  function automatic logic [WIDTH-1:0] update(input logic [WIDTH-1:0] word,
                                              input logic [WIDTH-1:0] stimulus);
    return {word[WIDTH-2:0], word[WIDTH-1]} ^ stimulus;
  endfunction

  // Clear as the ingress does: spaced by CLEAR_SPAN, with no pass of the channel in flight
  function automatic bit clear_allowed(input int unsigned channel);
    if (last_clear_any >= 0 && longint'(cycle) - last_clear_any <= longint'(jd_pkg::CLEAR_SPAN)) begin
      return 1'b0;
    end
    if (owner_bank_write && owner_bank_write_channel == jd_pkg::channel_t'(channel)) begin
      return 1'b0;
    end
    foreach (in_flight[index]) begin
      if (in_flight[index].channel == channel) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit spacing_met(input int unsigned channel);
    return last_issue[channel] < 0 || longint'(cycle) - last_issue[channel] >= longint'(SPACING);
  endfunction

  task automatic drive_idle();
    owner_bank_read = 1'b0;
    owner_bank_read_channel = '0;
    owner_bank_write = 1'b0;
    owner_bank_write_channel = '0;
    owner_bank_write_data = '0;
    ingress_ctx_clear = '0;
  endtask

  task automatic forget_everything();
    in_flight.delete();
    last_clear_any = -1;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      reference_word[channel] = CLEAR_WORD;
      reference_written[channel] = 1'b0;
      last_issue[channel] = -1;
      last_clear[channel] = -1;
    end
  endtask

  // Present this cycle's write, clear and read
  task automatic drive_cycle();
    int unsigned channel;
    bit issue;
    drive_idle();

    foreach (in_flight[index]) begin
      if (in_flight[index].writes && in_flight[index].read_cycle + longint'(WRITE_STAGE) == cycle) begin
        owner_bank_write = 1'b1;
        owner_bank_write_channel = jd_pkg::channel_t'(in_flight[index].channel);
        owner_bank_write_data = in_flight[index].new_word;
      end
    end
    while (in_flight.size() > 0 && in_flight[0].read_cycle + longint'(WRITE_STAGE) <= cycle) begin
      void'(in_flight.pop_front());
    end

    // Keep off the bank during its sweep
    if (!run || cycles_since_reset < longint'(NUM_CHANNELS)) begin
      return;
    end

    // Clear a channel now and then, in a cycle that issues no pass
    if (cycles_since_reset > longint'(NUM_CHANNELS) && $urandom_range(99) < 30) begin
      channel = ($urandom_range(1) == 0) ? previous_channel : $urandom_range(NUM_CHANNELS - 1);
      if (clear_allowed(channel)) begin
        if (reference_written[channel]) begin
          clears_after_write++;
        end
        if (owner_bank_write) begin
          clears_beside_write++;
        end
        ingress_ctx_clear.valid = 1'b1;
        ingress_ctx_clear.channel = jd_pkg::channel_t'(channel);
        reference_word[channel] = CLEAR_WORD;
        reference_written[channel] = 1'b0;
        last_clear[channel] = longint'(cycle);
        last_clear_any = longint'(cycle);
        clears++;
        return;
      end
    end

    // Issue a pass, often on the previous channel, and first on the row the sweep wrote last
    issue   = cycles_since_reset == longint'(NUM_CHANNELS) || $urandom_range(99) < 80;
    channel = ($urandom_range(99) < 40) ? previous_channel : $urandom_range(NUM_CHANNELS - 1);
    if (cycles_since_reset == longint'(NUM_CHANNELS)) begin
      channel = NUM_CHANNELS - 1;
      first_reads_after_sweep++;
    end
    if (!spacing_met(channel)) begin
      channel = $urandom_range(NUM_CHANNELS - 1);
    end
    if (issue && spacing_met(channel)) begin
      pass_t pass;
      pass.channel = channel;
      pass.read_cycle = cycle;
      pass.stimulus = random_word();
      pass.writes = $urandom_range(99) < 85;
      pass.new_word = '0;
      if (last_issue[channel] >= 0 && longint'(cycle) - last_issue[channel] == longint'(SPACING)) begin
        same_channel_at_spacing++;
      end
      // Count reads that can meet the wipe before it reaches the RAM
      if (last_clear[channel] >= 0
          && longint'(cycle) - last_clear[channel] <= longint'(WRITE_STAGE) + 1) begin
        wipe_reads++;
      end
      last_issue[channel] = longint'(cycle);
      previous_channel = channel;
      in_flight.push_back(pass);
      owner_bank_read = 1'b1;
      owner_bank_read_channel = jd_pkg::channel_t'(channel);
      passes++;
    end
  endtask

  // Check the data cycle against the reference and compute the new word
  task automatic check_cycle();
    foreach (in_flight[index]) begin
      if (in_flight[index].read_cycle + 1 == cycle) begin
        int unsigned channel = in_flight[index].channel;
        logic [WIDTH-1:0] expected = reference_word[channel];
        if (bank_owner_read_data !== expected) begin
          errors++;
          $error("%s cycle %0d channel %0d: data %h, expected %h", NAME, cycle, channel,
                 bank_owner_read_data, expected);
        end
        if (reference_written[channel]) begin
          written_reads++;
        end else begin
          clear_word_reads++;
        end

        // Owner works from the bank, the reference from its own word
        in_flight[index].new_word = update(bank_owner_read_data, in_flight[index].stimulus);
        if (in_flight[index].writes) begin
          reference_word[channel] = update(reference_word[channel], in_flight[index].stimulus);
          reference_written[channel] = 1'b1;
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    passes = 0;
    cycle = 0;
    cycles_since_reset = 0;
    previous_channel = 0;
    same_channel_at_spacing = 0;
    written_reads = 0;
    clear_word_reads = 0;
    clears = 0;
    clears_after_write = 0;
    clears_beside_write = 0;
    wipe_reads = 0;
    first_reads_after_sweep = 0;
    forget_everything();
    drive_idle();
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) begin
        forget_everything();
        drive_idle();
        cycles_since_reset = 0;
      end else begin
        drive_cycle();
        #1;
        check_cycle();
        cycles_since_reset++;
      end
    end
  end

  final begin
    $display("%s: %0d passes, %0d reads of written words, %0d of the clear word,", NAME, passes,
             written_reads, clear_word_reads);
    $display("%s: %0d same-channel at spacing %0d, %0d first reads after a sweep,", NAME,
             same_channel_at_spacing, SPACING, first_reads_after_sweep);
    $display("%s: %0d clears, %0d of written channels, %0d beside an owner write,", NAME, clears,
             clears_after_write, clears_beside_write);
    $display("%s: %0d reads within the wipe's latest landing, %0d errors", NAME, wipe_reads,
             errors);
  end

endmodule
