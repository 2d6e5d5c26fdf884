# Files drawn for the pilot step, the scaled detectors, the held payload and the timing hold
rtl/jd_agc_sample.sv
rtl/jd_agc_power.sv
rtl/jd_agc.sv
rtl/jd_timing_hold.sv
rtl/jd_timing.sv
rtl/jd_phase_decision.sv
rtl/jd_frame_sync_pilot.sv
rtl/jd_frame_sync.sv
rtl/jd_phase_detector.sv
