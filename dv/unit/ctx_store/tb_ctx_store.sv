// Context store unit test
module tb_ctx_store;

  localparam int unsigned PHASE_CYCLES = 4000;
  localparam int unsigned BANKS = 4;
  localparam int unsigned QUEUES = 3;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned RAMS = 13;
  localparam int unsigned QUEUE_LATENCIES[5] = '{15, 0, 7, 1, 15};
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;
  logic rst_n;
  logic run;
  int unsigned producer_latency;
  int unsigned bank_errors[BANKS];
  int unsigned bank_passes[BANKS];
  int unsigned bank_clears[BANKS];
  int unsigned bank_wipe_reads[BANKS];
  int unsigned queue_errors[QUEUES];
  int unsigned queue_reads[QUEUES];
  int unsigned queue_row_checks[QUEUES];
  int unsigned queue_clears[QUEUES];
  int unsigned queue_wipe_reads[QUEUES];
  logic [QUEUES-1:0] queue_busy;
  int unsigned slot_errors[SLOTS];
  int unsigned slot_reads[SLOTS];
  int unsigned ram_errors[RAMS];
  int unsigned ram_reads[RAMS];

  // Banks at 4 and 64 channels, writing at R+2 and R+5, words in flops and register files,
  // two of them with a clear word other than zero
  tb_ctx_bank_owner #(
      .WIDTH       (12),
      .NUM_CHANNELS(4),
      .WRITE_STAGE (2),
      .SPACING     (1),
      .NAME        ("bank 4ch R+2 flops")
  ) u_bank_4_r2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (bank_errors[0]),
      .passes    (bank_passes[0]),
      .clears    (bank_clears[0]),
      .wipe_reads(bank_wipe_reads[0])
  );

  tb_ctx_bank_owner #(
      .WIDTH       (16),
      .NUM_CHANNELS(4),
      .WRITE_STAGE (5),
      .SPACING     (jd_pkg::MIN_SPACING),
      .CLEAR_WORD  (16'ha5c3),
      .NAME        ("bank 4ch R+5 clear word a5c3")
  ) u_bank_4_r5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (bank_errors[1]),
      .passes    (bank_passes[1]),
      .clears    (bank_clears[1]),
      .wipe_reads(bank_wipe_reads[1])
  );

  tb_ctx_bank_owner #(
      .WIDTH       (190),
      .NUM_CHANNELS(64),
      .WRITE_STAGE (2),
      .SPACING     (1),
      .CLEAR_WORD  (190'({6{32'h9e37_79b9}})),
      .NAME        ("bank 64ch R+2 clear word 9e3779b9")
  ) u_bank_64_r2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (bank_errors[2]),
      .passes    (bank_passes[2]),
      .clears    (bank_clears[2]),
      .wipe_reads(bank_wipe_reads[2])
  );

  tb_ctx_bank_owner #(
      .WIDTH       (118),
      .NUM_CHANNELS(64),
      .WRITE_STAGE (5),
      .SPACING     (jd_pkg::MIN_SPACING),
      .NAME        ("bank 64ch R+5")
  ) u_bank_64_r5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (bank_errors[3]),
      .passes    (bank_passes[3]),
      .clears    (bank_clears[3]),
      .wipe_reads(bank_wipe_reads[3])
  );

  // Error queues at the four-cycle spacing, rows in register files and in flops
  tb_ctx_queue_agent #(
      .WIDTH       (12),
      .NUM_CHANNELS(4),
      .NAME        ("queue 4ch")
  ) u_queue_4 (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .producer_latency(producer_latency),
      .errors          (queue_errors[0]),
      .reads           (queue_reads[0]),
      .row_checks      (queue_row_checks[0]),
      .clears          (queue_clears[0]),
      .wipe_reads      (queue_wipe_reads[0]),
      .busy            (queue_busy[0])
  );

  tb_ctx_queue_agent #(
      .WIDTH       (24),
      .NUM_CHANNELS(64),
      .NAME        ("queue 64ch")
  ) u_queue_64 (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .producer_latency(producer_latency),
      .errors          (queue_errors[1]),
      .reads           (queue_reads[1]),
      .row_checks      (queue_row_checks[1]),
      .clears          (queue_clears[1]),
      .wipe_reads      (queue_wipe_reads[1]),
      .busy            (queue_busy[1])
  );

  tb_ctx_queue_agent #(
      .WIDTH       (3),
      .NUM_CHANNELS(8),
      .NAME        ("queue 8ch flops")
  ) u_queue_flops (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .producer_latency(producer_latency),
      .errors          (queue_errors[2]),
      .reads           (queue_reads[2]),
      .row_checks      (queue_row_checks[2]),
      .clears          (queue_clears[2]),
      .wipe_reads      (queue_wipe_reads[2]),
      .busy            (queue_busy[2])
  );

  // Pending slots, back to back and at the four-cycle spacing
  tb_ctx_slot_agent #(
      .WIDTH       (6),
      .NUM_CHANNELS(4),
      .COUNT_WIDTH (6),
      .SPACING     (1),
      .NAME        ("slot 4ch flops")
  ) u_slot_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(slot_errors[0]),
      .reads (slot_reads[0])
  );

  tb_ctx_slot_agent #(
      .WIDTH       (120),
      .NUM_CHANNELS(64),
      .SPACING     (jd_pkg::MIN_SPACING),
      .NAME        ("slot 64ch")
  ) u_slot_64 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(slot_errors[1]),
      .reads (slot_reads[1])
  );

  // RAM wrappers in flops and in every macro tiling, on both sides of 16 bits
  tb_ram_1r1w_check #(
      .WIDTH(15),
      .DEPTH(64),
      .NAME ("1r1w flops")
  ) u_ram_1r1w_flops (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[0]),
      .reads (ram_reads[0])
  );

  tb_ram_1r1w_check #(
      .WIDTH(16),
      .DEPTH(64),
      .NAME ("1r1w regfile 16 bits")
  ) u_ram_1r1w_16 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[12]),
      .reads (ram_reads[12])
  );

  tb_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(64),
      .NAME ("1r1w regfile 64x64")
  ) u_ram_1r1w_64x64 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[1]),
      .reads (ram_reads[1])
  );

  tb_ram_1r1w_check #(
      .WIDTH(24),
      .DEPTH(256),
      .NAME ("1r1w regfile 128x64")
  ) u_ram_1r1w_128x64 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[2]),
      .reads (ram_reads[2])
  );

  tb_ram_1r1w_check #(
      .WIDTH(138),
      .DEPTH(32),
      .NAME ("1r1w regfile 32x46")
  ) u_ram_1r1w_32x46 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[3]),
      .reads (ram_reads[3])
  );

  tb_ram_1rw_check #(
      .WIDTH(20),
      .DEPTH(128),
      .NAME ("1rw flops")
  ) u_ram_1rw_flops (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[4]),
      .reads (ram_reads[4])
  );

  tb_ram_1rw_check #(
      .WIDTH(20),
      .DEPTH(4608),
      .NAME ("1rw sram 256x32")
  ) u_ram_1rw_256x32 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[5]),
      .reads (ram_reads[5])
  );

  tb_ram_1rw_check #(
      .WIDTH(100),
      .DEPTH(4000),
      .NAME ("1rw sram 2048x39")
  ) u_ram_1rw_2048x39 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[6]),
      .reads (ram_reads[6])
  );

  tb_ram_1rw_check #(
      .WIDTH(256),
      .DEPTH(64),
      .NAME ("1rw sram 64x28")
  ) u_ram_1rw_64x28 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[7]),
      .reads (ram_reads[7])
  );

  tb_ram_1rw_check #(
      .WIDTH(64),
      .DEPTH(128),
      .NAME ("1rw sram 128x64")
  ) u_ram_1rw_128x64 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[8]),
      .reads (ram_reads[8])
  );

  tb_ram_1rw_check #(
      .WIDTH(34),
      .DEPTH(256),
      .NAME ("1rw sram 256x34")
  ) u_ram_1rw_256x34 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[9]),
      .reads (ram_reads[9])
  );

  tb_ram_1rw_check #(
      .WIDTH(256),
      .DEPTH(256),
      .NAME ("1rw sram 256x256")
  ) u_ram_1rw_256x256 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[10]),
      .reads (ram_reads[10])
  );

  tb_ram_1rw_check #(
      .WIDTH(21),
      .DEPTH(2000),
      .NAME ("1rw sram mixed")
  ) u_ram_1rw_mixed (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[11]),
      .reads (ram_reads[11])
  );

  // Name the storage each wrapper chose, so a wrong choice fails the build
  initial begin
    $display("tb_ctx_store: 15-bit RAM in flops of %0d words, 16-bit RAM in macro kind %0d",
             $size(u_ram_1r1w_flops.u_ram.g_flops.memory), u_ram_1r1w_16.u_ram.g_macros.KIND);
    $display("tb_ctx_store: queue rows of %0d bits in flops, of %0d bits in macro kind %0d",
             $bits(u_queue_flops.u_queue.u_ram.read_data),
             $bits(u_queue_4.u_queue.u_ram.read_data), u_queue_4.u_queue.u_ram.g_macros.KIND);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $error("tb_ctx_store: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Stop traffic and let every producer finish
  task automatic quiesce();
    run = 1'b0;
    wait_cycles(2);
    while (queue_busy != '0) begin
      wait_cycles(1);
    end
    wait_cycles(2);
  endtask

  // Reset asynchronously between clock edges
  task automatic pulse_reset(input int unsigned cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    wait_cycles(cycles);
    #2;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned errors;
    int unsigned passes;
    int unsigned thin_stores;
    int unsigned queue_total;
    int unsigned row_total;
    int unsigned slot_total;
    int unsigned ram_total;
    run = 1'b0;
    producer_latency = QUEUE_LATENCIES[0];
    rst_n = 1'b0;
    $display("tb_ctx_store: reset");
    wait_cycles(4);
    #2;
    rst_n = 1'b1;

    // Run with every producer latency the queue allows
    foreach (QUEUE_LATENCIES[phase]) begin
      producer_latency = QUEUE_LATENCIES[phase];
      $display("tb_ctx_store: phase %0d, queue producer latency %0d", phase, producer_latency);
      run = 1'b1;
      wait_cycles(PHASE_CYCLES);
      if (phase == 2) begin
        $display("tb_ctx_store: reset in mid-traffic");
        pulse_reset(3);
        wait_cycles(PHASE_CYCLES);
      end
      quiesce();
    end

    // Add up the agents' results
    errors = 0;
    passes = 0;
    thin_stores = 0;
    queue_total = 0;
    row_total = 0;
    slot_total = 0;
    ram_total = 0;
    foreach (bank_errors[index]) begin
      errors += bank_errors[index];
      passes += bank_passes[index];
      if (bank_clears[index] == 0 || bank_wipe_reads[index] == 0) begin
        thin_stores++;
        $error("tb_ctx_store: bank %0d saw %0d clears and %0d reads in a wipe window", index,
               bank_clears[index], bank_wipe_reads[index]);
      end
    end
    foreach (queue_errors[index]) begin
      errors += queue_errors[index];
      if (queue_clears[index] == 0 || queue_wipe_reads[index] == 0) begin
        thin_stores++;
        $error("tb_ctx_store: queue %0d saw %0d clears and %0d reads in a wipe window", index,
               queue_clears[index], queue_wipe_reads[index]);
      end
      queue_total += queue_reads[index];
      row_total += queue_row_checks[index];
    end
    foreach (slot_errors[index]) begin
      errors += slot_errors[index];
      slot_total += slot_reads[index];
    end
    foreach (ram_errors[index]) begin
      errors += ram_errors[index];
      ram_total += ram_reads[index];
    end
    $display(
        "tb_ctx_store: %0d bank passes, %0d queue reads, %0d queue row slots, %0d slot reads, %0d RAM reads",
        passes, queue_total, row_total, slot_total, ram_total);
    if (errors == 0 && thin_stores == 0 && passes > 0 && queue_total > 0 && row_total > 0 && slot_total > 0
        && ram_total > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb_ctx_store: %0d errors", errors);
    end
    $finish;
  end

endmodule
