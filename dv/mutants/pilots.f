# Files drawn for the pilots' flags, the quadrant deferral, the slip window and the history level
rtl/jd_frame_sync.sv
rtl/jd_frame_sync_pilot.sv
rtl/jd_freq_est.sv
rtl/jd_timing.sv
rtl/jd_timing_nco.sv
rtl/jd_farrow.sv
rtl/jd_pkg.sv
