// One-port RAM wrapper against an array model
module tb_ram_1rw_check #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    parameter string NAME = "ram_1rw"
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WORDS32 = (WIDTH + 31) / 32;

  logic enable;
  logic write_enable;
  logic [ADDRESS_WIDTH-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  jd_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit model_written[DEPTH];
  bit check_now;
  bit check_known;
  logic [WIDTH-1:0] expected;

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
    check_now = 1'b0;
    check_known = 1'b0;
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    foreach (model_written[index]) model_written[index] = 1'b0;
    forever begin
      @(negedge clk);

      // Check the last word read, which the wrapper holds until the next read
      if (check_now && check_known && read_data !== expected) begin
        errors++;
        $error("%s: read data %h, expected %h", NAME, read_data, expected);
      end

      // Present one random access
      enable = run && $urandom_range(99) < 80;
      write_enable = $urandom_range(99) < 50;
      address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();
      if (enable && !write_enable) begin
        check_now = 1'b1;
        check_known = model_written[address];
        expected = model[address];
        reads++;
      end
      if (enable && write_enable) begin
        model[address] = write_data;
        model_written[address] = 1'b1;
      end
    end
  end

  final begin
    $display("%s (%0d x %0d): %0d reads, %0d errors", NAME, DEPTH, WIDTH, reads, errors);
  end

endmodule
