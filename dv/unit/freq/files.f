rtl/jd_pkg.sv
rtl/jd_cordic_vector_table_pkg.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ctx_bank.sv
rtl/jd_cordic_vector.sv
rtl/jd_frame_sync_window.sv
rtl/jd_frame_sync_pilot.sv
rtl/jd_frame_sync_iq.sv
rtl/jd_freq_est.sv
rtl/jd_phase_decision.sv
rtl/jd_classifier_score.sv
rtl/jd_classifier.sv
rtl/jd_frame_sync.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_classifier_checker.sv
rtl/jd_frame_sync_checker.sv
rtl/jd_freq_est_checker.sv
dv/macros/tb_regfile_macro_model.sv
dv/macros/tb_sram_macro_model.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
+incdir+dv/common
dv/unit/frame/tb_frame_pkg.sv
dv/unit/freq/tb_freq_model_pkg.sv
dv/unit/freq/tb_freq.sv
