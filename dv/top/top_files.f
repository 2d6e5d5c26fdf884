-f rtl/jd_demod_top.f
-f rtl/jd_checkers.f
-y dv/macros
+libext+.sv
-f dv/top/tb_top.f
