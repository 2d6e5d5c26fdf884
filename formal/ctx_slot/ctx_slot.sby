# Pending slot proof at four channels

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ctx_slot_harness jd_pkg.sv jd_ram_1r1w.sv jd_ctx_slot.sv ctx_slot_harness.sv
prep -top ctx_slot_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_slot.sv
formal/ctx_slot/ctx_slot_harness.sv
