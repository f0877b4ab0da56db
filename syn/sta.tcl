source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(GQ_STAGE)
set failures {}

# DESIGN
# The reset net is not buffered until placement, so its recovery and removal
# checks are left to the layout run and only data pins are timed on the
# synthesized netlist.
# GQ_SDC times a netlist or layout with constraints newer than its own
if { $stage == "synth" } {
  if { [info exists ::env(GQ_SDC)] } {
    load_design 1_2_yosys.v $::env(GQ_SDC)
  } else {
    load_design 1_2_yosys.v 1_2_yosys.sdc
  }
  set sta_recovery_removal_checks_enabled 0

  # The synchronized reset also gates a few data paths (TREADY, PREADY) and
  # is one net of every flop in the block until placement buffers it. Its
  # paths are cut here and timed by the layout run, because the unbuffered
  # net alone shows tens of nanoseconds.
  set reset_roots {}
  foreach flop [all_registers -cells] {
    if { [regexp {^u_reset_sync[./]} [get_full_name $flop]] } {
      lappend reset_roots $flop
    }
  }
  puts "reset synchronizer flops [llength $reset_roots], paths from them not timed"
  if { [llength $reset_roots] > 0 } {
    set_false_path -from $reset_roots
  }

  # The unbuffered reset net still passes its slew of tens of nanoseconds to
  # the gates where it meets timed data (TREADY and PREADY logic), and from
  # there along the data path. Its load pins, found through the inverters and
  # buffers behind the synchronizer, are therefore given 320 ps, the
  # default_max_transition of the ASAP7 libraries, to which layout repairs
  # every net.
  set reset_loads {}
  set visited [dict create]
  set drivers $reset_roots
  while { [llength $drivers] > 0 } {
    set next {}
    foreach cell $drivers {
      foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
        foreach load [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
          -filter "direction == input"] {
          set owner [get_cells -of_objects $load]
          set owner_name [get_full_name $owner]
          if { [regexp {^(INV|BUF|HB)} [get_property $owner ref_name]] } {
            if { ![dict exists $visited $owner_name] } {
              dict set visited $owner_name 1
              lappend next $owner
            }
          } else {
            lappend reset_loads $load
          }
        }
      }
    }
    set drivers $next
  }
  puts "reset net load pins [llength $reset_loads] behind [dict size $visited] inverters\
    and buffers, transition set to 320 ps"
  if { [llength $reset_loads] > 0 } {
    foreach corner $::env(CORNERS) {
      set_assigned_transition -scene $corner 320 $reset_loads
    }
  }
} else {
  if { [info exists ::env(GQ_SDC)] } {
    load_design 6_final.odb $::env(GQ_SDC)
  } else {
    load_design 6_final.odb 6_final.sdc
  }
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set sta_recovery_removal_checks_enabled 1
}

# SIZE
set block [ord::get_db_block]
set area 0.0
set cells 0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "CORE_SPACER" || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  incr cells
  set inst_area [expr { [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
  set area [expr { $area + $inst_area }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $inst_area }]
  }
}
puts "cells $cells"
puts "area [format %.1f $area] um2"
puts "macros $macros, [format %.1f $macro_area] um2 of the area"
puts "flops [llength [all_registers -cells]]"

