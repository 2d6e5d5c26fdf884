// Clock, watchdog and failure report

// Include this file after the declarations of clk, cycle, errors and WATCHDOG_CYCLES and ahead of
// the stimulus. Moving the include moves its two processes in the process order, which changes
// the random seeds of every process after it.

// Run the clock
initial begin
  clk = 1'b0;
  forever #1 clk = !clk;
end

// Count cycles and stop a hung test
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG_CYCLES) begin
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $error("watchdog");
    $finish;
  end
end

// Report a failure
function automatic void fail(input string message);
  errors++;
  if (errors <= 20) begin
    $display("ERROR at cycle %0d: %s", cycle, message);
  end
endfunction
