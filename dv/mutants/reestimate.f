# Files drawn for the frequency re-estimation and the scaled lock thresholds
rtl/jd_freq_est.sv
rtl/jd_frame_sync.sv
rtl/jd_lock_detector.sv
