rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ram_1rw.sv
rtl/jd_ctx_bank.sv
rtl/jd_snr_scale_rom.sv
rtl/jd_snr.sv
rtl/jd_hold_buffer.sv
rtl/jd_demapper_8psk.sv
rtl/jd_demapper.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_snr_checker.sv
rtl/jd_hold_buffer_checker.sv
rtl/jd_demapper_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/tb_sram_macro_model.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/output/tb_output.sv
