# Routed design sign-off figures

set signoff_file $::env(REPORTS_DIR)/6_signoff.txt
puts "pnr_report: writing $signoff_file"
set out [open $signoff_file w]

# Worst path of one check at one corner
proc worst_path {out corner check delay group_args} {
  if {[catch {find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                -group_path_count 1 -endpoint_path_count 1 {*}$group_args} paths]} {
    puts "pnr_report: no $check paths at $corner ($paths)"
    set paths {}
  }
  set worst ""
  foreach path_end $paths {
    if {$worst == "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  if {$worst == ""} {
    puts $out "path $corner $check none"
    return
  }
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  puts $out "path $corner $check [get_property $worst slack] $start $end"
}

# Catch unclocked registers, unconstrained endpoints and loops
sta::redirect_string_begin
check_setup -verbose
set setup_check [sta::redirect_string_end]
puts -nonewline $setup_check
puts $out "setup_problems [llength [regexp -all -inline -line {^Warning.*} $setup_check]]"

# Report every check at every corner
# Recovery and removal are turned off for the data checks, so setup and hold
# cover the data pins alone, and then timed on their own.
puts $out "async_pins [llength [all_registers -async_pins]]"
foreach corner $::env(CORNERS) {
  set ::sta_recovery_removal_checks_enabled 0
  worst_path $out $corner setup max {}
  worst_path $out $corner hold min {}
  set ::sta_recovery_removal_checks_enabled 1
  worst_path $out $corner recovery max {-path_group asynchronous}
  worst_path $out $corner removal min {-path_group asynchronous}
}

# Count the signal nets that have pins but no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
    puts "pnr_report: net [$net getName] is not routed"
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"

# Size
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] != "CORE_WELLTAP"} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"
close $out
puts "pnr_report: done"