# TRIPLICATION
# Every flop inside a copy of a gq_tmr_reg, a decision copy or a permit copy
# must have its two siblings under the same name in the other copies, or
# synthesis has merged them. Flattened instance names join with a dot, kept
# ones with a slash, so both separate the copy from its parent. A unit
# synthesized alone holds only part of the voted state, so the copy checks
# run on the whole block only.
if { $stage == "synth" && $::env(DESIGN_NAME) != "gq_top" } {
  puts "copy checks skipped on unit $::env(DESIGN_NAME)"
} elseif { $stage == "synth" } {
  set copies [dict create]
  set registers [dict create]
  foreach flop [all_registers -cells] {
    set name [get_full_name $flop]
    if { [regexp {^(.*[./])u_copy_([abc])/(.*)$} $name -> prefix letter rest] } {
      dict lappend copies [list tmr $prefix $rest] $letter
      dict lappend registers "tmr $prefix" $rest
    } elseif { [regexp {^u_(decide|permit)([012])/(.*)$} $name -> unit index rest] } {
      dict lappend copies [list $unit u_$unit $rest] $index
    }
  }

  set counts [dict create tmr 0 decide 0 permit 0]
  set broken 0
  dict for {key members} $copies {
    dict incr counts [lindex $key 0]
    if { [lsort $members] != {0 1 2} && [lsort $members] != {a b c} } {
      incr broken
      if { $broken <= 10 } {
        puts "copy flop without exactly two siblings: [join $key] ($members)"
      }
    }
  }
  dict for {unit count} $counts {
    puts "triplicated $unit bits $count"
    if { $count == 0 } {
      lappend failures "no $unit copy flops found"
    }
  }
  if { $broken > 0 } {
    lappend failures "$broken copy flops without exactly two siblings"
  }

  # voted registers found, with their width in bits
  set instances [lsort [dict keys $registers]]
  puts "gq_tmr_reg instances [llength $instances]"
  foreach instance $instances {
    set bits [llength [lsort -unique [dict get $registers $instance]]]
    puts "  [lindex $instance 1] $bits bits"
  }

  # state that must be voted
  # Synthesis names a flop after the port it drives where it drives one
  # directly, so the decision flops carry either their output or their
  # register name.
  set required {
    {tmr {[./]u_armed[./]$} "armed flag"}
    {tmr {[./]u_active_bank[./]$} "active bank"}
    {tmr {[./]u_control[./]$} "swap control"}
    {tmr {[./]u_cav_en[./]$} "cavity enables"}
    {tmr {[./]u_trip_hi[./]$} "trip threshold"}
    {tmr {[./]u_persist[./]$} "persistence"}
    {tmr {[./]u_digest[./]$} "digest"}
    {decide {^(dc_cnt|g_cav\[[0-9]+\][./]dc_count_q)} "decision count"}
    {decide {^(dc_trip|g_cav\[[0-9]+\][./]dc_trip_q)} "trip latch"}
    {decide {^(dc_cause|g_cav\[[0-9]+\][./]dc_cause_q)} "trip cause"}
    {permit {^pmt_phase} "permit phase"}
    {permit {^pmt_cav} "permit flops"}
    {permit {^pmt_sum} "summary permit flop"}
  }
  foreach item $required {
    lassign $item unit pattern label
    set found 0
    dict for {key members} $copies {
      if { [lindex $key 0] != $unit } {
        continue
      }
      set text [expr { $unit == "tmr" ? [lindex $key 1] : [lindex $key 2] }]
      if { [regexp $pattern $text] } {
        incr found
      }
    }
    puts "voted $label bits $found"
    if { $found == 0 } {
      lappend failures "no voted copies of the $label"
    }
  }

  # permit pins
  # Each output copy must come straight from a flop of its own permit copy,
  # so that no shared flop or gate feeds two of the three pins.
  set pin_faults 0
  foreach index {0 1 2} {
    set ports [concat [get_ports permit$index*] [get_ports "permit_sum\[$index\]"]]
    if { [llength $ports] == 0 } {
      lappend failures "no permit$index pins found"
    }
    foreach port $ports {
      set sources [get_fanin -to $port -flat -startpoints_only -only_cells]
      set own 0
      foreach source $sources {
        if { [regexp "^u_permit$index/" [get_full_name $source]] } {
          incr own
        } else {
          incr pin_faults
          puts "pin [get_full_name $port] is fed by [get_full_name $source]"
        }
      }
      if { $own != 1 } {
        incr pin_faults
        puts "pin [get_full_name $port] has $own flops of u_permit$index behind it"
      }
    }
  }
  puts "permit pins checked [llength [get_ports permit*]], faults $pin_faults"
  if { $pin_faults > 0 } {
    lappend failures "$pin_faults permit pins not driven by their own copy"
  }
}

