# Equivalence of planted fault 83

# The commit's apply count is a 6-bit sample count, so adding or subtracting the lead of 32 gives the same value

# Read the frame sync with its RAM macros as black boxes
[gold]
read_slang --top jd_frame_sync --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 gold/rtl/jd_pkg.sv gold/rtl/jd_cordic_vector_table_pkg.sv gold/rtl/jd_cordic_rotate_table_pkg.sv gold/rtl/jd_agc.sv gold/rtl/jd_agc_exp_rom.sv gold/rtl/jd_agc_log_rom.sv gold/rtl/jd_agc_power.sv gold/rtl/jd_agc_sample.sv gold/rtl/jd_classifier.sv gold/rtl/jd_classifier_score.sv gold/rtl/jd_cordic_rotate.sv gold/rtl/jd_cordic_rotate_stage.sv gold/rtl/jd_cordic_vector.sv gold/rtl/jd_ctx_bank.sv gold/rtl/jd_ctx_queue.sv gold/rtl/jd_ctx_slot.sv gold/rtl/jd_demapper.sv gold/rtl/jd_demapper_8psk.sv gold/rtl/jd_derotator.sv gold/rtl/jd_egress.sv gold/rtl/jd_farrow.sv gold/rtl/jd_frame_sync.sv gold/rtl/jd_frame_sync_iq.sv gold/rtl/jd_frame_sync_pilot.sv gold/rtl/jd_frame_sync_window.sv gold/rtl/jd_freq_est.sv gold/rtl/jd_gardner.sv gold/rtl/jd_hold_buffer.sv gold/rtl/jd_ingress.sv gold/rtl/jd_iq_correct.sv gold/rtl/jd_iq_correct_stage.sv gold/rtl/jd_lock_detector.sv gold/rtl/jd_phase_decision.sv gold/rtl/jd_phase_detector.sv gold/rtl/jd_phase_loop.sv gold/rtl/jd_ram_1r1w.sv gold/rtl/jd_ram_1rw.sv gold/rtl/jd_regs.sv gold/rtl/jd_regs_axil.sv gold/rtl/jd_regs_config.sv gold/rtl/jd_regs_status.sv gold/rtl/jd_reset_sync.sv gold/rtl/jd_snr.sv gold/rtl/jd_snr_scale_rom.sv gold/rtl/jd_timing.sv gold/rtl/jd_timing_hold.sv gold/rtl/jd_timing_nco.sv gold/macros/fakeram7_128x64.sv gold/macros/fakeram7_2048x39.sv gold/macros/fakeram7_256x256.sv gold/macros/fakeram7_256x32.sv gold/macros/fakeram7_256x34.sv gold/macros/fakeram7_64x21.sv gold/macros/fakeram7_64x25.sv gold/macros/fakeram7_64x256.sv gold/macros/fakeram7_64x28.sv gold/macros/fakeregfile_128x64.sv gold/macros/fakeregfile_32x46.sv gold/macros/fakeregfile_64x64.sv gold/macros/tb_regfile_macro_model.sv gold/macros/tb_sram_macro_model.sv 
prep -top jd_frame_sync
memory_map
opt_clean
setundef -zero -init -undriven

[gate]
read_slang --top jd_frame_sync --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 gate/rtl/jd_pkg.sv gate/rtl/jd_cordic_vector_table_pkg.sv gate/rtl/jd_cordic_rotate_table_pkg.sv gate/rtl/jd_agc.sv gate/rtl/jd_agc_exp_rom.sv gate/rtl/jd_agc_log_rom.sv gate/rtl/jd_agc_power.sv gate/rtl/jd_agc_sample.sv gate/rtl/jd_classifier.sv gate/rtl/jd_classifier_score.sv gate/rtl/jd_cordic_rotate.sv gate/rtl/jd_cordic_rotate_stage.sv gate/rtl/jd_cordic_vector.sv gate/rtl/jd_ctx_bank.sv gate/rtl/jd_ctx_queue.sv gate/rtl/jd_ctx_slot.sv gate/rtl/jd_demapper.sv gate/rtl/jd_demapper_8psk.sv gate/rtl/jd_derotator.sv gate/rtl/jd_egress.sv gate/rtl/jd_farrow.sv gate/rtl/jd_frame_sync.sv gate/rtl/jd_frame_sync_iq.sv gate/rtl/jd_frame_sync_pilot.sv gate/rtl/jd_frame_sync_window.sv gate/rtl/jd_freq_est.sv gate/rtl/jd_gardner.sv gate/rtl/jd_hold_buffer.sv gate/rtl/jd_ingress.sv gate/rtl/jd_iq_correct.sv gate/rtl/jd_iq_correct_stage.sv gate/rtl/jd_lock_detector.sv gate/rtl/jd_phase_decision.sv gate/rtl/jd_phase_detector.sv gate/rtl/jd_phase_loop.sv gate/rtl/jd_ram_1r1w.sv gate/rtl/jd_ram_1rw.sv gate/rtl/jd_regs.sv gate/rtl/jd_regs_axil.sv gate/rtl/jd_regs_config.sv gate/rtl/jd_regs_status.sv gate/rtl/jd_reset_sync.sv gate/rtl/jd_snr.sv gate/rtl/jd_snr_scale_rom.sv gate/rtl/jd_timing.sv gate/rtl/jd_timing_hold.sv gate/rtl/jd_timing_nco.sv gate/macros/fakeram7_128x64.sv gate/macros/fakeram7_2048x39.sv gate/macros/fakeram7_256x256.sv gate/macros/fakeram7_256x32.sv gate/macros/fakeram7_256x34.sv gate/macros/fakeram7_64x21.sv gate/macros/fakeram7_64x25.sv gate/macros/fakeram7_64x256.sv gate/macros/fakeram7_64x28.sv gate/macros/fakeregfile_128x64.sv gate/macros/fakeregfile_32x46.sv gate/macros/fakeregfile_64x64.sv gate/macros/tb_regfile_macro_model.sv gate/macros/tb_sram_macro_model.sv 
prep -top jd_frame_sync
memory_map
opt_clean
setundef -zero -init -undriven

[strategy sat]
use sat
depth 2
