// Differential pilot window
module jd_frame_sync_window
  import jd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                track_window_search_s10,
    input  logic                track_window_armed_s10,
    input  logic          [1:0] track_window_label_s10,
    input  union_window_t       bank_window_data_s10,
    output logic                window_track_detect_s13,
    output logic                window_bank_write_s14,
    output union_window_t       window_bank_data_s14
);

  localparam int unsigned GROUP_SIZE = 7;
  localparam int unsigned GROUP_COUNT = PILOT_DIFF_LENGTH / GROUP_SIZE;
  localparam int unsigned GROUP_SUM_WIDTH = $clog2(GROUP_SIZE + 1);

  typedef logic [PILOT_DIFF_LENGTH-1:0][1:0] window_t;
  typedef logic [GROUP_SUM_WIDTH-1:0] group_sum_t;
  typedef logic [FRAME_MATCH_WIDTH-1:0] match_sum_t;

  // Build the known differential labels from the pilot labels
  function automatic logic [1:0] pilot_quadrant(logic [1:0] label);
    return {label[1], label[1] ^ label[0]};
  endfunction

  function automatic window_t pilot_differences();
    window_t differences;
    for (int k = 0; k < PILOT_DIFF_LENGTH; k++) begin
      differences[k] = pilot_quadrant(PILOT_LABELS[k+1]) - pilot_quadrant(PILOT_LABELS[k]);
    end
    return differences;
  endfunction

  localparam window_t PILOT_DIFFERENCES = pilot_differences();

  window_t window_next_s10;
  logic [PILOT_DIFF_LENGTH-1:0] window_match_s10;
  group_sum_t [GROUP_COUNT-1:0] group_sum_s10;

  logic search_s11;
  logic search_s12;
  logic search_s13;
  logic armed_s11;
  logic armed_s12;
  group_sum_t [GROUP_COUNT-1:0] group_sum_s11;
  match_sum_t match_sum_s11;
  match_sum_t match_sum_s12;
  window_t window_s11;
  window_t window_s12;
  window_t window_s13;
  logic detect_s13;
  logic unused_window_bits;

  assign unused_window_bits = ^bank_window_data_s10.unused;

  // Shift the newest label in at the top
  assign window_next_s10 = {
    track_window_label_s10, bank_window_data_s10.window[PILOT_DIFF_LENGTH-1:1]
  };

  // Compare against the pilot and sum in groups
  always_comb begin
    for (int k = 0; k < PILOT_DIFF_LENGTH; k++) begin
      window_match_s10[k] = (window_next_s10[k] == PILOT_DIFFERENCES[k]);
    end
    for (int group = 0; group < GROUP_COUNT; group++) begin
      group_sum_s10[group] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        group_sum_s10[group] += group_sum_t'(window_match_s10[group*GROUP_SIZE+k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_s11 <= 1'b0;
      search_s12 <= 1'b0;
      search_s13 <= 1'b0;
      armed_s11  <= 1'b0;
      armed_s12  <= 1'b0;
      detect_s13 <= 1'b0;
    end else begin
      search_s11 <= track_window_search_s10;
      search_s12 <= search_s11;
      search_s13 <= search_s12;
      armed_s11  <= track_window_search_s10 & track_window_armed_s10;
      armed_s12  <= armed_s11;
      detect_s13 <= armed_s12 & (match_sum_s12 >= match_sum_t'(FRAME_DETECT_THRESHOLD));
    end
  end

  always_ff @(posedge clk) begin
    if (track_window_search_s10) begin
      group_sum_s11 <= group_sum_s10;
      window_s11    <= window_next_s10;
    end
  end

  // Add the group sums
  always_comb begin
    match_sum_s11 = '0;
    for (int group = 0; group < GROUP_COUNT; group++) begin
      match_sum_s11 += match_sum_t'(group_sum_s11[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (search_s11) begin
      match_sum_s12 <= match_sum_s11;
      window_s12    <= window_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (search_s12) begin
      window_s13 <= window_s12;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bank_write_s14 <= 1'b0;
    end else begin
      window_bank_write_s14 <= search_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (search_s13) begin
      window_bank_data_s14.unused <= '0;
      window_bank_data_s14.window <= window_s13;
    end
  end

  assign window_track_detect_s13 = detect_s13;

endmodule
