# Synthesis to ASAP7 standard cells

# Read the settings from make
set top        $::env(SYN_TOP)
set params     $::env(SYN_PARAMS)
set out        $::env(SYN_OUT)
set abc_ps     $::env(SYN_ABC_PS)
set std_libs   $::env(SYN_STD_LIBS)
set macros     $::env(SYN_MACROS)
set keep_units $::env(SYN_KEEP_UNITS)
set stage      $::env(SYN_STAGE)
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

# Read the design with its units kept as modules of their own when asked
proc read_design {} {
  global top params out keep_units macro_args param_args
  step "reading $top $params"
  set units {}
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
  return $units
}

# Load the cells as black boxes, so that checks know their pins
proc load_cells {} {
  global std_libs
  foreach lib $std_libs {
    yosys read_liberty -lib $lib
  }
}

# Map the logic for the clock period less the register overhead, which abc
# does not see
proc map_logic {constr} {
  global abc_ps abc_script lib_args dont_use_args
  set file [open $constr w]
  puts $file "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $file "set_load 3.898"
  close $file
  yosys abc -D $abc_ps -constr $constr -script $abc_script {*}$lib_args {*}$dont_use_args
  yosys opt_clean -purge
}

# Map one module to cells. The FSM search is left out when the units are
# mapped apart, because on the remote request tracker it examined several
# hundred state registers for minutes and recoded none.
proc map_module {module constr} {
  global abc_ps lib_args dont_use_args keep_units
  set fsm_args {}
  if {$keep_units} {
    set fsm_args -nofsm
  }

  # Optimize at word level and flatten
  step "coarse optimization of $module"
  yosys synth -top $module -flatten {*}$fsm_args -run :fine
  yosys opt -fast -full
  yosys memory_map
  yosys opt -full
  yosys techmap
  yosys opt -fast

  # Map the flip-flops, which have no enable or reset in this library
  step "mapping flip-flops of $module"
  yosys dfflegalize -cell {$_DFF_P_} 01
  yosys rename -wire
  yosys dfflibmap {*}$lib_args {*}$dont_use_args
  yosys opt

  step "mapping logic of $module with abc for $abc_ps ps"
  map_logic $constr
}

# Tie constants, check and write the netlist with its cell report
proc write_netlist {} {
  global out lib_args
  yosys setundef -zero -undriven
  yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  yosys splitnets
  yosys opt_clean -purge
  yosys check -assert
  yosys select -assert-none t:\$*

  # Report the cells, with macros listed but without area
  yosys tee -o $out/area.rpt stat {*}$lib_args
  yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
  step "wrote $out/netlist.v"
}

# The abc script is Yosys's default for a Liberty library with a delay
# target, with the step times printed to the log and the sizing steps
# bounded by SYN_ABC_SIZE_ITERATIONS.
set size_iterations $::env(SYN_ABC_SIZE_ITERATIONS)
set abc_steps [list "strash" "&get -n" "&fraig -x" "&put" "scorr" "dc2" "dretime" "retime -o -D $abc_ps" \
                 "time" "strash" "&get -n" "&dch -f" "time" "&nf -D $abc_ps" "&put" "time" "buffer" \
                 "upsize -I $size_iterations -D $abc_ps" "time" "dnsize -D $abc_ps" "time" "stime -p"]
set abc_script "+[string map {" " ","} [join $abc_steps ";"]]"

switch -- $stage {
  all {
    # Map the whole module in one run
    read_design
    load_cells
    map_module $top $out/abc.constr
    write_netlist
  }
  split {
    # Write the units apart, largest first, for one Yosys run each
    set units [read_design]
    yosys write_rtlil $out/units.il
    yosys tee -q -o $out/units_stat.txt stat
    set sizes [dict create]
    set module ""
    foreach line [split [read [open $out/units_stat.txt]] "\n"] {
      if {[regexp {^=== (.*) ===$} $line -> module]} {
        continue
      }
      if {$module in $units && [regexp {^\s+([0-9]+) +cells$} $line -> count]} {
        dict set sizes $module $count
        set module ""
      }
    }
    set list [open $out/units.txt w]
    set index 0
    foreach {module count} [lsort -stride 2 -index 1 -integer -decreasing $sizes] {
      puts $list "[incr index] $count $module"
    }
    close $list
    if {$index != [llength $units]} {
      error "synth: found the size of $index of [llength $units] units"
    }
    step "wrote $index units to $out/units.il"
  }
  unit {
    # Map one unit as the top of its own run
    set index $::env(SYN_UNIT)
    set module [lindex [lsearch -exact -inline -index 0 [split [read [open $out/units.txt]] "\n"] $index] 2]
    if {$module eq ""} {
      error "synth: no unit $index in $out/units.txt"
    }
    yosys read_rtlil $out/units.il
    yosys hierarchy -top $module
    load_cells
    map_module $module $out/abc_$index.constr
    yosys tee -q -o $out/unit_${index}_area.rpt stat {*}$lib_args
    yosys write_verilog -noattr -noexpr -nohex -nodec $out/unit_$index.v
    step "wrote unit $index ($module)"
  }
  join {
    # Map the logic of the top itself around its units
    set units [lmap line [split [string trim [read [open $out/units.txt]]] "\n"] {lindex $line 2}]
    yosys read_rtlil $out/units.il
    foreach module $units {
      yosys blackbox $module
    }
    load_cells
    map_module $top $out/abc.constr

    # Put the mapped units in place of their black boxes. The netlist keeps
    # the units as modules, because flattening the whole block in Yosys took
    # over 8 GB, and timing reads the hierarchy as it is.
    foreach module $units {
      yosys delete $module
    }
    for {set index 1} {$index <= [llength $units]} {incr index} {
      yosys read_verilog $out/unit_$index.v
    }
    yosys hierarchy -check -top $top
    yosys opt_clean -purge
    write_netlist
  }
  default {
    error "synth: unknown stage $stage"
  }
}
