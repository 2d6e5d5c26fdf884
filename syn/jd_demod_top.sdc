# Demodulator timing constraints

# Give times in picoseconds and loads in femtofarads, the units of the ASAP7 cells
set clock_period 2500

# The channelizer, the decoder and the host bus are clocked by clk on the same
# die. The maximum delays leave each of them a fifth of the cycle for its own
# flop and the wire to the port. The minimum input delay is the fastest
# clock-to-output of a flop right at the port, and the negative minimum output
# delay stands for a receiving flop that needs 30 ps of hold and has no wire.
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -30
set output_load 2.0

# Channelizer clock
create_clock -name clk -period $clock_period [get_ports clk]

# The channelizer gives no jitter figure for clk, so 50 ps of period jitter
# (2% of the period) is assumed, as the port delays are. Setup takes that
# jitter plus 50 ps for on-chip variation, which the ASAP7 libraries carry no
# derating for, and for the tree skew that the ideal clock leaves out before
# the tree is built. Hold is launched and captured by the same edge, so the
# jitter cancels and 20 ps covers the variation between the launching and
# capturing branches of the tree. The layout's repair and sign-off time with
# these values. Its setup repair therefore aims at zero slack, and its hold
# repair at 10 ps, which the layout settings explain.
set clock_jitter 50
set clock_setup_margin 50
set clock_hold_margin 20
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_setup_margin}] [get_clocks clk]
set_clock_uncertainty -hold $clock_hold_margin [get_clocks clk]

# Collect the inputs other than the clock
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}

# Bound every port on both edges, the reset included
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $output_load [all_outputs]

# Cut the reset input, which is asynchronous and only clears the reset synchronizer
set_false_path -from [get_ports rst_n]

# Cut the reset pins of the registers. The synchronized reset is one
# unbuffered net until placement, so its recovery and removal checks wait
# for the layout, which buffers it.
set_false_path -to [all_registers -async_pins]
