--timescale 1ps/1ps
dv/gate/tb_gate_reset.sv
-y dv/macros
+libext+.sv
