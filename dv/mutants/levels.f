# Files drawn for the settled judgement, the rounded estimator terms, the lock error shift and the
# levels of the 8PSK axis and the Gardner words
rtl/jd_freq_est.sv
rtl/jd_lock_detector.sv
rtl/jd_phase_detector.sv
rtl/jd_gardner.sv
