# Equivalence of planted fault 29

# Stage s34 loads every cycle, but only a valid stage s34 is read

# Start both copies from the same all-zero state, out-of-range reads at zero
[gold]
read_slang --top jd_demapper_8psk gold/rtl/jd_demapper_8psk.sv
prep -top jd_demapper_8psk
memory_map
opt_clean
setundef -zero -init -undriven

[gate]
read_slang --top jd_demapper_8psk gate/rtl/jd_demapper_8psk.sv
prep -top jd_demapper_8psk
memory_map
opt_clean
setundef -zero -init -undriven

# Keep the faulty registers, the sums that read them and the valid chain inside each partition
[match *]
gold-nomatch partial_s34*
gate-nomatch partial_s34*
gold-nomatch product_*_s34
gate-nomatch product_*_s34
gold-nomatch total_s34*
gate-nomatch total_s34*
gold-nomatch opposite_s34*
gate-nomatch opposite_s34*
gold-nomatch axis_*_s34
gate-nomatch axis_*_s34
gold-nomatch valid_s*
gate-nomatch valid_s*

[strategy induction]
use sby
depth 8
engine smtbmc yices
