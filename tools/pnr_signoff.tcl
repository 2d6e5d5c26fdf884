# Layout sign-off figures

set figures {}

# Time setup and hold at both corners
foreach corner {WC BC} {
  lappend figures "setup_slack_$corner [format %.1f [worst_slack -max -corner $corner]]"
  lappend figures "hold_slack_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# Count the ports that lack a minimum or maximum delay
set ports_file $::env(REPORTS_DIR)/signoff_ports.rpt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set handle [open $ports_file r]
set bare_ports 0
foreach {match count} [regexp -all -inline {There (?:is|are) (\d+) (?:input|output) ports? missing} [read $handle]] {
  incr bare_ports $count
}
close $handle
lappend figures "ports_without_delays $bare_ports"

# Check the wiring for opens
lappend figures "wiring_faults [check_wiring]"

# Count what the router's checker finds on the final layout
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
detailed_route -check_only -output_drc $drc_file
set violations 0
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  set violations [llength [regexp -all -inline -line {^violation type} [read $handle]]]
  close $handle
}
lappend figures "route_violations $violations"

# Write the figures for the make target
set handle [open $::env(REPORTS_DIR)/signoff.txt w]
puts $handle [join $figures \n]
close $handle
puts "pnr: [join $figures {, }]"
