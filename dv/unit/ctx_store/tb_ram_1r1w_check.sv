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
      .write_mask   ('1)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit model_written[DEPTH];
  bit check_now;
  bit check_known;
  logic [WIDTH-1:0] expected;
  int unsigned same_address;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] wide;
    for (int unsigned index = 0; index < WORDS32; index++) begin
      wide[index*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    same_address = 0;
    check_now = 1'b0;
    check_known = 1'b0;
    read_enable = 1'b0;
    read_address = '0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    foreach (model_written[index]) model_written[index] = 1'b0;
    forever begin
      @(negedge clk);

      // Check the last word read, which the wrapper holds until the next read
      if (check_now && check_known && read_data !== expected) begin
        errors++;
        $error("%s: read data %h, expected %h", NAME, read_data, expected);
      end

      // Present a random read and write, sometimes to one address
      read_enable = run && $urandom_range(99) < 70;
      write_enable = run && $urandom_range(99) < 60;
      read_address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_address = ($urandom_range(99) < 20) ? read_address :
          ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();
      if (read_enable) begin
        check_now = 1'b1;
        check_known = model_written[read_address];
        expected = model[read_address];
        reads++;
        if (write_enable && write_address == read_address) begin
          same_address++;
        end
      end
      if (write_enable) begin
        model[write_address] = write_data;
        model_written[write_address] = 1'b1;
      end
    end
  end

  final begin
    $display("%s (%0d x %0d): %0d reads, %0d with a write to the same address, %0d errors", NAME,
             DEPTH, WIDTH, reads, same_address, errors);
  end

endmodule
