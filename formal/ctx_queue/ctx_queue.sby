# Error queue proof with sweep and wipe at four channels and four slots, rows in flops and in a register file

[tasks]
prove
cover
macro

[options]
prove: mode prove
macro: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
macro: abc pdr
cover: smtbmc yices

[script]
~macro: read_slang -D FORMAL --top ctx_queue_harness jd_pkg.sv jd_ram_1r1w.sv jd_ctx_queue.sv ctx_queue_harness.sv
macro: read_slang -D FORMAL --top ctx_queue_harness -G WIDTH=4 jd_pkg.sv jd_ram_1r1w.sv jd_ctx_queue.sv tb_regfile_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ctx_queue_harness.sv
prep -top ctx_queue_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_queue.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
formal/ctx_queue/ctx_queue_harness.sv
