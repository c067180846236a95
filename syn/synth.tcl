# Synthesis to ASAP7 standard cells

# Read the settings from make
set top        $::env(SYN_TOP)
set params     $::env(SYN_PARAMS)
set out        $::env(SYN_OUT)
set abc_ps     $::env(SYN_ABC_PS)
set std_libs   $::env(SYN_STD_LIBS)
set macros     $::env(SYN_MACROS)
set keep_units $::env(SYN_KEEP_UNITS)
set dont_use   {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Print a step to the terminal and the log
proc step {message} {
  puts "synth: $message"
  yosys log "synth: $message"
}

# Build the option lists
set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set param_args {}
foreach param $params {
  lappend param_args -G $param
}
set macro_args {}
foreach macro $macros {
  lappend macro_args --blackboxed-module $macro
}

# Read the design with the RAM macros as black boxes
step "reading $top $params"
set hierarchy_args {}
if {$keep_units} {
  lappend hierarchy_args --keep-hierarchy
}
yosys read_slang -DSYNTHESIS -f rtl/bnc.f -f rtl/bnc_sim_macros.f \
  --allow-toplevel-iface-ports {*}$hierarchy_args {*}$macro_args --top $top {*}$param_args
yosys hierarchy -check -top $top

# Keep each instance of the top apart until it is mapped, because Yosys's
# FSM search and coarse optimization take far longer on the whole block
# flattened than on its units one by one. The front end names each module
# after its instance path, as <module>$<top>.<instance>.
if {$keep_units} {
  yosys tee -q -o $out/modules.txt ls
  set prefix "\$$top."
  set units {}
  foreach line [split [read [open $out/modules.txt]] "\n"] {
    set module [string trim $line]
    set at [string first $prefix $module]
    if {$at > 0} {
      set instance [string range $module [expr {$at + [string length $prefix]}] end]
      if {[string first . $instance] < 0} {
        lappend units $module
      }
    }
  }
  if {[llength $units] == 0} {
    error "synth: no instances found below $top"
  }
  step "keeping [llength $units] units apart until mapped"
  foreach unit $units {
    yosys setattr -mod -set keep_hierarchy 1 $unit
  }

  # Drop the all-x buffers that the front end puts on every modport output
  # a module leaves undriven. Flattened beside the real driver of the net,
  # they would conflict with it, and opt would keep the x.
  yosys write_rtlil $out/read.il
  exec awk {
    /^  attribute / && !in_cell { held = held $0 "\n"; next }
    /^  cell / { in_cell = 1; block = held $0 "\n"; held = ""; is_buf = ($2 == "$buf"); all_x = 0; next }
    in_cell {
      block = block $0 "\n"
      if ($1 == "connect" && $2 == "\\A" && $3 ~ /^[0-9]+'x+$/) all_x = 1
      if ($0 == "  end") {
        if (is_buf && all_x) dropped++; else printf "%s", block
        in_cell = 0
      }
      next
    }
    { printf "%s", held; held = ""; print }
    END { print "synth: dropped " dropped + 0 " all-x buffers" > "/dev/stderr" }
  } $out/read.il > $out/read_clean.il 2>@ stderr
  yosys design -reset
  yosys read_rtlil $out/read_clean.il
  file delete $out/read.il $out/read_clean.il
  yosys hierarchy -check -top $top
}

# Keep the flops that drive a wire marked keep. These are copies of one
# register that split a high fanout, and opt_merge would join them again.
yosys proc
yosys setattr -set keep 1 a:keep %ci1 t:\$dff %i

# Flatten each unit and stop on a net with two drivers
if {$keep_units} {
  yosys flatten
  yosys tee -q -o $out/check_units.rpt check
  if {[regexp {conflicting drivers} [read [open $out/check_units.rpt]]]} {
    error "synth: nets with conflicting drivers, see $out/check_units.rpt"
  }
}

# Load the cells as black boxes, so that checks know their pins
foreach lib $std_libs {
  yosys read_liberty -lib $lib
}

# Optimize at word level and flatten
step "coarse optimization"
yosys synth -top $top -flatten -run :fine
yosys opt -fast -full
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast

# Map the flip-flops, which have no enable or reset in this library
step "mapping flip-flops"
yosys dfflegalize -cell {$_DFF_P_} 01
yosys rename -wire
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt

# Map the logic for the clock period less the register overhead, which abc
# does not see
step "mapping logic with abc for $abc_ps ps"
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $abc_ps -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
yosys opt_clean -purge

# Join the mapped units into one netlist
if {$keep_units} {
  yosys tee -q -o $out/units_area.rpt stat {*}$lib_args
  step "flattening the mapped units"
  yosys setattr -mod -unset keep_hierarchy
  yosys flatten
  yosys opt_clean -purge
}

# Tie constants and clean up the netlist
yosys setundef -zero -undriven
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets
yosys opt_clean -purge
yosys check -assert

# Report the cells, with macros listed but without area
yosys tee -o $out/area.rpt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
step "wrote $out/netlist.v"
