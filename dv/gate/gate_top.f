--timescale 1ps/1ps
+incdir+dv/top
+incdir+dv/common
rtl/jd_pkg.sv
-y dv/macros
+libext+.sv
-f dv/top/tb_top.f
