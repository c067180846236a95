# Setup and hold timing of a synthesized netlist

# Read the settings from make
set top        $::env(SYN_TOP)
set out        $::env(SYN_OUT)
set clock_ps   $::env(SYN_CLOCK_PS)
set io_percent $::env(SYN_IO_PERCENT)
set path_count $::env(SYN_PATHS)

# Skip the warnings on the library's own timing groups. The fast-corner XOR
# and XNOR cells have one non-unate arc more than the slow-corner ones (1111),
# and their unate arcs are still timed. The RAM macros' libraries are read
# once for each corner (1140).
suppress_msg 1212 1111 1140

# Read the cells of both corners first, so that times are in picoseconds.
# The RAM macros have one timing model, which serves both corners.
define_corners slow fast
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty -corner slow $lib
}
foreach lib [concat $::env(SYN_FAST_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty -corner fast $lib
}
read_verilog $out/netlist.v
link_design $top

# Read the port budgets of one unit from the table, as a list of direction,
# port pattern, percent of the period and group
set budget_file syn/port_budgets.tsv
proc unit_budgets {file top} {
  set rows {}
  set table [open $file]
  set number 0
  while {[gets $table line] >= 0} {
    incr number
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }
    set fields [split $line "\t"]
    if {[llength $fields] != 5} {
      puts "sta: FAIL $top: $file line $number has [llength $fields] fields, not 5"
      exit 1
    }
    lassign $fields unit direction pattern percent group
    if {$direction ni {in out} || ![string is double -strict $percent] || $percent < 0 || $percent > 100} {
      puts "sta: FAIL $top: $file line $number is not a unit, in or out, pattern, percent and group"
      exit 1
    }
    if {$unit eq $top} {
      lappend rows [list $direction $pattern $percent $group]
    }
  }
  close $table
  return $rows
}

# Give each port the delay of the last row that matches it, and stop on a
# port that no row matches
proc apply_budgets {rows clock_ps data_inputs} {
  global top port_groups
  set port_groups [dict create]
  set unmatched {}
  foreach {direction ports} [list in $data_inputs out [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      set budget {}
      foreach row $rows {
        lassign $row row_direction pattern percent group
        if {$row_direction eq $direction && [string match $pattern $name]} {
          set budget [list $percent $group]
        }
      }
      if {$budget eq {}} {
        lappend unmatched $name
        continue
      }
      lassign $budget percent group
      set delay [expr {$clock_ps * $percent / 100.0}]
      if {$direction eq "in"} {
        set_input_delay $delay -clock clk $port
      } else {
        set_output_delay $delay -clock clk $port
      }
      dict lappend port_groups [list $direction $group $percent] $port
    }
  }
  if {[llength $unmatched] > 0} {
    puts "sta: FAIL $top: ports without a row in the budget table: [lrange $unmatched 0 9]"
    exit 1
  }
}

# Constrain the clock and ports, from the module's own SDC where it has one,
# else from its rows in the budget table
set port_groups {}
set data_inputs [delete_from_list [all_inputs] [get_ports {clk}]]
set sdc_file syn/$top.sdc
if {[file exists $sdc_file]} {
  set port_note "port delays from $sdc_file"
  set port_summary "port_delays $sdc_file"
  source $sdc_file
  if {[get_property [get_clocks clk] period] != $clock_ps} {
    puts "sta: FAIL $top: $sdc_file sets a clock period other than $clock_ps ps"
    exit 1
  }

  # Stop on a port that no group of the SDC constrains
  set grouped [concat $all_data_inputs $socket_outputs $fabric_outputs $apb_outputs $irq_outputs]
  set ungrouped [concat [delete_from_list $data_inputs $grouped] [delete_from_list [all_outputs] $grouped]]
  if {[llength $ungrouped] > 0} {
    puts "sta: FAIL $top: ports without a delay in $sdc_file: [lrange [get_full_name $ungrouped] 0 9]"
    exit 1
  }
} elseif {[llength [set budgets [unit_budgets $budget_file $top]]] > 0} {
  set port_note "port delays from $budget_file"
  set port_summary "port_delays $budget_file"
  create_clock -name clk -period $clock_ps [get_ports clk]
  apply_budgets $budgets $clock_ps $data_inputs
  set_input_delay -min 0 -clock clk $data_inputs
  set_output_delay -min 0 -clock clk [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 3.898 [all_outputs]
} else {
  set io_delay [expr {$clock_ps * $io_percent / 100.0}]
  set port_note "port delays $io_delay ps"
  set port_summary "io_delay_ps $io_delay"
  create_clock -name clk -period $clock_ps [get_ports clk]
  set_input_delay $io_delay -clock clk $data_inputs
  set_output_delay $io_delay -clock clk [all_outputs]
  set_input_delay -min 0 -clock clk $data_inputs
  set_output_delay -min 0 -clock clk [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 3.898 [all_outputs]
}

# Group paths into RAM macro inputs, port to port and the rest
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*" *]
if {[llength $macros] > 0} {
  group_path -name macro_inputs -to $macros
}
group_path -name port_to_port -from $data_inputs -to [all_outputs]

puts "sta: $top, clock $clock_ps ps, $port_note"

# Count the cells a path passes through after its start point, and find
# its slowest stage, which shows an unbuffered fanout
proc path_depth {path_end} {
  set depth 0
  set slowest 0.0
  set last_arrival 0.0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr depth
      set slowest [expr {max($slowest, $arrival - $last_arrival)}]
    }
    set last_arrival $arrival
  }
  return [list $depth $slowest]
}

