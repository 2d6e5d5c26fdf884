rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_ctx_slot.sv
rtl/jd_ctx_slot_checker.sv
rtl/jd_agc_log_rom.sv
rtl/jd_agc_exp_rom.sv
rtl/jd_agc_sample.sv
rtl/jd_agc_power.sv
rtl/jd_agc.sv
rtl/jd_agc_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
+incdir+dv/common
dv/unit/agc/tb_agc.sv
