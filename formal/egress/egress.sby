# Egress FIFO proof at full depth with one watched beat

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top egress_harness jd_pkg.sv jd_ram_1r1w.sv jd_egress.sv tb_regfile_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv egress_harness.sv
prep -top egress_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_egress.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
formal/egress/egress_harness.sv
