rtl/jd_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ram_1rw.sv
rtl/jd_ctx_bank.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_slot.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_ctx_slot_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/tb_sram_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
dv/unit/ctx_store/tb_ram_1r1w_check.sv
dv/unit/ctx_store/tb_ram_1rw_check.sv
dv/unit/ctx_store/tb_ctx_bank_owner.sv
dv/unit/ctx_store/tb_ctx_queue_agent.sv
dv/unit/ctx_store/tb_ctx_slot_agent.sv
dv/unit/ctx_store/tb_ctx_store.sv
