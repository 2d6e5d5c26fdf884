# Equivalence of planted fault 10

# A stepped phase of exactly one takes the lower clamp, which is also one

[gold]
read_slang --top jd_timing_nco gold/rtl/jd_pkg.sv gold/rtl/jd_timing_nco.sv
prep -top jd_timing_nco

[gate]
read_slang --top jd_timing_nco gate/rtl/jd_pkg.sv gate/rtl/jd_timing_nco.sv
prep -top jd_timing_nco

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