# PORT DELAYS
# Every data port must carry both a minimum and a maximum delay. The
# constraints are written back out, where each port gets lines of its own,
# and each line is checked against the port list.
set written $::env(REPORTS_DIR)/port_delays_$stage.sdc
write_sdc -no_timestamp $written
set handle [open $written]
set delays [dict create]
foreach line [split [read $handle] "\n"] {
  if { [regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^\}]*)\}\]} \
    $line -> direction bound names] } {
    foreach name $names {
      dict set delays "$direction $bound $name" 1
    }
  }
}
close $handle
set ports_checked 0
set ports_missing 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    incr ports_checked
    foreach bound {min max} {
      if { ![dict exists $delays "$direction $bound [get_full_name $port]"] } {
        incr ports_missing
        if { $ports_missing <= 10 } {
          puts "port [get_full_name $port] has no $bound $direction delay"
        }
      }
    }
  }
}
puts "ports checked $ports_checked, min or max delays missing $ports_missing"
if { $ports_checked == 0 } {
  lappend failures "no data ports found"
}
if { $ports_missing > 0 } {
  lappend failures "$ports_missing port delays missing"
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

# FAILING ENDPOINTS BY UNIT
# Every endpoint with negative setup slack is counted under the leading
# instance levels of its name, so a whole-block run shows where each
# violation sits and not only the ten worst paths. Kept modules join with a
# slash and flattened ones with a dot. A generate scope is joined to the
# instance below it, and its index is folded (g_row[*].u_row stands for
# every row).
proc endpoint_levels { pin } {
  if { [get_property $pin is_port] } {
    return {}
  }
  set name [string map {\\ {}} [get_full_name [get_cells -of_objects $pin]]]

  # cell name with its mapped-cell suffix
  regsub {[^/]*$} $name {} hierarchy
  set leaf [string range $name [string length $hierarchy] end]
  regsub {\$.*$} $leaf {} leaf
  set names [split [string trimright $hierarchy /] ./]
  set names [concat $names [lrange [split $leaf .] 0 end-1]]

  set levels {}
  set scope {}
  foreach level $names {
    if { $level == "" } {
      continue
    }
    lappend scope [regsub -all {\[[0-9]+\]} $level {[*]}]
    if { ![regexp {^(g_|genblk)} $level] } {
      lappend levels [join $scope .]
      set scope {}
    }
  }
  return $levels
}

proc report_failing_groups { corner depth_list } {
  set ends [find_timing_paths -scenes $corner -path_delay max \
    -group_path_count [sta::endpoint_count] -endpoint_path_count 1 -slack_max 0]
  set total 0
  foreach depth $depth_list {
    set groups($depth) [dict create]
  }
  foreach end $ends {
    set slack [get_property $end slack]
    if { $slack >= 0 } {
      continue
    }
    incr total
    set levels [endpoint_levels [get_property $end endpoint]]
    foreach depth $depth_list {
      if { [llength $levels] == 0 } {
        set unit "(ports)"
      } else {
        set unit [join [lrange $levels 0 [expr { $depth - 1 }]] /]
        if { [llength $levels] < $depth } {
          set unit "$unit (own cells)"
        }
      }
      if { [dict exists $groups($depth) $unit] } {
        lassign [dict get $groups($depth) $unit] count worst tns
        dict set groups($depth) $unit [list [incr count] [expr { min($worst, $slack) }] \
          [expr { $tns + $slack }]]
      } else {
        dict set groups($depth) $unit [list 1 $slack $slack]
      }
    }
  }
  puts "\nfailing setup endpoints $corner $total"
  foreach depth $depth_list {
    set rows {}
    dict for {unit figures} $groups($depth) {
      lappend rows [concat [list $unit] $figures]
    }
    puts "failing setup endpoints $corner by $depth levels\
      ([llength $rows] groups): group, endpoints, worst slack ps, total ps"
    foreach row [lsort -real -index 2 $rows] {
      lassign $row unit count worst tns
      puts [format "  %-56s %7d %10.1f %14.1f" $unit $count $worst $tns]
    }
  }
}

foreach corner $::env(CORNERS) {
  report_failing_groups $corner {2 3}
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
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1

# RESULT
if { [llength $failures] == 0 } {
  puts "PASS sta $stage"
  exit 0
}
foreach failure $failures {
  puts "FAIL $failure"
}
exit 1