# Name a path's end by its register or port
proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# List the worst path to each of the worst end points, first over all
# paths and then over the paths from a register or RAM macro to another
proc write_paths {file path_ends} {
  set table [open $file w]
  puts $table [format "%-9s %-6s %-8s %s -> %s" slack depth stage startpoint endpoint]
  foreach path_end $path_ends {
    lassign [path_depth $path_end] depth slowest
    puts $table [format "%-9.1f %-6d %-8.1f %s -> %s" [get_property $path_end slack] \
      $depth $slowest [point_name [get_property $path_end startpoint]] \
      [point_name [get_property $path_end endpoint]]]
  }
  close $table
}
write_paths $out/paths.rpt [find_timing_paths -path_delay max -group_path_count $path_count \
                              -endpoint_path_count 1 -sort_by_slack]
set internal_from [concat [all_registers -clock_pins] [get_pins -quiet -of_objects $macros -filter "lib_pin_name == clk"]]
set internal_to [concat [all_registers -data_pins] [get_pins -quiet -of_objects $macros \
                   -filter "direction == input && lib_pin_name != clk"]]
write_paths $out/paths_internal.rpt [find_timing_paths -path_delay max -from $internal_from \
  -to $internal_to -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
set internal_failing_paths [find_timing_paths -path_delay max -from $internal_from -to $internal_to \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
set internal_failing [llength $internal_failing_paths]

# Group the failing register paths of a block by the units they pass
# through, in order, so that a path that crosses a unit boundary shows
proc unit_route {path_end} {
  set route {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[$pin is_top_level_port]} {
      continue
    }
    set unit [lindex [split [get_full_name $pin] /] 0]
    if {[lindex $route end] ne $unit} {
      lappend route $unit
    }
  }
  return [join $route " > "]
}
if {$::env(SYN_KEEP_UNITS) == 1} {
  set routes [dict create]
  foreach path_end $internal_failing_paths {
    set route [unit_route $path_end]
    set slack [get_property $path_end slack]
    if {![dict exists $routes $route]} {
      dict set routes $route [list 0 $slack]
    }
    lassign [dict get $routes $route] count worst
    dict set routes $route [list [incr count] [expr {min($worst, $slack)}]]
  }
  set table [open $out/unit_routes.rpt w]
  puts $table [format "%-9s %-6s %s" slack count route]
  set rows {}
  dict for {route value} $routes {
    lappend rows [list [lindex $value 1] [lindex $value 0] $route]
  }
  foreach row [lsort -real -index 0 $rows] {
    lassign $row worst count route
    puts $table [format "%-9.1f %-6d %s" $worst $count $route]
  }
  close $table
}

# List the worst path through each bus of a unit, with its depth in cells
# and the far end, which shows whether a port is launched or captured by a
# flop
if {[dict size $port_groups] > 0} {
  set buses [dict create]
  dict for {key ports} $port_groups {
    foreach port $ports {
      regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
      dict lappend buses [concat $key [list $bus]] $port
    }
  }
  set table [open $out/ports.rpt w]
  puts $table [format "%-4s %-7s %-9s %-7s %-6s %-5s %-12s %s" dir percent slack used depth far group bus]
  foreach key [lsort -index 3 [dict keys $buses]] {
    lassign $key direction group percent bus
    set ports [dict get $buses $key]
    if {$direction eq "in"} {
      set path_ends [find_timing_paths -path_delay max -from $ports -group_path_count 1 -endpoint_path_count 1]
    } else {
      set path_ends [find_timing_paths -path_delay max -to $ports -group_path_count 1 -endpoint_path_count 1]
    }
    if {[llength $path_ends] == 0} {
      puts $table [format "%-4s %-7s %-9s %-7s %-6s %-5s %-12s %s" $direction $percent none - - - $group $bus]
      continue
    }
    # Take the worst of the path groups that the search returns
    set path_end [lindex $path_ends 0]
    foreach candidate $path_ends {
      if {[get_property $candidate slack] < [get_property $path_end slack]} {
        set path_end $candidate
      }
    }
    lassign [path_depth $path_end] depth slowest
    if {$direction eq "in"} {
      set far [get_property $path_end endpoint]
    } else {
      set far [get_property $path_end startpoint]
    }
    set far_kind [expr {[$far is_top_level_port] ? "port" : "reg"}]

    # Give the part of the period that the unit itself uses on this path
    set slack [get_property $path_end slack]
    set used [expr {$clock_ps * (100 - $percent) / 100.0 - $slack}]
    puts $table [format "%-4s %-7s %-9.1f %-7.1f %-6d %-5s %-12s %s" $direction $percent \
      $slack $used $depth $far_kind $group $bus]
  }
  close $table
  puts "sta: port groups in $out/ports.rpt"
}

# List the cell that drives each RAM macro control pin, with the macro
# pins and all the pins it drives. The summary gives the most macro pins on
# one driver of each control, leaving out the tie cells of constant address
# bits.
set control_drivers [dict create]
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![regexp {^(ce_in|we_in|addr_in)} [get_property $pin lib_pin_name] -> control]} {
      continue
    }
    set net [get_nets -of_objects $pin]
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
    set port [get_ports -quiet -of_objects $net -filter "direction == input"]
    if {[llength $driver] + [llength $port] != 1} {
      puts "sta: FAIL $top: [get_full_name $pin] has [expr {[llength $driver] + [llength $port]}] drivers"
      exit 1
    }
    if {[llength $driver] == 1} {
      set key [get_full_name $driver]
      set cell [get_property [$driver instance] ref_name]
    } else {
      set key [get_full_name $port]
      set cell port
    }
    if {![dict exists $control_drivers $key]} {
      set loads [llength [get_pins -of_objects $net -filter "direction == input"]]
      dict set control_drivers $key [list {} $cell 0 $loads]
    }
    lassign [dict get $control_drivers $key] kinds cell macro_pins loads
    if {$control ni $kinds} {
      lappend kinds $control
    }
    dict set control_drivers $key [list $kinds $cell [incr macro_pins] $loads]
  }
}
set fanout_table [open $out/macro_controls.rpt w]
puts $fanout_table [format "%-13s %-11s %-5s %-24s %s" controls macro_pins loads cell driver]
set control_fanout [dict create ce_in 0 we_in 0 addr_in 0]
foreach key [lsort [dict keys $control_drivers]] {
  lassign [dict get $control_drivers $key] kinds cell macro_pins loads
  puts $fanout_table [format "%-13s %-11d %-5d %-24s %s" [join $kinds ,] $macro_pins $loads $cell $key]
  if {![string match TIE* $cell]} {
    foreach kind $kinds {
      dict set control_fanout $kind [expr {max([dict get $control_fanout $kind], $macro_pins)}]
    }
  }
}
close $fanout_table

