// AXI4-Lite host
interface tb_axil_if (
    input logic clk
);
  import tb_axil_host_pkg::*;

  // Bus
  logic [ADDRESS_WIDTH-1:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ADDRESS_WIDTH-1:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  // Settings
  int valid_delay_max = 0;
  int ready_delay_max = 0;
  bit random_prot = 0;
  bit verbose = 0;
  int log_file = 0;

  // Results
  int writes = 0;
  int reads = 0;
  int errors = 0;

  // Cycles of the last access: the later of the AW and W handshakes, the
  // first with BVALID, the AR handshake and the first with RVALID
  longint write_accept_cycle = 0;
  longint write_response_cycle = 0;
  longint read_accept_cycle = 0;
  longint read_data_cycle = 0;

  bit [63:0] random_state = seed_state(1);
  longint cycle = 0;
  longint rising_edges = 0;
  int generation = 0;
  bit write_busy = 0;
  bit read_busy = 0;

  // Publish the edge count at the falling edge, so that a task woken by a
  // rising edge reads a settled number whatever the order of the processes
  always @(posedge clk) rising_edges <= rising_edges + 1;
  always @(negedge clk) cycle <= rising_edges;

  initial idle();

  function automatic void idle();
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  endfunction

  // Seed the delays and set one limit for every channel
  function automatic void configure(input longint unsigned seed, input int delay_limit);
    random_state = seed_state(seed);
    valid_delay_max = delay_limit;
    ready_delay_max = delay_limit;
  endfunction

  function automatic int draw(input int limit);
    if (limit <= 0) return 0;
    random_state = next_random(random_state);
    return int'(random_state % 64'(limit + 1));
  endfunction

  // Drop every access in flight, as at a reset of the bus
  function automatic void cancel();
    generation++;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
  endfunction

  // Write one word and wait for its response
  task automatic write(input logic [ADDRESS_WIDTH-1:0] address, input logic [31:0] data,
                       output logic [1:0] response, input logic [3:0] strobe = 4'hF);
    int           address_delay;
    int           data_delay;
    int           ready_delay;
    int           own_generation;
    bit           response_seen;
    logic   [2:0] protection;
    longint       address_cycle;
    longint       data_cycle;
    while (write_busy) @(posedge clk);
    write_busy = 1;
    own_generation = generation;
    address_delay = draw(valid_delay_max);
    data_delay = draw(valid_delay_max);
    ready_delay = draw(ready_delay_max);
    protection = random_prot ? 3'(draw(7)) : 3'b000;
    response = 2'bxx;
    address_cycle = 0;
    data_cycle = 0;

    // Present address and data, each after its own delay
    bready <= ready_delay == 0;
    fork
      begin
        repeat (address_delay) @(posedge clk);
        if (generation == own_generation) begin
          awaddr  <= address;
          awprot  <= protection;
          awvalid <= 1'b1;
          do @(posedge clk); while (!awready && generation == own_generation);
          address_cycle = cycle;
          awvalid <= 1'b0;
        end
      end
      begin
        repeat (data_delay) @(posedge clk);
        if (generation == own_generation) begin
          wdata  <= data;
          wstrb  <= strobe;
          wvalid <= 1'b1;
          do @(posedge clk); while (!wready && generation == own_generation);
          data_cycle = cycle;
          wvalid <= 1'b0;
        end
      end
    join

    // Hold BREADY low for the drawn delay, then take the response
    if (generation == own_generation) begin
      write_accept_cycle = address_cycle > data_cycle ? address_cycle : data_cycle;
      response_seen = 0;
      repeat (ready_delay) begin
        @(posedge clk);
        if (bvalid && !response_seen) begin
          response_seen = 1;
          write_response_cycle = cycle;
        end
      end
      bready <= 1'b1;
      do begin
        @(posedge clk);
        if (bvalid && !response_seen) begin
          response_seen = 1;
          write_response_cycle = cycle;
        end
      end while (!(bvalid && bready) && generation == own_generation);
    end
    if (generation == own_generation) begin
      response = bresp;
      bready <= 1'b0;
      writes++;
      if (log_file != 0)
        $fdisplay(log_file, "%0d W %04x %08x %0x", write_accept_cycle + 1, address, data, response);
      if (verbose)
        $display(
            "[%0d] host: write %04x %08x strobe %x, %s",
            cycle,
            address,
            data,
            strobe,
            response_name(
                response
            )
        );
    end
    write_busy = 0;
  endtask

  // Read one word
  task automatic read(input logic [ADDRESS_WIDTH-1:0] address, output logic [31:0] data,
                      output logic [1:0] response);
    int         address_delay;
    int         ready_delay;
    int         own_generation;
    bit         response_seen;
    logic [2:0] protection;
    while (read_busy) @(posedge clk);
    read_busy = 1;
    own_generation = generation;
    address_delay = draw(valid_delay_max);
    ready_delay = draw(ready_delay_max);
    protection = random_prot ? 3'(draw(7)) : 3'b000;
    data = 'x;
    response = 2'bxx;

    // Present the address after its delay
    rready <= ready_delay == 0;
    repeat (address_delay) @(posedge clk);
    if (generation == own_generation) begin
      araddr  <= address;
      arprot  <= protection;
      arvalid <= 1'b1;
      do @(posedge clk); while (!arready && generation == own_generation);
      read_accept_cycle = cycle;
      arvalid <= 1'b0;
    end

    // Hold RREADY low for the drawn delay, then take the data
    if (generation == own_generation) begin
      response_seen = 0;
      repeat (ready_delay) begin
        @(posedge clk);
        if (rvalid && !response_seen) begin
          response_seen   = 1;
          read_data_cycle = cycle;
        end
      end
      rready <= 1'b1;
      do begin
        @(posedge clk);
        if (rvalid && !response_seen) begin
          response_seen   = 1;
          read_data_cycle = cycle;
        end
      end while (!(rvalid && rready) && generation == own_generation);
    end
    if (generation == own_generation) begin
      data = rdata;
      response = rresp;
      rready <= 1'b0;
      reads++;
      if (log_file != 0)
        $fdisplay(log_file, "%0d R %04x %08x %0x", read_accept_cycle + 1, address, data, response);
      if (verbose)
        $display("[%0d] host: read %04x %08x, %s", cycle, address, data, response_name(response));
    end
    read_busy = 0;
  endtask

  // Write and compare the response
  task automatic write_check(input logic [ADDRESS_WIDTH-1:0] address, input logic [31:0] data,
                             input logic [1:0] expected = RESP_OKAY,
                             input logic [3:0] strobe = 4'hF);
    logic [1:0] response;
    write(address, data, response, strobe);
    if (response !== expected) begin
      errors++;
      $display("ERROR: [%0d] host: write %04x %08x answered %s, expected %s", cycle, address, data,
               response_name(response), response_name(expected));
    end
  endtask

  // Read and compare data and response
  task automatic read_check(input logic [ADDRESS_WIDTH-1:0] address, input logic [31:0] expected,
                            input logic [1:0] expected_response = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] response;
    read(address, data, response);
    if (response !== expected_response || data !== expected) begin
      errors++;
      $display("ERROR: [%0d] host: read %04x gave %08x %s, expected %08x %s", cycle, address, data,
               response_name(response), expected, response_name(expected_response));
    end
  endtask

  function automatic void summary();
    $display("[%0d] host: %0d writes, %0d reads, %0d errors", cycle, writes, reads, errors);
  endfunction

endinterface
