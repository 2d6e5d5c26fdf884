# Error queue proof at four channels and four slots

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
read_slang -D FORMAL --top ctx_queue_harness jd_pkg.sv jd_ram_1r1w.sv jd_ctx_queue.sv ctx_queue_harness.sv
prep -top ctx_queue_harness

[files]
rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_queue.sv
formal/ctx_queue/ctx_queue_harness.sv
