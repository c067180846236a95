# Setup timing of a synthesized netlist at the slow corner

# Read the settings from make
set top        $::env(SYN_TOP)
set out        $::env(SYN_OUT)
set clock_ps   $::env(SYN_CLOCK_PS)
set io_percent $::env(SYN_IO_PERCENT)
set path_count $::env(SYN_PATHS)

# Skip the warnings on the library's own timing groups
suppress_msg 1212

# Read the cells first, so that times are in picoseconds
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top

# Constrain the clock and ports
set io_delay [expr {$clock_ps * $io_percent / 100.0}]
create_clock -name clk -period $clock_ps [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Leave the reset untimed, because its tree is only built in layout
set_false_path -from [get_ports rst_n]

# Group paths into RAM macro inputs, port to port and the rest
set macros [get_cells -quiet -filter "ref_name =~ fakeram*" *]
if {[llength $macros] > 0} {
  group_path -name macro_inputs -to $macros
}
group_path -name port_to_port -from $data_inputs -to [all_outputs]

puts "sta: $top, clock $clock_ps ps, port delays $io_delay ps"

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

# List the worst path to each of the worst end points
set table [open $out/paths.rpt w]
puts $table [format "%-9s %-6s %-8s %s -> %s" slack depth stage startpoint endpoint]
foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
                    -endpoint_path_count 1 -sort_by_slack] {
  lassign [path_depth $path_end] depth slowest
  puts $table [format "%-9.1f %-6d %-8.1f %s -> %s" [get_property $path_end slack] \
    $depth $slowest [point_name [get_property $path_end startpoint]] \
    [point_name [get_property $path_end endpoint]]]
}
close $table

# Report the summary and the worst paths in full
report_check_types -max_slew -max_capacitance -violators -digits 1 > $out/slew.rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/worst.rpt
set summary [open $out/summary.rpt w]
puts $summary "top $top"
puts $summary "clock_ps $clock_ps"
puts $summary "io_delay_ps $io_delay"
puts $summary "ram_macros [llength $macros]"
puts $summary "wns_ps [format %.1f [worst_slack -max]]"
puts $summary "tns_ps [format %.1f [total_negative_slack -max]]"
puts $summary "failing_endpoints [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]"
puts $summary "slew_or_cap_violations [llength [regexp -all -inline -line {\(VIOLATED\)$} \
  [read [open $out/slew.rpt]]]]"
close $summary
puts [read [open $out/summary.rpt]]
puts "sta: paths in $out/paths.rpt, full reports in $out/worst.rpt"

# Fail on any negative setup slack
set worst [worst_slack -max]
if {$worst < 0} {
  puts "sta: FAIL $top: worst slack [format %.1f $worst] ps"
  exit 1
}
puts "sta: PASS $top: worst slack [format %.1f $worst] ps"
