# Pre-placement timing at the slow corner

set design $env(STA_DESIGN)
set summary $env(STA_SUMMARY)

# Load the netlist
foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $design
read_sdc $env(STA_SDC)

# Time the data pins first
# Recovery and removal are left out until the end, so the setup and hold
# figures cover the data pins alone.
set sta_recovery_removal_checks_enabled 0

# Catch unclocked registers, unconstrained ports and loops
sta::redirect_string_begin
check_setup -verbose
set setup_check [sta::redirect_string_end]
puts -nonewline $setup_check
set setup_problems [llength [regexp -all -inline -line {^Warning.*} $setup_check]]

# Count cell stages between launch and capture
proc path_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
      incr depth
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr depth -1
  }
  return $depth
}

# Collect the leaf cells
# A hierarchical netlist keeps its units as instances, so the count and the
# area take every level and skip the hierarchical instances themselves.
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]

# Sum the cell area
set area 0.0
foreach cell $leaf_cells {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}

# Find the worst path between registers
set internal [find_timing_paths -path_delay max \
                -from [all_registers -clock_pins] -to [all_registers -data_pins]]
set internal_wns [expr {[llength $internal] ? [get_property $internal slack] : "INF"}]

# Write the summary
puts "sta: writing $summary"
set out [open $summary w]
puts $out "design $design"
puts $out "cells [llength $leaf_cells]"
puts $out "area [format %.1f $area]"
puts $out "setup_problems $setup_problems"
set macro_cells [get_cells -hierarchical -quiet -filter {ref_name =~ fakeram*} *]
puts $out "macros [llength $macro_cells]"
foreach cell $macro_cells {
  set macro [get_property [get_property $cell liberty_cell] name]
  if {[info exists macro_count($macro)]} {
    incr macro_count($macro)
  } else {
    set macro_count($macro) 1
  }
}
foreach macro [lsort [array names macro_count]] {
  puts $out "macro $macro $macro_count($macro)"
}
puts $out "setup_wns [worst_slack -max]"
puts $out "setup_tns [total_negative_slack -max]"
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "internal_wns $internal_wns"
puts $out "hold_wns [worst_slack -min]"
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 \
                    -endpoint_path_count 1 -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $out "path [get_property $path_end slack] [path_depth $path_end] $start $end"
}

# Write the detailed paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $env(STA_PATHS)

# Time the reset release
# Before placement the synchronized reset is one unbuffered net to every flop,
# so these slacks are only indicative.
set sta_recovery_removal_checks_enabled 1
set recovery [find_timing_paths -path_delay max -path_group asynchronous]
set recovery_wns [expr {[llength $recovery] ? [get_property $recovery slack] : "INF"}]
set removal [find_timing_paths -path_delay min -path_group asynchronous]
set removal_wns [expr {[llength $removal] ? [get_property $removal slack] : "INF"}]
puts $out "reset_pins [llength [all_registers -async_pins]]"
puts $out "recovery_wns $recovery_wns"
puts $out "removal_wns $removal_wns"
close $out
report_checks -path_delay min_max -path_group asynchronous \
  -fields {fanout cap slew} -digits 1 >> $env(STA_PATHS)
puts "sta: done"
