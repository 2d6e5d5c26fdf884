# Ingress proof at four channels and a four-entry queue

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ingress_harness jd_pkg.sv jd_ingress.sv ingress_harness.sv
prep -top ingress_harness
memory_map
opt -fast

[files]
rtl/jd_pkg.sv
rtl/jd_ingress.sv
formal/ingress/ingress_harness.sv
