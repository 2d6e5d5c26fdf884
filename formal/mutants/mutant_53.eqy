# Equivalence of planted fault 53

# Bit 0 of the pilot power can only name top bit 0, which is already the default

# Map the log tables to logic, because the solver takes no memory cell

[gold]
read_slang --top jd_agc_power gold/rtl/jd_pkg.sv gold/rtl/jd_agc_log_rom.sv gold/rtl/jd_agc_power.sv
prep -top jd_agc_power
memory_map
opt_clean

[gate]
read_slang --top jd_agc_power gate/rtl/jd_pkg.sv gate/rtl/jd_agc_log_rom.sv gate/rtl/jd_agc_power.sv
prep -top jd_agc_power
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
