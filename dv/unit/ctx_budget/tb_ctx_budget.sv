// Context budget test
module tb_ctx_budget;
  import jd_pkg::*;

  typedef struct {
    string       name;
    int unsigned bits;
    int unsigned budget;
    int unsigned specified;
    bit          reserved;
  } bank_t;

  // The timing recovery's hold pair is two flops per channel outside the banks
  localparam int unsigned HOLD_PAIR_BITS = 2;

  // Sum the bank structs
  localparam int unsigned INGRESS_BITS = $bits(sample_count_t) + $bits(commit_record_t);
  localparam int unsigned AGC_SLOT_BITS = $bits(agc_gain_ctx_t) + $bits(agc_slot_ctx_t);
  localparam int unsigned AGC_BITS = AGC_SLOT_BITS + $bits(agc_power_ctx_t);
  localparam int unsigned TIMING_QUEUE_BITS = ERROR_SLOTS * $bits(timing_error_t);
  localparam int unsigned TIMING_BITS = $bits(timing_ctx_t) + TIMING_QUEUE_BITS + HOLD_PAIR_BITS;
  localparam int unsigned PHASE_QUEUE_BITS = ERROR_SLOTS * $bits(loop_error_t);
  localparam int unsigned UPDATE_BITS = $bits(update_slot_ctx_t) + $bits(update_store_t);
  localparam int unsigned DEROTATOR_BITS = $bits(derotator_ctx_t) + PHASE_QUEUE_BITS + UPDATE_BITS;
  localparam int unsigned FRAME_BITS = $bits(frame_track_ctx_t) + $bits(frame_pilot_ctx_t);
  localparam int unsigned OUTPUT_BITS = $bits(snr_ctx_t) + $bits(hold_ctx_t);
  localparam int unsigned LOCK_BITS = $bits(lock_ctx_t);
  localparam int unsigned UNION_BITS = $bits(union_ctx_t);

  bank_t       banks        [$];
  int unsigned total;
  int unsigned specified_total;
  int unsigned budget_total;
  int unsigned errors;
  string       note;

  // Pad a name to a column
  function automatic string padded(string text, int unsigned width);
    string result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  initial begin
    // List the banks with the widths that the unit chapters give
    banks.push_back('{"ingress count and commit", INGRESS_BITS, INGRESS_CONTEXT_BUDGET, 14, 1'b0});
    banks.push_back('{"gain control", AGC_BITS, AGC_CONTEXT_BUDGET, 56, 1'b0});
    banks.push_back('{"timing recovery", TIMING_BITS, TIMING_CONTEXT_BUDGET, 172, 1'b0});
    banks.push_back('{"derotator and phase loop", DEROTATOR_BITS, DEROTATOR_CONTEXT_BUDGET, 140,
                    1'b0});
    banks.push_back('{"lock detector", LOCK_BITS, LOCK_CONTEXT_BUDGET, 26, 1'b0});
    banks.push_back('{"frame and slip", FRAME_BITS, FRAME_CONTEXT_BUDGET, 72, 1'b0});
    banks.push_back('{"SNR and output", OUTPUT_BITS, OUTPUT_CONTEXT_BUDGET, 40, 1'b0});
    banks.push_back('{"shared union", UNION_BITS, UNION_CONTEXT_BUDGET, 120, 1'b0});

    // Print each bank beside its budget
    $display("%s %6s %8s", padded("Bank", 26), "Bits", "Budget");
    total = 0;
    specified_total = 0;
    budget_total = 0;
    errors = 0;
    foreach (banks[i]) begin
      note = banks[i].reserved ? "  reserved width, no struct yet" : "";
      $display("%s %6d %8d%s", padded(banks[i].name, 26), banks[i].bits, banks[i].budget, note);
      if (banks[i].bits > banks[i].budget) begin
        $display("ERROR: cycle 0: %s is over its budget", banks[i].name);
        errors++;
      end
      if (banks[i].bits != banks[i].specified) begin
        $display("ERROR: cycle 0: %s has %0d bits, the specification gives %0d", banks[i].name,
                 banks[i].bits, banks[i].specified);
        errors++;
      end
      total += banks[i].bits;
      specified_total += banks[i].specified;
      budget_total += banks[i].budget;
    end
    $display("%s %6d %8d", padded("total", 26), total, budget_total);
    $display("%s %6s %8d", padded("limit", 26), "", CONTEXT_BITS_LIMIT);
    $display("context: %0d of %0d bits per channel", total, CONTEXT_BITS_LIMIT);

    // Check the total against the limit and the package
    if (CONTEXT_BITS_LIMIT != 640) begin
      $display("ERROR: cycle 0: the package limit is %0d, not 640", CONTEXT_BITS_LIMIT);
      errors++;
    end
    if (total > 640) begin
      $display("ERROR: cycle 0: %0d bits per channel is over the 640-bit limit", total);
      errors++;
    end
    if (budget_total > CONTEXT_BITS_LIMIT) begin
      $display("ERROR: cycle 0: the budgets sum to %0d, over the limit", budget_total);
      errors++;
    end
    if (total != specified_total) begin
      $display("ERROR: cycle 0: the structs sum to %0d, the unit chapters give %0d", total,
               specified_total);
      errors++;
    end
    if (total != CONTEXT_BITS_TOTAL) begin
      $display("ERROR: cycle 0: the structs sum to %0d, the package total is %0d", total,
               CONTEXT_BITS_TOTAL);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
