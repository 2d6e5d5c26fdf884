// Two-port RAM wrapper
module jd_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask
);

  localparam int unsigned MACRO_MIN_WIDTH = 16;

  // Register-file macros of the PDK
  localparam int unsigned MACRO_KINDS = 3;
  localparam int unsigned MACRO_DEPTH[MACRO_KINDS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTH[MACRO_KINDS] = '{46, 64, 64};

  // Footprint with the 2 um placement halo, in 0.01 um^2
  localparam int unsigned MACRO_FOOTPRINT[MACRO_KINDS] = '{20966, 39552, 46474};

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

  if (WIDTH < MACRO_MIN_WIDTH) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Write whole words with the unmasked bits kept
    // A write of single bits leaves the rest of the port's word undefined, and the
    // equivalence reference holds that as an x.
    always_ff @(posedge clk) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        if (write_enable && (write_address == ADDRESS_WIDTH'(word))) begin
          memory[word] <= (memory[word] & ~write_mask) | (write_data & write_mask);
        end
      end
    end

    // Register the read word
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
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

    logic [FULL_ADDRESS_WIDTH-1:0] read_address_full;
    logic [FULL_ADDRESS_WIDTH-1:0] write_address_full;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [PADDED_WIDTH-1:0] write_mask_padded;
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;
    // The padding bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] read_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the addresses into row and word
    assign read_address_full = FULL_ADDRESS_WIDTH'(read_address);
    assign write_address_full = FULL_ADDRESS_WIDTH'(write_address);
    assign read_row = read_address_full[FULL_ADDRESS_WIDTH-1-:ROW_WIDTH];
    assign write_row = write_address_full[FULL_ADDRESS_WIDTH-1-:ROW_WIDTH];
    assign write_data_padded = PADDED_WIDTH'(write_data);
    assign write_mask_padded = PADDED_WIDTH'(write_mask);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable  = read_enable && (read_row == ROW_WIDTH'(row));
      assign row_write_enable = write_enable && (write_row == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (KIND == 0) begin : g_regfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_regfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_regfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_full[TILE_ADDRESS_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Select the row that was read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_WIDTH-1:0] read_row_s1;

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_s1 <= read_row;
        end
      end

      assign read_data_padded = row_read_data[read_row_s1];
    end else begin : g_single_row
      assign read_data_padded = row_read_data[0];
    end

    assign read_data = read_data_padded[WIDTH-1:0];
  end

endmodule
