rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_slot.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_ctx_slot_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/ctx_store_late/tb_ctx_store_late.sv
