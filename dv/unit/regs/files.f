rtl/jd_pkg.sv
rtl/jd_reset_sync.sv
rtl/jd_regs.sv
rtl/jd_regs_checker.sv
dv/common/tb_axil_host_pkg.sv
dv/common/tb_axil_if.sv
dv/unit/regs/tb_regs.sv
