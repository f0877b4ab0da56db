source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(GQ_STAGE)
set failures {}

# DESIGN
# The reset net is not buffered until placement, so its recovery and removal
# checks are left to the layout run and only data pins are timed on the
# synthesized netlist.
if { $stage == "synth" } {
  load_design 1_2_yosys.v 1_2_yosys.sdc
  set sta_recovery_removal_checks_enabled 0
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set sta_recovery_removal_checks_enabled 1
}

# SIZE
set block [ord::get_db_block]
set area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "CORE_SPACER" || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
puts "cells $cells"
puts "area [format %.1f $area] um2"
puts "flops [llength [all_registers -cells]]"

# TRIPLICATION
# Every flop of a TMR copy or of a decision or permit copy must have its two
# siblings under the same name in the other copies, or synthesis has merged
# them.
if { $stage == "synth" } {
  set copies [dict create]
  foreach flop [all_registers -cells] {
    set name [get_full_name $flop]
    if { [regexp {^(.*/)u_copy_([abc])/(.*)$} $name -> prefix letter rest] } {
      dict lappend copies "tmr $prefix$rest" $letter
    } elseif { [regexp {^u_(decide|permit)([012])/(.*)$} $name -> unit index rest] } {
      dict lappend copies "$unit $rest" $index
    }
  }
  set counts [dict create tmr 0 decide 0 permit 0]
  set broken 0
  dict for {key members} $copies {
    dict incr counts [lindex $key 0]
    if { [llength [lsort -unique $members]] != 3 || [llength $members] != 3 } {
      incr broken
      if { $broken <= 10 } {
        puts "copy flop without two siblings: $key ($members)"
      }
    }
  }
  dict for {unit count} $counts {
    puts "triplicated $unit flops $count, each in three copies"
    if { $count == 0 } {
      lappend failures "no $unit copy flops found"
    }
  }
  if { $broken > 0 } {
    lappend failures "$broken copy flops without two siblings"
  }
}

# SLACK
foreach corner $::env(CORNERS) {
  set setup [worst_slack -scene $corner -max]
  set hold [worst_slack -scene $corner -min]
  puts "corner $corner worst setup slack [format %.1f $setup] ps,\
    setup tns [format %.1f [total_negative_slack -scene $corner -max]] ps,\
    worst hold slack [format %.1f $hold] ps"
  if { $setup < 0 } {
    lappend failures "negative setup slack at $corner"
  }
  if { $stage != "synth" && $hold < 0 } {
    lappend failures "negative hold slack at $corner"
  }
}

# ROUTING
if { $stage != "synth" } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts "unrouted nets $unrouted"
  if { $unrouted > 0 } {
    lappend failures "$unrouted unrouted nets"
  }
  set report $::env(REPORTS_DIR)/5_route_drc.rpt
  if { ![file exists $report] } {
    lappend failures "no router DRC report"
  } else {
    set handle [open $report]
    set violations [regexp -all -line {^\s*violation type} [read $handle]]
    close $handle
    puts "router DRC violations $violations"
    if { $violations > 0 } {
      lappend failures "$violations router DRC violations"
    }
  }
}

# WORST PATHS
foreach corner $::env(CORNERS) {
  puts "\nworst setup paths $corner"
  report_checks -scenes $corner -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -format end
  report_checks -scenes $corner -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -format summary
  puts "\nworst hold paths $corner"
  report_checks -scenes $corner -path_delay min -group_path_count 10 \
    -endpoint_path_count 1 -format summary
}
puts "\nworst setup paths in full"
report_checks -scenes [lindex $::env(CORNERS) 0] -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1

# RESULT
if { [llength $failures] == 0 } {
  puts "PASS sta $stage"
  exit 0
}
foreach failure $failures {
  puts "FAIL $failure"
}
exit 1
