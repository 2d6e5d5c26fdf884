# Demodulator timing constraints

# Give times in picoseconds and loads in femtofarads, the units of the ASAP7 cells
set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -30
set output_load 2.0

# Channelizer clock
create_clock -name clk -period $clock_period [get_ports clk]

# Collect the synchronous inputs
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}

# Bound the stream and register ports on both edges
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
