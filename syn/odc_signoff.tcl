# Otley-DC layout sign-off figures
#
# Run in the flow's environment after the final stage. Each figure goes to one line of
# REPORTS_DIR/odc_signoff.txt, in the form "name value" or "name corner value".

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/odc_signoff.txt w]

# Report the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      puts $out "no_path $corner $check"
      continue
    }
    set end [lindex $ends 0]
    set slack [get_property $end slack]
    set endpoint [get_full_name [get_property $end endpoint]]
    puts $out "slack_$check $corner [format %.2f $slack] $endpoint"
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -format end
  }
}

# Count the gaps in the constraints: unclocked registers, ports without delays, untimed endpoints and loops
# Run this after the timing reports, so that the file holds no warnings of reading the libraries.
set gaps_file $::env(REPORTS_DIR)/odc_constraint_gaps.txt
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops > $gaps_file
set handle [open $gaps_file r]
set gaps [llength [regexp -all -inline -line {^.*\S.*$} [read $handle]]]
close $handle
puts $out "constraint_gaps $gaps"

# Count logic cells, registers and placed area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "registers [llength [all_registers]]"
puts $out "utilization [format %.1f [expr {100.0 * $area / $core_area}]]"

# Count signal nets with pins on two or more instances or ports, and those without wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets"
puts $out "unrouted $unrouted"
close $out
