rtl/jd_pkg.sv
rtl/jd_cordic_rotate_table_pkg.sv
rtl/jd_cordic_vector_table_pkg.sv
rtl/jd_reset_sync.sv
rtl/jd_ram_1r1w.sv
rtl/jd_ram_1rw.sv
rtl/jd_ctx_bank.sv
rtl/jd_ctx_queue.sv
rtl/jd_ctx_slot.sv
rtl/jd_ingress.sv
rtl/jd_agc_log_rom.sv
rtl/jd_agc_exp_rom.sv
rtl/jd_agc_sample.sv
rtl/jd_agc_power.sv
rtl/jd_agc.sv
rtl/jd_timing_nco.sv
rtl/jd_farrow.sv
rtl/jd_gardner.sv
rtl/jd_timing_hold.sv
rtl/jd_timing.sv
rtl/jd_cordic_rotate_stage.sv
rtl/jd_cordic_rotate.sv
rtl/jd_phase_loop.sv
rtl/jd_iq_correct_stage.sv
rtl/jd_iq_correct.sv
rtl/jd_derotator.sv
rtl/jd_cordic_vector.sv
rtl/jd_freq_est.sv
rtl/jd_phase_decision.sv
rtl/jd_classifier_score.sv
rtl/jd_classifier.sv
rtl/jd_frame_sync_window.sv
rtl/jd_frame_sync_pilot.sv
rtl/jd_frame_sync_iq.sv
rtl/jd_frame_sync.sv
rtl/jd_lock_detector.sv
rtl/jd_phase_detector.sv
rtl/jd_snr_scale_rom.sv
rtl/jd_snr.sv
rtl/jd_hold_buffer.sv
rtl/jd_demapper_8psk.sv
rtl/jd_demapper.sv
rtl/jd_egress.sv
rtl/jd_regs_axil.sv
rtl/jd_regs_config.sv
rtl/jd_regs_status.sv
rtl/jd_regs.sv
rtl/jd_demod_top.sv
