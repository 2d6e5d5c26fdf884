--timescale 1ps/1ps
+incdir+dv/common
dv/common/tb_axil_host_pkg.sv
dv/common/tb_axil_if.sv
dv/gate/tb_gate_reset.sv
-y dv/macros
+libext+.sv
