// Host on AXI4-Lite
module tb_host
  import tb_plant_pkg::*;
(
    input  logic        clk,
    output logic [13:0] host_dmd_awaddr,
    output logic [ 2:0] host_dmd_awprot,
    output logic        host_dmd_awvalid,
    input  logic        dmd_host_awready,
    output logic [31:0] host_dmd_wdata,
    output logic [ 3:0] host_dmd_wstrb,
    output logic        host_dmd_wvalid,
    input  logic        dmd_host_wready,
    input  logic [ 1:0] dmd_host_bresp,
    input  logic        dmd_host_bvalid,
    output logic        host_dmd_bready,
    output logic [13:0] host_dmd_araddr,
    output logic [ 2:0] host_dmd_arprot,
    output logic        host_dmd_arvalid,
    input  logic        dmd_host_arready,
    input  logic [31:0] dmd_host_rdata,
    input  logic [ 1:0] dmd_host_rresp,
    input  logic        dmd_host_rvalid,
    output logic        host_dmd_rready
);

  tb_rng rng;
  int max_delay = 0;
  int log_file = 0;
  int writes = 0;
  int reads = 0;
  bit write_busy = 0;
  bit read_busy = 0;

  initial begin
    rng = new(64'd4243);
    host_dmd_awaddr = '0;
    host_dmd_awprot = '0;
    host_dmd_awvalid = 1'b0;
    host_dmd_wdata = '0;
    host_dmd_wstrb = '0;
    host_dmd_wvalid = 1'b0;
    host_dmd_bready = 1'b0;
    host_dmd_araddr = '0;
    host_dmd_arprot = '0;
    host_dmd_arvalid = 1'b0;
    host_dmd_rready = 1'b0;
  end

  function automatic void configure(input longint unsigned seed, input int delay_limit);
    rng = new(seed * 3 + 5);
    max_delay = delay_limit;
  endfunction

  function automatic int draw_delay();
    return max_delay == 0 ? 0 : rng.below(max_delay + 1);
  endfunction

  // Write one word and wait for its response
  task automatic write(input logic [13:0] address, input logic [31:0] data,
                       output logic [1:0] response);
    longint address_cycle;
    longint data_cycle;
    int address_delay;
    int data_delay;
    int response_delay;
    while (write_busy) @(posedge clk);
    write_busy = 1;
    address_delay = draw_delay();
    data_delay = draw_delay();
    response_delay = draw_delay();
    fork
      begin
        repeat (address_delay) @(posedge clk);
        host_dmd_awaddr  <= address;
        host_dmd_awprot  <= 3'b000;
        host_dmd_awvalid <= 1'b1;
        do @(posedge clk); while (!dmd_host_awready);
        address_cycle = edge_index($time);
        host_dmd_awvalid <= 1'b0;
      end
      begin
        repeat (data_delay) @(posedge clk);
        host_dmd_wdata  <= data;
        host_dmd_wstrb  <= 4'hF;
        host_dmd_wvalid <= 1'b1;
        do @(posedge clk); while (!dmd_host_wready);
        data_cycle = edge_index($time);
        host_dmd_wvalid <= 1'b0;
      end
      begin
        repeat (response_delay) @(posedge clk);
        host_dmd_bready <= 1'b1;
      end
    join

    // Take the response
    host_dmd_bready <= 1'b1;
    do @(posedge clk); while (!(dmd_host_bvalid && host_dmd_bready));
    response = dmd_host_bresp;
    host_dmd_bready <= 1'b0;
    writes++;
    if (log_file != 0) begin
      $fdisplay(log_file, "%0d W %04x %08x %0x",
                address_cycle > data_cycle ? address_cycle : data_cycle, address, data, response);
    end
    write_busy = 0;
  endtask

  // Read one word
  task automatic read(input logic [13:0] address, output logic [31:0] data,
                      output logic [1:0] response);
    longint address_cycle;
    int address_delay;
    int response_delay;
    while (read_busy) @(posedge clk);
    read_busy = 1;
    address_delay = draw_delay();
    response_delay = draw_delay();
    fork
      begin
        repeat (address_delay) @(posedge clk);
        host_dmd_araddr  <= address;
        host_dmd_arprot  <= 3'b000;
        host_dmd_arvalid <= 1'b1;
        do @(posedge clk); while (!dmd_host_arready);
        address_cycle = edge_index($time);
        host_dmd_arvalid <= 1'b0;
      end
      begin
        repeat (response_delay) @(posedge clk);
        host_dmd_rready <= 1'b1;
      end
    join

    // Take the data
    host_dmd_rready <= 1'b1;
    do @(posedge clk); while (!(dmd_host_rvalid && host_dmd_rready));
    data = dmd_host_rdata;
    response = dmd_host_rresp;
    host_dmd_rready <= 1'b0;
    reads++;
    if (log_file != 0) begin
      $fdisplay(log_file, "%0d R %04x %08x %0x", address_cycle, address, data, response);
    end
    read_busy = 0;
  endtask

endmodule
