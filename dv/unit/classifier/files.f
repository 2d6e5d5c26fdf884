+incdir+dv/unit/classifier
rtl/jd_pkg.sv
rtl/jd_phase_decision.sv
rtl/jd_classifier_score.sv
rtl/jd_classifier.sv
rtl/jd_classifier_checker.sv
dv/unit/classifier/tb_classifier.sv
