# Synthesis of the quote engine

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
set units [expr {[info exists env(SYNTH_UNITS)] ? $env(SYNTH_UNITS) : {}}]
set parameters [expr {[info exists env(SYNTH_PARAMETERS)] ? $env(SYNTH_PARAMETERS) : {}}]

# Read the libraries, macros last
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
set_thread_count $env(SYNTH_THREADS)

# Read the file list
set list_file [open $env(SYNTH_RTL_F)]
set sources {}
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file
set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top {*}$parameter_options {*}$sources

# Build for the constraints
set_reset_inputs rst_ni
set_design_rules -same_polarity
foreach sdc $env(SYNTH_SDC) {
  read_sdc $sdc
}
# Build for speed against the SDC clock; the default balanced goal builds the wide
# compares of the decision unit as ripple chains and misses the clock
set options [expr {[info exists env(SYNTH_OPTIONS)] ? $env(SYNTH_OPTIONS) : "-goal speed"}]
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend options -stages $env(SYNTH_STAGES)
}
synthesize {*}$options

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format end > $out/endpoints.txt

# Write the RTL as the equivalence reference, when asked
if {[info exists env(SYNTH_REFERENCE)] && $env(SYNTH_REFERENCE) ne ""} {
  write_reference -findings $env(SYNTH_REFERENCE).found $env(SYNTH_REFERENCE)
}

# Report the worst path into each unit, registers and macro pins alike
set ends [all_registers -data_pins]
foreach macro [get_cells -quiet -hierarchical -filter "is_macro == true" *] {
  lappend ends {*}[get_pins -quiet -of_objects $macro -filter "direction == input"]
}
set paths_file $out/unit_paths.txt
set summary_file $out/unit_summary.txt
report_checks -path_count 1 > $paths_file
report_checks -path_count 1 -format end > $summary_file
foreach unit $units {
  set unit_ends {}
  foreach pin $ends {
    if {[string match "$unit.*" [get_full_name $pin]]} {
      lappend unit_ends $pin
    }
  }
  puts "synth: $unit has [llength $unit_ends] timing ends"
  if {[llength $unit_ends] > 0} {
    report_checks -path_count 1 -to $unit_ends >> $paths_file
    report_checks -path_count 1 -format end -to $unit_ends >> $summary_file
  }
}
