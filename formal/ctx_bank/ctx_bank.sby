# Newest-value proof of the context bank at four channels

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL --top ctx_bank_harness jd_pkg.sv jd_ram_1r1w.sv jd_ctx_bank.sv ctx_bank_harness.sv
prep -top ctx_bank_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
formal/ctx_bank/ctx_bank_harness.sv
