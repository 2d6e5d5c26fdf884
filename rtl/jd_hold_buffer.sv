// Symbol hold buffer
module jd_hold_buffer
  import jd_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Symbol count, pilot label and frame position are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  output_pass_t   snr_hold_pass_s24,
    /* verilator lint_on UNUSEDSIGNAL */
    input  channel_clear_t ingress_ctx_clear,
    output held_pass_t     hold_demapper_pass_s29,
    output output_status_t hold_regs_status_s26
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned HALF_SLOTS = HOLD_SLOTS / 2;
  localparam int unsigned BANK_DEPTH = NUM_CHANNELS * HALF_SLOTS;
  localparam int unsigned ADDRESS_WIDTH = $clog2(BANK_DEPTH);
  localparam int unsigned SLOT_WIDTH = HOLD_FILL_WIDTH;
  localparam int unsigned ROUND_WIDTH = SIGNAL_WIDTH + 1;
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(HOLD_SLOTS - 1);
  localparam logic [HOLD_FILL_WIDTH-1:0] FULL = HOLD_FILL_WIDTH'(HOLD_DEPTH);

  typedef struct packed {
    channel_t   channel;
    llr_scale_t llr_scale;
  } hold_pass_t;

  logic valid_s25, valid_s26, valid_s27, valid_s28, valid_s29;
  logic access_s24, access_s25, access_s26;
  logic symbol_s24;
  hold_pass_t pass_s25, pass_s26, pass_s27, pass_s28;
  logic drain_s25;
  constellation_e constellation_s25;
  logic frame_start_s25, first_payload_s25;
  logic [ROTATION_WIDTH-1:0] slip_s25;
  hold_entry_t entry_s25, entry_s26, entry_s27;
  logic [ADDRESS_WIDTH-1:0] base_s25, base_s26;

  hold_ctx_t context_s25, context_next_s25, context_s26;
  logic write_s25, read_s25;
  logic [SLOT_WIDTH-1:0] read_slot_s25;
  logic [  SLOT_WIDTH:0] drain_slot_s25;
  logic write_s26, read_s26;
  logic [SLOT_WIDTH-1:0] write_slot_s26, read_slot_s26;
  logic read_s27, read_s28;
  logic read_bank_s27, read_bank_s28;

  logic ram_enable_s27[BANKS];
  logic ram_write_s27[BANKS];
  logic [ADDRESS_WIDTH-1:0] ram_address_s27[BANKS];
  hold_entry_t ram_read_data_s28[BANKS];
  hold_entry_t read_entry_s28;
  held_pass_t held_s29;

  // Context bank
  hold_ctx_t bank_hold_read_data;

  // Classify the pass
  assign symbol_s24 = snr_hold_pass_s24.valid && snr_hold_pass_s24.strobe
      && !snr_hold_pass_s24.drain;
  assign access_s24 = symbol_s24 || (snr_hold_pass_s24.valid && snr_hold_pass_s24.drain);

  jd_ctx_bank #(
      .WIDTH       ($bits(hold_ctx_t)),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .owner_bank_read         (access_s24),
      .owner_bank_read_channel (snr_hold_pass_s24.channel),
      .bank_owner_read_data    (bank_hold_read_data),
      .owner_bank_write        (access_s26),
      .owner_bank_write_channel(pass_s26.channel),
      .owner_bank_write_data   (context_s26),
      .ingress_ctx_clear       (ingress_ctx_clear)
  );

  // Carry the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s25  <= 1'b0;
      valid_s26  <= 1'b0;
      valid_s27  <= 1'b0;
      valid_s28  <= 1'b0;
      valid_s29  <= 1'b0;
      access_s25 <= 1'b0;
      access_s26 <= 1'b0;
      write_s26  <= 1'b0;
      read_s26   <= 1'b0;
      read_s27   <= 1'b0;
      read_s28   <= 1'b0;
    end else begin
      valid_s25  <= snr_hold_pass_s24.valid;
      valid_s26  <= valid_s25;
      valid_s27  <= valid_s26;
      valid_s28  <= valid_s27;
      valid_s29  <= valid_s28;
      access_s25 <= access_s24;
      access_s26 <= access_s25;
      write_s26  <= write_s25;
      read_s26   <= read_s25;
      read_s27   <= read_s26;
      read_s28   <= read_s27;
    end
  end

  // Round the symbol to Q3.11 and keep its flags
  always_ff @(posedge clk) begin
    if (snr_hold_pass_s24.valid) begin
      pass_s25 <= '{channel: snr_hold_pass_s24.channel, llr_scale: snr_hold_pass_s24.llr_scale};
      drain_s25 <= snr_hold_pass_s24.drain;
      constellation_s25 <= snr_hold_pass_s24.constellation;
      frame_start_s25 <= snr_hold_pass_s24.frame.frame_start;
      first_payload_s25 <= snr_hold_pass_s24.frame.first_payload;
      slip_s25 <= snr_hold_pass_s24.frame.slip;
      base_s25 <= times_half_slots(snr_hold_pass_s24.channel);
      entry_s25 <= '{
          parity: 1'b0,
          phase_lock: snr_hold_pass_s24.phase_lock,
          frame_lock: snr_hold_pass_s24.frame.frame_lock,
          pilot: snr_hold_pass_s24.frame.pilot,
          frame_start: snr_hold_pass_s24.frame.frame_start,
          q: round_half(snr_hold_pass_s24.symbol.q),
          i: round_half(snr_hold_pass_s24.symbol.i)
      };
    end
  end

  function automatic hold_word_t round_half(signal_t value);
    logic signed [ROUND_WIDTH-1:0] halved;
    halved = (ROUND_WIDTH'(value) + ROUND_WIDTH'(1)) >>> 1;
    if (halved > ROUND_WIDTH'(2 ** (HOLD_SYMBOL_WIDTH - 1) - 1)) begin
      return hold_word_t'(2 ** (HOLD_SYMBOL_WIDTH - 1) - 1);
    end else if (halved < -ROUND_WIDTH'(2 ** (HOLD_SYMBOL_WIDTH - 1))) begin
      return hold_word_t'(-(2 ** (HOLD_SYMBOL_WIDTH - 1)));
    end
    return hold_word_t'(halved);
  endfunction

  function automatic logic [ADDRESS_WIDTH-1:0] times_half_slots(channel_t channel);
    logic [ADDRESS_WIDTH-1:0] sum;
    sum = '0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (HALF_SLOTS[bit_index]) begin
        sum = sum + (ADDRESS_WIDTH'(channel) << bit_index);
      end
    end
    return sum;
  endfunction

  // Update the fill count, slots, parity and constellations
  assign context_s25 = bank_hold_read_data;
  assign drain_slot_s25 = {1'b0, context_s25.write_slot} - {1'b0, context_s25.fill};

  always_comb begin
    context_next_s25 = context_s25;
    write_s25 = 1'b0;
    read_s25 = 1'b0;
    read_slot_s25 = '0;
    if (access_s25 && !drain_s25) begin
      write_s25 = 1'b1;
      context_next_s25.constellation_current = constellation_s25;
      if (frame_start_s25) begin
        context_next_s25.parity = !context_s25.parity;
        context_next_s25.constellation_previous = context_s25.constellation_current;
        context_next_s25.slip = '0;
      end else if (first_payload_s25) begin
        context_next_s25.slip = slip_s25;
      end
      context_next_s25.write_slot = (context_s25.write_slot == LAST_SLOT) ? '0
          : context_s25.write_slot + 1'b1;
      if (context_s25.fill == FULL) begin
        read_s25 = 1'b1;
        read_slot_s25 = context_next_s25.write_slot;
      end else begin
        context_next_s25.fill = context_s25.fill + 1'b1;
      end
    end else if (access_s25 && context_s25.fill != '0) begin
      read_s25 = 1'b1;
      read_slot_s25 = drain_slot_s25[SLOT_WIDTH] ? SLOT_WIDTH'(drain_slot_s25 + SLOT_WIDTH'(HOLD_SLOTS))
          : drain_slot_s25[SLOT_WIDTH-1:0];
      context_next_s25.fill = context_s25.fill - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s25) begin
      pass_s26 <= pass_s25;
      base_s26 <= base_s25;
      context_s26 <= context_next_s25;
      write_slot_s26 <= context_s25.write_slot;
      read_slot_s26 <= read_slot_s25;
      entry_s26 <= entry_s25;
      entry_s26.parity <= context_next_s25.parity;
    end
  end

  // Report the hold state
  assign hold_regs_status_s26 = '{
          valid: access_s26,
          channel: pass_s26.channel,
          constellation: context_s26.constellation_current,
          hold_filled: context_s26.fill == FULL
      };

  // Address both banks, the write and the read in different banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_enable_s27[bank] <= 1'b0;
        ram_write_s27[bank]  <= 1'b0;
      end else begin
        ram_enable_s27[bank] <= (write_s26 && write_slot_s26[0] == bank[0])
            || (read_s26 && read_slot_s26[0] == bank[0]);
        ram_write_s27[bank] <= write_s26 && write_slot_s26[0] == bank[0];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s26) begin
        ram_address_s27[bank] <= base_s26 + ADDRESS_WIDTH'(
            (write_s26 && write_slot_s26[0] == bank[0]) ? write_slot_s26[SLOT_WIDTH-1:1]
            : read_slot_s26[SLOT_WIDTH-1:1]);
      end
    end

    jd_ram_1rw #(
        .WIDTH($bits(hold_entry_t)),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk         (clk),
        .enable      (ram_enable_s27[bank]),
        .write_enable(ram_write_s27[bank]),
        .address     (ram_address_s27[bank]),
        .write_data  (entry_s27),
        .read_data   (ram_read_data_s28[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_s26) begin
      pass_s27 <= pass_s26;
      entry_s27 <= entry_s26;
      read_bank_s27 <= read_slot_s26[0];
    end
  end

  // Keep the frame state that the read entry is judged by
  logic parity_s27, parity_s28;
  constellation_e current_s27, current_s28;
  constellation_e previous_s27, previous_s28;
  logic [ROTATION_WIDTH-1:0] slip_s27, slip_s28;

  always_ff @(posedge clk) begin
    if (valid_s26) begin
      parity_s27 <= context_s26.parity;
      current_s27 <= context_s26.constellation_current;
      previous_s27 <= context_s26.constellation_previous;
      slip_s27 <= context_s26.slip;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s27) begin
      pass_s28 <= pass_s27;
      read_bank_s28 <= read_bank_s27;
      parity_s28 <= parity_s27;
      current_s28 <= current_s27;
      previous_s28 <= previous_s27;
      slip_s28 <= slip_s27;
    end
  end

  // Pick the read bank and the frame's constellation
  assign read_entry_s28 = ram_read_data_s28[read_bank_s28];

  always_ff @(posedge clk) begin
    if (valid_s28) begin
      held_s29 <= '0;
      held_s29.channel <= pass_s28.channel;
      if (read_s28) begin
        held_s29.beat_valid <= 1'b1;
        held_s29.entry <= read_entry_s28;
        held_s29.llr_scale <= pass_s28.llr_scale;
        if (read_entry_s28.pilot) begin
          held_s29.constellation <= CONST_QPSK;
        end else if (read_entry_s28.parity == parity_s28) begin
          held_s29.constellation <= current_s28;
        end else begin
          held_s29.constellation <= previous_s28;
        end
        if (read_entry_s28.frame_start) begin
          held_s29.slip <= slip_s28;
        end
      end
    end
  end

  always_comb begin
    hold_demapper_pass_s29 = valid_s29 ? held_s29 : '0;
    hold_demapper_pass_s29.valid = valid_s29;
  end

endmodule
