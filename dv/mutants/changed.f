# Files drawn for the I/Q imbalance corrector and the context cuts
rtl/jd_iq_correct.sv
rtl/jd_iq_correct_stage.sv
rtl/jd_frame_sync_iq.sv
rtl/jd_derotator.sv
rtl/jd_regs_status.sv
rtl/jd_farrow.sv
rtl/jd_timing_nco.sv
