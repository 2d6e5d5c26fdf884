# Newest-value and wipe proof of the context bank at four channels, words in flops and in a register file

[tasks]
prove
bmc
macro
cover

[options]
prove: mode prove
macro: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
macro: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
~macro: read_slang -D FORMAL --top ctx_bank_harness jd_pkg.sv jd_ram_1r1w.sv jd_ctx_bank.sv ctx_bank_harness.sv
macro: read_slang -D FORMAL --top ctx_bank_harness -G WIDTH=16 jd_pkg.sv jd_ram_1r1w.sv jd_ctx_bank.sv tb_regfile_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ctx_bank_harness.sv
prep -top ctx_bank_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
formal/ctx_bank/ctx_bank_harness.sv
