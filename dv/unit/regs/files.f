rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/jd_reset_sync.sv
rtl/jd_regs_axil.sv
rtl/jd_regs_config.sv
rtl/jd_regs_status.sv
rtl/jd_regs.sv
rtl/jd_regs_checker.sv
rtl/jd_regs_config_checker.sv
rtl/jd_regs_status_checker.sv
dv/common/tb_axil_host_pkg.sv
dv/common/tb_axil_if.sv
+incdir+dv/unit/regs
+incdir+dv/common
dv/unit/regs/tb_regs.sv
