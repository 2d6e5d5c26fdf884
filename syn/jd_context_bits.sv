// Context width probe
module jd_context_bits (
    output logic [31:0] context_bits
);

  assign context_bits = 32'(jd_pkg::CONTEXT_BITS_TOTAL);

endmodule
