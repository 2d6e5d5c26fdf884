# Equivalence of planted fault 61

# The turn registers load every cycle, but only a valid first rotation stage reads them

# Start both copies from the same all-zero state, stage arrays mapped to registers
[gold]
read_slang --top jd_iq_correct gold/rtl/jd_pkg.sv gold/rtl/jd_iq_correct_stage.sv gold/rtl/jd_iq_correct.sv
prep -top jd_iq_correct
memory_map
opt_clean
setundef -zero -init -undriven

[gate]
read_slang --top jd_iq_correct gate/rtl/jd_pkg.sv gate/rtl/jd_iq_correct_stage.sv gate/rtl/jd_iq_correct.sv
prep -top jd_iq_correct
memory_map
opt_clean
setundef -zero -init -undriven

# Keep the faulty registers, the first rotation stage that reads them and the valid chain inside each partition
[match *]
gold-nomatch image_*_s4
gate-nomatch image_*_s4
gold-nomatch quadrant_s4
gate-nomatch quadrant_s4
gold-nomatch turned_*_s4
gate-nomatch turned_*_s4
gold-nomatch stage_in_*
gate-nomatch stage_in_*
gold-nomatch stage_out_*
gate-nomatch stage_out_*
gold-nomatch /g_stage\[0\]\.u_stage\..*/
gate-nomatch /g_stage\[0\]\.u_stage\..*/
gold-nomatch valid
gate-nomatch valid

[strategy induction]
use sby
depth 12
engine smtbmc yices
