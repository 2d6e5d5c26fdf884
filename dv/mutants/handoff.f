# Files drawn for the frequency handoff and the trusted pilot resolution
rtl/jd_frame_sync.sv
rtl/jd_frame_sync_pilot.sv
rtl/jd_freq_est.sv
