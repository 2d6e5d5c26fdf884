rtl/jd_pkg.sv
rtl/jd_cordic_rotate_table_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_slot.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_ctx_slot_checker.sv
rtl/jd_derotator_checker.sv
rtl/jd_cordic_rotate_stage.sv
rtl/jd_cordic_rotate.sv
rtl/jd_phase_loop.sv
rtl/jd_iq_correct_stage.sv
rtl/jd_iq_correct.sv
rtl/jd_derotator.sv
rtl/jd_phase_decision.sv
rtl/jd_lock_detector.sv
rtl/jd_lock_detector_checker.sv
rtl/jd_phase_detector.sv
rtl/jd_phase_detector_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/targets/tb_targets.sv
