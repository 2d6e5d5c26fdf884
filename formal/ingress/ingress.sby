# Ingress proof at four channels and a four-entry queue

[tasks]
prove
cover
force
span

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
force: mode cover
force: depth 24
span: mode cover
span: depth 54

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL --top ingress_harness jd_pkg.sv jd_ingress.sv ingress_harness.sv
cover: read_slang -D FORMAL --top ingress_harness jd_pkg.sv jd_ingress.sv ingress_harness.sv
force: read_slang -D FORMAL -D RESTART_COVER -G CHANNELS=5 --top ingress_harness jd_pkg.sv jd_ingress.sv ingress_harness.sv
span: read_slang -D FORMAL -D SPAN_COVER --top ingress_harness jd_pkg.sv jd_ingress.sv ingress_harness.sv
prep -top ingress_harness
memory_map
opt -fast

[files]
rtl/jd_pkg.sv
rtl/jd_ingress.sv
formal/ingress/ingress_harness.sv