# Report the summary and the worst paths in full
report_check_types -max_slew -max_capacitance -violators -digits 1 > $out/slew.rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/worst.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/hold_worst.rpt
write_paths $out/hold_paths.rpt [find_timing_paths -path_delay min -group_path_count $path_count \
                                   -endpoint_path_count 1 -sort_by_slack]
set summary [open $out/summary.rpt w]
puts $summary "top $top"
puts $summary "clock_ps $clock_ps"
puts $summary $port_summary
puts $summary "ram_macros [llength $macros]"
foreach kind {ce_in we_in addr_in} {
  puts $summary "most_macro_pins_per_${kind}_driver [dict get $control_fanout $kind]"
}
puts $summary "wns_ps [format %.1f [worst_slack -max]]"
puts $summary "tns_ps [format %.1f [total_negative_slack -max]]"
puts $summary "failing_endpoints [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]"
puts $summary "failing_internal_endpoints $internal_failing"
foreach corner {slow fast} {
  puts $summary "setup_wns_ps_$corner [format %.1f [worst_slack -corner $corner -max]]"
}
foreach corner {slow fast} {
  puts $summary "hold_wns_ps_$corner [format %.1f [worst_slack -corner $corner -min]]"
  puts $summary "hold_failing_endpoints_$corner [llength [find_timing_paths -corner $corner -path_delay min \
    -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]"
}
puts $summary "hold_failing_internal_endpoints [llength [find_timing_paths -path_delay min -from $internal_from \
  -to $internal_to -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]"
puts $summary "slew_or_cap_violations [llength [regexp -all -inline -line {\(VIOLATED\)$} \
  [read [open $out/slew.rpt]]]]"
close $summary
puts [read [open $out/summary.rpt]]
puts "sta: paths in $out/paths.rpt and $out/paths_internal.rpt, full reports in $out/worst.rpt"
puts "sta: hold paths in $out/hold_paths.rpt, full report in $out/hold_worst.rpt"
if {[file exists $out/unit_routes.rpt]} {
  puts "sta: failing register paths by the units they pass in $out/unit_routes.rpt"
}

# Fail on any negative setup or hold slack at either corner
set failed 0
foreach {check delay} {setup max hold min} {
  set worst [worst_slack -$delay]
  set verdict [expr {$worst < 0 ? "FAIL" : "PASS"}]
  puts "sta: $check $verdict, worst slack [format %.1f $worst] ps"
  if {$worst < 0} {
    set failed 1
  }
}
if {$failed} {
  puts "sta: FAIL $top"
  exit 1
}
puts "sta: PASS $top"
