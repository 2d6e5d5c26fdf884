rtl/jd_pkg.sv
rtl/jd_cordic_rotate_table_pkg.sv
rtl/jd_cordic_rotate_stage.sv
rtl/jd_cordic_rotate.sv
dv/unit/cordic_rotate/tb_cordic_rotate.sv
