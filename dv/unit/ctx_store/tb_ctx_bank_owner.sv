// Read-modify-write owner of one context bank
module tb_ctx_bank_owner #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned WRITE_STAGE = 2,
    parameter int unsigned SPACING = 1,
    parameter string NAME = "bank"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        run,
    output int unsigned errors,
    output int unsigned passes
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
  logic bank_owner_read_valid;
  logic owner_bank_write;
  jd_pkg::channel_t owner_bank_write_channel;
  logic [WIDTH-1:0] owner_bank_write_data;
  jd_pkg::channel_clear_t ingress_ctx_clear;

  jd_ctx_bank #(
      .WIDTH       (WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (owner_bank_read),
      .owner_bank_read_channel (owner_bank_read_channel),
      .bank_owner_read_data    (bank_owner_read_data),
      .bank_owner_read_valid   (bank_owner_read_valid),
      .owner_bank_write        (owner_bank_write),
      .owner_bank_write_channel(owner_bank_write_channel),
      .owner_bank_write_data   (owner_bank_write_data),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Sequential reference, one word per channel
  logic [WIDTH-1:0] reference_word[NUM_CHANNELS];
  bit reference_valid[NUM_CHANNELS];
  longint signed last_issue[NUM_CHANNELS];
  pass_t in_flight[$];
  longint unsigned cycle;
  longint unsigned cycles_since_reset;
  int unsigned previous_channel;

  // Coverage counters
  int unsigned same_channel_at_spacing;
  int unsigned reads_in_clear_cycle;
  int unsigned valid_reads;
  int unsigned clears;
  int unsigned clears_in_data_cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] wide;
    for (int unsigned index = 0; index < WORDS32; index++) begin
      wide[index*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  function automatic logic [WIDTH-1:0] default_word(input int unsigned channel);
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = ((bit_index * 7 + channel) % 3) == 0;
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] update(input logic [WIDTH-1:0] word,
                                              input logic [WIDTH-1:0] stimulus);
    return {word[WIDTH-2:0], word[WIDTH-1]} ^ stimulus;
  endfunction

  // Every earlier pass of the channel has written, and at most one is in its data cycle
  function automatic bit clear_allowed(input int unsigned channel);
    foreach (in_flight[index]) begin
      if (in_flight[index].channel == channel
          && in_flight[index].read_cycle + longint'(WRITE_STAGE) >= cycle
          && in_flight[index].read_cycle + 1 != cycle) begin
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
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      reference_valid[channel] = 1'b0;
      last_issue[channel] = -1;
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

    if (!run) begin
      return;
    end

    // Clear a channel now and then, sometimes in the data cycle of its last read
    if ($urandom_range(99) < 3) begin
      channel = ($urandom_range(2) == 0) ? previous_channel : $urandom_range(NUM_CHANNELS - 1);
      if (clear_allowed(channel)) begin
        foreach (in_flight[index]) begin
          if (in_flight[index].channel == channel && in_flight[index].read_cycle + 1 == cycle) begin
            clears_in_data_cycle++;
          end
        end
        ingress_ctx_clear.valid   = 1'b1;
        ingress_ctx_clear.channel = jd_pkg::channel_t'(channel);
        reference_valid[channel]  = 1'b0;
        clears++;
      end
    end

    // Issue a pass, often on the previous channel
    issue   = cycles_since_reset == 0 || $urandom_range(99) < 80;
    channel = ($urandom_range(99) < 40) ? previous_channel : $urandom_range(NUM_CHANNELS - 1);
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
      if (ingress_ctx_clear.valid && ingress_ctx_clear.channel == jd_pkg::channel_t'(channel)) begin
        reads_in_clear_cycle++;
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
        logic [WIDTH-1:0] expected = reference_valid[channel] ? reference_word[channel] : '0;
        logic [WIDTH-1:0] base;
        if (bank_owner_read_valid !== reference_valid[channel]
            || bank_owner_read_data !== expected) begin
          errors++;
          $error("%s cycle %0d channel %0d: valid %b data %h, expected valid %b data %h", NAME,
                 cycle, channel, bank_owner_read_valid, bank_owner_read_data,
                 reference_valid[channel], expected);
        end
        if (bank_owner_read_valid) begin
          valid_reads++;
        end

        // Owner works from the bank, the reference from its own word
        base = bank_owner_read_valid ? bank_owner_read_data : default_word(channel);
        in_flight[index].new_word = update(base, in_flight[index].stimulus);
        if (in_flight[index].writes) begin
          reference_word[channel] = update(
              reference_valid[channel] ? reference_word[channel] : default_word(
                  channel
              ),
              in_flight[index].stimulus
          );
          reference_valid[channel] = 1'b1;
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
    reads_in_clear_cycle = 0;
    valid_reads = 0;
    clears = 0;
    clears_in_data_cycle = 0;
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
    $display("%s: %0d passes, %0d valid reads, %0d same-channel at spacing %0d, %0d clears,", NAME,
             passes, valid_reads, same_channel_at_spacing, SPACING, clears);
    $display("%s: %0d reads in their channel's clear cycle, %0d clears in a data cycle,", NAME,
             reads_in_clear_cycle, clears_in_data_cycle);
    $display("%s: %0d errors", NAME, errors);
  end

endmodule
