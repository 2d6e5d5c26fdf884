# Synthesis of one top

# Take the Liberty files last, macros after the cells
lassign $argv top file_list sdc_file out_dir threads
set libraries [lrange $argv 5 end]

# Read a file list with its nested lists and include folders
proc read_file_list {list_file} {
  set files {}
  set includes {}
  set handle [open $list_file r]
  set text [read $handle]
  close $handle
  regsub -all {//[^\n]*|#[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      lassign [read_file_list [lindex $words $i]] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes {*}[lsearch -all -inline -not [split [string range $word 8 end] +] {}]
    } elseif {[string match "*_checker.sv" $word] || [string match "-*" $word] || [string match "+*" $word]} {
      continue
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

puts "synth: $top from $file_list"
file mkdir $out_dir
set_thread_count $threads

# Read the cells, then the macros as black boxes from their Liberty
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Read the design without its checkers, keeping the listed modules whole
lassign [read_file_list $file_list] files includes
set options [list -top $top -ignore_assertions]
foreach folder [lsort -unique $includes] {
  lappend options -include $folder
}
if {[info exists ::env(SYNTH_KEEP_MODULES)] && [string trim $::env(SYNTH_KEEP_MODULES)] ne ""} {
  puts "synth: keeping the ports of $::env(SYNTH_KEEP_MODULES)"
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}
read_rtl {*}$options $files
set_design_rules -same_polarity
read_sdc $sdc_file

# Build for the clock of the constraints
synthesize -effort medium -stages $out_dir/stages

# Write the netlist and the reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 10 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
puts "synth: $top written to $out_dir"
