rtl/jd_pkg.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_timing_nco.sv
rtl/jd_farrow.sv
rtl/jd_gardner.sv
rtl/jd_timing_hold.sv
rtl/jd_timing.sv
rtl/jd_timing_checker.sv
rtl/jd_timing_nco_checker.sv
+incdir+dv/common
dv/unit/timing/tb_timing.sv
