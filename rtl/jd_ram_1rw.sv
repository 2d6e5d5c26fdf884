// One-port RAM wrapper
module jd_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // One-port SRAM macros of the PDK
  localparam int unsigned MACRO_KINDS = 9;
  localparam int unsigned MACRO_DEPTH[MACRO_KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTH[MACRO_KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // Footprint with the 2 um placement halo, in 0.01 um^2
  localparam int unsigned MACRO_FOOTPRINT[MACRO_KINDS] = '{
      14455,
      17110,
      18630,
      189230,
      53043,
      56856,
      59478,
      327800,
      415070
  };

  // Pick the macro with the smallest total footprint
  // The function runs only at elaboration, so line coverage never counts it.
  /* verilator coverage_off */
  function automatic int unsigned pick_macro();
    int unsigned best_kind = 0;
    int unsigned best_cost = 0;
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      int unsigned rows = (DEPTH + MACRO_DEPTH[kind] - 1) / MACRO_DEPTH[kind];
      int unsigned columns = (WIDTH + MACRO_WIDTH[kind] - 1) / MACRO_WIDTH[kind];
      int unsigned cost = rows * columns * MACRO_FOOTPRINT[kind];
      if (kind == 0 || cost < best_cost) begin
        best_kind = kind;
        best_cost = cost;
      end
    end
    return best_kind;
  endfunction
  /* verilator coverage_on */

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Write or read the array
    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        memory[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_data <= memory[address];
      end
    end

  end else begin : g_macros
    localparam int unsigned KIND = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[KIND];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[KIND];
    localparam int unsigned TILE_ADDRESS_WIDTH = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDRESS_WIDTH = TILE_ADDRESS_WIDTH + ROW_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [FULL_ADDRESS_WIDTH-1:0] address_full;
    logic [ROW_WIDTH-1:0] row_selected;
    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
    // The padding bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] read_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into row and word
    assign address_full = FULL_ADDRESS_WIDTH'(address);
    assign row_selected = address_full[FULL_ADDRESS_WIDTH-1-:ROW_WIDTH];
    assign write_data_padded = PADDED_WIDTH'(write_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_selected == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (KIND == 0) begin : g_ram_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_ram_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 2) begin : g_ram_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 3) begin : g_ram_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 4) begin : g_ram_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 5) begin : g_ram_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 6) begin : g_ram_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 7) begin : g_ram_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Select the row that was read
    // Decode the existing rows one-hot, so that a read past the last row
    // selects none and returns zero rather than an unknown word.
    if (ROWS > 1) begin : g_row_select
      logic [ROWS-1:0] read_rows_s1;

      always_ff @(posedge clk) begin
        if (enable && !write_enable) begin
          for (int unsigned row = 0; row < ROWS; row++) begin
            read_rows_s1[row] <= row_selected == ROW_WIDTH'(row);
          end
        end
      end

      always_comb begin
        read_data_padded = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          read_data_padded |= {PADDED_WIDTH{read_rows_s1[row]}} & row_read_data[row];
        end
      end
    end else begin : g_single_row
      assign read_data_padded = row_read_data[0];
    end

    assign read_data = read_data_padded[WIDTH-1:0];
  end

endmodule
