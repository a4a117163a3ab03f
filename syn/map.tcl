# The mapping steps follow scripts/synth.tcl of the flow, so a unit mapped
# here gets the cells it gets in the flow's own netlist. Flow variables come
# from "make print-NAME" output, one "NAME: value" line each.

proc read_flow_vars { path } {
  set vars [dict create]
  set file [open $path]
  foreach line [split [read $file] \n] {
    if { $line eq "" } {
      continue
    }
    if { ![regexp {^([A-Z0-9_]+): ?(.*)$} $line -> name value] } {
      error "$path: cannot parse \"$line\""
    }
    dict set vars $name [string trim $value]
  }
  close $file
  foreach name {
    LIB_FILES DONT_USE_CELLS LATCH_MAP_FILE SCRIPTS_DIR ABC_AREA ABC_DRIVER_CELL
    ABC_LOAD_IN_FF ABC_CLOCK_PERIOD_IN_PS TIEHI_CELL_AND_PORT TIELO_CELL_AND_PORT
    SYNTH_MEMORY_MAX_BITS
  } {
    if { ![dict exists $vars $name] || [dict get $vars $name] eq "" } {
      error "$path: flow variable $name is empty"
    }
  }
  return $vars
}

proc library_args { vars } {
  set args {}
  foreach lib [dict get $vars LIB_FILES] {
    lappend args -liberty $lib
  }
  return $args
}

proc read_libraries { vars } {
  read_liberty -overwrite -setattr liberty_cell -lib {*}[dict get $vars LIB_FILES]
}

# Modules with keep_hierarchy set stay apart, everything else is flattened
proc map_design { vars top constr } {
  set lib_args [library_args $vars]
  set dont_use {}
  foreach cell [dict get $vars DONT_USE_CELLS] {
    lappend dont_use -dont_use $cell
  }
  set synth_args [dict get $vars SYNTH_ARGS]
  if { [dict exists $vars SYNTH_OPERATIONS_ARGS] && [dict get $vars SYNTH_OPERATIONS_ARGS] ne "" } {
    lappend synth_args {*}[dict get $vars SYNTH_OPERATIONS_ARGS]
  } else {
    lappend synth_args -extra-map [file dirname [dict get $vars SCRIPTS_DIR]]/platforms/common/lcu_kogge_stone.v
  }
  if { [dict get $vars ABC_AREA] } {
    set abc_script [dict get $vars SCRIPTS_DIR]/abc_area.script
  } else {
    set abc_script [dict get $vars SCRIPTS_DIR]/abc_speed.script
  }

  # coarse and fine
  hierarchy -check -top $top
  synth -top $top -flatten -run :fine {*}$synth_args

  # the flow refuses memories above SYNTH_MEMORY_MAX_BITS
  foreach path [split [string trim [tee -q -s result.string select -list {t:$mem_v2}]] \n] {
    set index [string first / $path]
    set module [string range $path 0 [expr { $index - 1 }]]
    set cell [string range $path [expr { $index + 1 }] end]
    set bits [expr { [rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE] }]
    if { $bits > [dict get $vars SYNTH_MEMORY_MAX_BITS] } {
      error "$path: memory of $bits bits, above SYNTH_MEMORY_MAX_BITS"
    }
  }
  synth -top $top -run fine: {*}$synth_args
  chformal -remove
  delete {t:$print}
  opt -purge

  # latches, flops, logic
  techmap -map [dict get $vars LATCH_MAP_FILE]
  dfflibmap {*}$lib_args {*}$dont_use
  opt
  setundef -zero
  set file [open $constr w]
  puts $file "set_driving_cell [dict get $vars ABC_DRIVER_CELL]"
  puts $file "set_load [dict get $vars ABC_LOAD_IN_FF]"
  close $file
  abc -script $abc_script {*}$lib_args {*}$dont_use -constr $constr \
    -D [dict get $vars ABC_CLOCK_PERIOD_IN_PS]
  splitnets
  opt_clean -purge

  # ties and pass-through buffers
  hilomap -singleton -hicell {*}[dict get $vars TIEHI_CELL_AND_PORT] \
    -locell {*}[dict get $vars TIELO_CELL_AND_PORT]
  if { [dict exists $vars SYNTH_INSBUF] && [dict get $vars SYNTH_INSBUF] } {
    insbuf -buf {*}[dict get $vars MIN_BUF_CELL_AND_PORTS]
  }
  check -assert -mapped
}

# Area and kind (flop, latch, clock_gate or logic) of every library cell
proc library_cells { vars } {
  set cells [dict create]
  foreach lib [dict get $vars LIB_FILES] {
    set file [open $lib]
    set cell ""
    while { [gets $file line] >= 0 } {
      if { [regexp {^\s*cell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)} $line -> cell] } {
        dict set cells $cell [dict create kind logic area ""]
      } elseif { $cell eq "" } {
        continue
      } elseif { [regexp {^\s*area\s*:\s*([0-9.eE+-]+)\s*;} $line -> area] } {
        if { [dict get $cells $cell area] eq "" } {
          dict set cells $cell area $area
        }
      } elseif { [dict get $cells $cell kind] ne "logic" } {
        continue
      } elseif { [regexp {^\s*clock_gating_integrated_cell\s*:} $line] } {
        dict set cells $cell kind clock_gate
      } elseif { [regexp {^\s*ff\s*\(} $line] } {
        dict set cells $cell kind flop
      } elseif { [regexp {^\s*latch\s*\(} $line] } {
        dict set cells $cell kind latch
      }
    }
    close $file
  }
  return $cells
}

# Cell counts by type of every module in a "stat -json" file
proc stat_modules { path } {
  set file [open $path]
  set lines [split [read $file] \n]
  close $file
  set modules [dict create]
  set module ""
  set inside 0
  foreach line $lines {
    if { [regexp {^      "(?:\\\\)?([^"]+)": \{$} $line -> module] } {
      dict set modules $module [dict create]
      set inside 0
    } elseif { [regexp {^\s*"num_cells_by_type": \{} $line] } {
      set inside 1
    } elseif { $inside && [regexp {^\s*\}} $line] } {
      set inside 0
    } elseif { $inside } {
      if { ![regexp {^\s*"(?:\\\\)?([^"]+)": ([0-9]+),?$} $line -> cell count] } {
        error "$path: cannot parse \"$line\""
      }
      dict set modules $module $cell $count
    }
  }
  if { [dict size $modules] == 0 } {
    error "$path: no modules"
  }
  return $modules
}
