rtl/jd_agc_checker.sv
rtl/jd_ctx_bank_checker.sv
rtl/jd_ctx_queue_checker.sv
rtl/jd_ctx_slot_checker.sv
rtl/jd_classifier_checker.sv
rtl/jd_demapper_checker.sv
rtl/jd_derotator_checker.sv
rtl/jd_egress_checker.sv
rtl/jd_frame_sync_checker.sv
rtl/jd_freq_est_checker.sv
rtl/jd_hold_buffer_checker.sv
rtl/jd_ingress_checker.sv
rtl/jd_lock_detector_checker.sv
rtl/jd_phase_detector_checker.sv
rtl/jd_regs_checker.sv
rtl/jd_regs_config_checker.sv
rtl/jd_snr_checker.sv
rtl/jd_timing_checker.sv
rtl/jd_timing_nco_checker.sv
rtl/jd_regs_status_checker.sv
rtl/jd_demod_top_checker.sv
rtl/jd_demod_flow_checker.sv
