// Two-port RAM wrapper against an array model
module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    parameter string NAME = "ram_1r1w"
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WORDS32 = (WIDTH + 31) / 32;

  logic read_enable;
  logic [ADDRESS_WIDTH-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] write_mask;

  jd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] model_known[DEPTH];
  bit check_now;
  logic [WIDTH-1:0] check_known;
  logic [WIDTH-1:0] expected;
  int unsigned same_address;
  int unsigned masked_writes;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] wide;
    for (int unsigned index = 0; index < WORDS32; index++) begin
      wide[index*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  // Mask every bit, random bits or one field of up to 16 bits
  function automatic logic [WIDTH-1:0] random_mask();
    int unsigned kind = $urandom_range(2);
    int unsigned field_width;
    int unsigned field_low;
    if (kind == 0) begin
      return '1;
    end
    if (kind == 1) begin
      return random_word();
    end
    field_width = $urandom_range((WIDTH < 16) ? WIDTH : 16, 1);
    field_low   = $urandom_range(WIDTH - field_width);
    return (((WIDTH)'(1) << field_width) - 1'b1) << field_low;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    same_address = 0;
    masked_writes = 0;
    check_now = 1'b0;
    check_known = '0;
    read_enable = 1'b0;
    read_address = '0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    write_mask = '0;
    foreach (model_known[index]) model_known[index] = '0;
    forever begin
      @(negedge clk);

      // Check the written bits of the last word read, held until the next read
      if (check_now && (read_data & check_known) !== (expected & check_known)) begin
        errors++;
        $error("%s: read data %h, expected %h in the bits %h", NAME, read_data, expected,
               check_known);
      end

      // Present a random read and write, sometimes to one address
      read_enable = run && $urandom_range(99) < 70;
      write_enable = run && $urandom_range(99) < 60;
      read_address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_address = ($urandom_range(99) < 20) ? read_address :
          ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();
      write_mask = random_mask();
      if (read_enable) begin
        check_now = 1'b1;
        check_known = model_known[read_address];
        expected = model[read_address];
        reads++;
        if (write_enable && write_address == read_address) begin
          same_address++;
        end
      end
      if (write_enable) begin
        model[write_address] = (model[write_address] & ~write_mask) | (write_data & write_mask);
        model_known[write_address] |= write_mask;
        if (write_mask != '1) begin
          masked_writes++;
        end
      end
    end
  end

  final begin
    $display(
        "%s (%0d x %0d): %0d reads, %0d with a write to the same address, %0d masked writes, %0d errors",
        NAME, DEPTH, WIDTH, reads, same_address, masked_writes, errors);
  end

endmodule
