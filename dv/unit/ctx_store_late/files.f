rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_slot.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_ctx_slot_checker.sv
dv/unit/ctx_store_late/tb_ctx_store_late.sv
