rtl/jd_pkg.sv
rtl/jd_phase_decision.sv
rtl/jd_classifier_score.sv
rtl/jd_classifier.sv
rtl/jd_classifier_checker.sv
dv/unit/frame/tb_frame_pkg.sv
dv/unit/classifier_smoke/tb_classifier_smoke.sv
