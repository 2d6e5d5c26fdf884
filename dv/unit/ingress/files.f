+incdir+dv/common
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
rtl/jd_ingress.sv
rtl/jd_ingress_checker.sv
rtl/jd_egress.sv
rtl/jd_egress_checker.sv
dv/common/tb_axil_host_pkg.sv
dv/common/tb_axil_if.sv
dv/unit/ingress/tb_ingress.sv
