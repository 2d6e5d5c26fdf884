// Egress FIFO proof harness
module egress_harness
  import jd_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input egress_entry_t demapper_egress_entry,
    input logic          dec_dmd_tready,
    input logic          watch_pick
);

  localparam int unsigned CREDIT_WIDTH = $clog2(EGRESS_DEPTH + 1);

  logic [OUT_TDATA_WIDTH-1:0] dmd_dec_tdata;
  logic [OUT_TUSER_WIDTH-1:0] dmd_dec_tuser;
  channel_t dmd_dec_tdest;
  logic dmd_dec_tvalid;
  logic egress_ingress_retire_valid;
  channel_t egress_ingress_retire_channel;
  logic [1:0] egress_ingress_credit_return;
  logic egress_regs_retire_valid;
  channel_t egress_regs_retire_channel;
  logic egress_regs_retire_phase_lock;
  logic egress_regs_beat_sent;

  jd_egress u_egress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .demapper_egress_entry        (demapper_egress_entry),
      .dmd_dec_tdata                (dmd_dec_tdata),
      .dmd_dec_tuser                (dmd_dec_tuser),
      .dmd_dec_tdest                (dmd_dec_tdest),
      .dmd_dec_tvalid               (dmd_dec_tvalid),
      .dec_dmd_tready               (dec_dmd_tready),
      .egress_ingress_retire_valid  (egress_ingress_retire_valid),
      .egress_ingress_retire_channel(egress_ingress_retire_channel),
      .egress_ingress_credit_return (egress_ingress_credit_return),
      .egress_regs_retire_valid     (egress_regs_retire_valid),
      .egress_regs_retire_channel   (egress_regs_retire_channel),
      .egress_regs_retire_phase_lock(egress_regs_retire_phase_lock),
      .egress_regs_beat_sent        (egress_regs_beat_sent)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Issue credits as the ingress does, taking one at each retirement
  logic [CREDIT_WIDTH-1:0] credits;
  logic entry_beat;
  logic output_pop;

  assign entry_beat = demapper_egress_entry.retire && demapper_egress_entry.beat_valid;
  assign output_pop = dmd_dec_tvalid && dec_dmd_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDIT_WIDTH'(EGRESS_DEPTH);
    end else begin
      credits <= credits - CREDIT_WIDTH'(demapper_egress_entry.retire)
          + CREDIT_WIDTH'(egress_ingress_credit_return);
    end
  end

  always_comb begin
    if (rst_n && demapper_egress_entry.retire) begin
      assume (credits != '0);
    end
  end

  // Watch one beat, chosen freely, and count the beats ahead of it
  logic watching;
  logic watched_bit;
  logic [CREDIT_WIDTH-1:0] ahead;
  logic [CREDIT_WIDTH-1:0] held;
  logic watched_out;

  assign watched_out = watching && output_pop && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      ahead <= '0;
      held <= '0;
    end else begin
      held <= held + CREDIT_WIDTH'(entry_beat) - CREDIT_WIDTH'(output_pop);
      if (!watching && entry_beat && watch_pick) begin
        watching <= 1'b1;
        ahead <= held - CREDIT_WIDTH'(output_pop);
      end else if (watched_out) begin
        watching <= 1'b0;
      end else if (watching && output_pop) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!watching && entry_beat && watch_pick) begin
      watched_bit <= demapper_egress_entry.beat.tdata[0];
    end
  end

  // Nothing lost, duplicated or reordered, and no credit made up
  always_comb begin
    if (rst_n) begin
      assert (credits <= CREDIT_WIDTH'(EGRESS_DEPTH));
      assert (held <= CREDIT_WIDTH'(EGRESS_DEPTH));
      assert (!output_pop || held != '0);
      assert (!watching || ahead < held);
    end
    if (rst_n && watched_out) begin
      assert (dmd_dec_tdata[0] == watched_bit);
    end
  end

  // Locate the watched beat inside the egress, so that the proof is inductive
  localparam int unsigned ADDRESS_WIDTH = $clog2(EGRESS_DEPTH);

  logic [CREDIT_WIDTH-1:0] output_count;
  logic [CREDIT_WIDTH-1:0] ram_ahead;
  logic [ADDRESS_WIDTH-1:0] watched_address;
  logic watched_stored_bit;

  assign output_count = CREDIT_WIDTH'(u_egress.output_valid[0])
      + CREDIT_WIDTH'(u_egress.output_valid[1]);
  assign ram_ahead = ahead - output_count - CREDIT_WIDTH'(u_egress.read_pending);
  assign watched_address = u_egress.read_pointer + ADDRESS_WIDTH'(ram_ahead);
  assign watched_stored_bit = u_egress.u_fifo_ram.g_macros.g_row[0].g_column[0]
      .g_regfile_128x64.u_macro.u_model.memory[watched_address][0];

  always_comb begin
    if (rst_n) begin
      assert (held == CREDIT_WIDTH'(u_egress.beat_valid_s1) + CREDIT_WIDTH'(u_egress.ram_count)
          + CREDIT_WIDTH'(u_egress.read_pending) + output_count);
      assert (32'(u_egress.ram_count) <= EGRESS_DEPTH);
      assert (ADDRESS_WIDTH'(u_egress.write_pointer - u_egress.read_pointer)
          == ADDRESS_WIDTH'(u_egress.ram_count));
      assert (!u_egress.output_valid[1] || u_egress.output_valid[0]);
      assert (32'(credits) + 32'(held) + 32'(egress_ingress_credit_return)
          + 32'(u_egress.retire_s1 && !u_egress.beat_valid_s1) == EGRESS_DEPTH);
      assert (output_count + CREDIT_WIDTH'(u_egress.read_pending) <= 2);
    end
    if (rst_n && watching) begin
      if (ahead == '0 && output_count != '0) begin
        assert (u_egress.output_beat[0].tdata[0] == watched_bit);
      end else if (ahead == 1 && output_count == 2) begin
        assert (u_egress.output_beat[1].tdata[0] == watched_bit);
      end else if (ahead == output_count && u_egress.read_pending) begin
        assert (u_egress.ram_read_data[0] == watched_bit);
      end else if (ram_ahead < CREDIT_WIDTH'(u_egress.ram_count)) begin
        assert (watched_stored_bit == watched_bit);
      end else begin
        assert (u_egress.beat_valid_s1 && ram_ahead == CREDIT_WIDTH'(u_egress.ram_count));
        assert (u_egress.beat_s1.tdata[0] == watched_bit);
      end
    end
  end

  // Output held while stalled
  logic stalled_s1;
  logic [OUT_TDATA_WIDTH-1:0] stalled_tdata_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_s1 <= 1'b0;
      stalled_tdata_s1 <= '0;
    end else begin
      stalled_s1 <= dmd_dec_tvalid && !dec_dmd_tready;
      stalled_tdata_s1 <= dmd_dec_tdata;
    end
  end

  always_comb begin
    if (rst_n && stalled_s1) begin
      assert (dmd_dec_tvalid && dmd_dec_tdata[0] == stalled_tdata_s1[0]);
    end
  end

  // Reach the watched beat behind two others
  logic [CREDIT_WIDTH-1:0] watched_ahead;

  always_ff @(posedge clk) begin
    if (!watching && entry_beat && watch_pick) begin
      watched_ahead <= held - CREDIT_WIDTH'(output_pop);
    end
  end

  always_comb begin
    cover (rst_n && watched_out && watched_ahead >= 2 && dmd_dec_tdata[0]);
  end

endmodule
