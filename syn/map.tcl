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
proc map_generic { vars top } {
  set synth_args [dict get $vars SYNTH_ARGS]
  if { [dict exists $vars SYNTH_OPERATIONS_ARGS] && [dict get $vars SYNTH_OPERATIONS_ARGS] ne "" } {
    lappend synth_args {*}[dict get $vars SYNTH_OPERATIONS_ARGS]
  } else {
    lappend synth_args -extra-map [file dirname [dict get $vars SCRIPTS_DIR]]/platforms/common/lcu_kogge_stone.v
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

  # latches and flops
  techmap -map [dict get $vars LATCH_MAP_FILE]
  dfflibmap {*}[library_args $vars] {*}[dont_use_args $vars]
  opt
  setundef -zero
}

proc dont_use_args { vars } {
  set args {}
  foreach cell [dict get $vars DONT_USE_CELLS] {
    lappend args -dont_use $cell
  }
  return $args
}

# Logic of the selected modules through ABC with the given Liberty files, its
# output kept in $log
proc map_logic { vars constr libs selection log } {
  if { [dict get $vars ABC_AREA] } {
    set abc_script [dict get $vars SCRIPTS_DIR]/abc_area.script
  } else {
    set abc_script [dict get $vars SCRIPTS_DIR]/abc_speed.script
  }
  set lib_args {}
  foreach lib $libs {
    lappend lib_args -liberty $lib
  }
  set file [open $constr w]
  puts $file "set_driving_cell [dict get $vars ABC_DRIVER_CELL]"
  puts $file "set_load [dict get $vars ABC_LOAD_IN_FF]"
  close $file
  tee -q -a $log abc -script $abc_script {*}$lib_args {*}[dont_use_args $vars] -constr $constr \
    -D [dict get $vars ABC_CLOCK_PERIOD_IN_PS] {*}$selection
}

# ties and pass-through buffers
proc map_finish { vars } {
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell {*}[dict get $vars TIEHI_CELL_AND_PORT] \
    -locell {*}[dict get $vars TIELO_CELL_AND_PORT]
  if { [dict exists $vars SYNTH_INSBUF] && [dict get $vars SYNTH_INSBUF] } {
    insbuf -buf {*}[dict get $vars MIN_BUF_CELL_AND_PORTS]
  }
  check -assert -mapped
}

# The wire load that ABC used for each module it mapped, from its log
proc abc_wire_loads { log } {
  set file [open $log]
  set text [read $file]
  close $file
  set models [dict create]
  set module ""
  foreach line [split $text \n] {
    if { [regexp {Extracting gate netlist of module `\\?([^']+)'} $line -> module] } {
      dict set models $module ""
    } elseif { [string match "*nothing to map*" $line] && $module ne "" } {
      dict set models $module empty
    } elseif { [regexp {ABC: WireLoad = "([^"]+)"} $line -> model] } {
      if { $module eq "" } {
        error "$log: wire load reported outside a module"
      }
      dict set models $module $model
    }
  }
  dict for {module model} $models {
    if { $model eq "" } {
      error "$log: ABC reported no wire load for $module"
    }
  }
  return $models
}

# The Liberty file that carries the wire-load selection, the selection's rows
# as {from to model} and the model of an area, chosen as ABC chooses it
proc wire_load_table { vars } {
  foreach lib [dict get $vars LIB_FILES] {
    set file [open $lib]
    set text [read $file]
    close $file
    if { ![regexp {default_wire_load_selection\s*:\s*"?([A-Za-z0-9_]+)"?\s*;} $text -> selection] } {
      continue
    }
    set pattern "wire_load_selection\\s*\\(\\s*\"?$selection\"?\\s*\\)\\s*\\{(\[^\}\]*)\\}"
    if { ![regexp $pattern $text -> body] } {
      error "$lib: wire_load_selection $selection not found"
    }
    set rows {}
    foreach {all from to model} [regexp -all -inline \
      {wire_load_from_area\s*\(\s*([0-9.eE+-]+)\s*,\s*([0-9.eE+-]+)\s*,\s*"?([A-Za-z0-9_]+)"?\s*\)} $body] {
      lappend rows [list $from $to $model]
    }
    if { [llength $rows] == 0 } {
      error "$lib: wire_load_selection $selection has no rows"
    }
    return [dict create lib $lib rows $rows]
  }
  error "no library file has a default_wire_load_selection"
}

proc wire_load_model { table area } {
  foreach row [dict get $table rows] {
    lassign $row from to model
    if { $area >= $from && $area < $to } {
      return $model
    }
  }
  return [lindex [dict get $table rows] end 2]
}

# Run-time copies of the library files in which the selection is replaced by
# one default model, so ABC uses that model whatever the area it sees
proc wire_load_libraries { vars table model directory } {
  set libs {}
  foreach lib [dict get $vars LIB_FILES] {
    if { $lib ne [dict get $table lib] } {
      lappend libs $lib
      continue
    }
    file mkdir $directory/$model
    set copy $directory/$model/[file tail $lib]
    set file [open $lib]
    set text [read $file]
    close $file
    if { [regsub {default_wire_load_selection\s*:[^;]*;} $text {} text] != 1 } {
      error "$lib: default_wire_load_selection not replaced"
    }
    if { [regsub {default_wire_load\s*:[^;]*;} $text "default_wire_load : \"$model\";" text] != 1 } {
      error "$lib: default_wire_load not replaced"
    }
    set file [open $copy w]
    puts -nonewline $file $text
    close $file
    lappend libs $copy
  }
  return $libs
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

# standard-cell area and latch count of one module, instances of units apart
proc module_cells { library cells } {
  set area 0.0
  set latches 0
  dict for {cell count} $cells {
    if { ![dict exists $library $cell] || ![string match sg13g2_* $cell] } {
      continue
    }
    set area [expr { $area + $count * [dict get $library $cell area] }]
    if { [dict get $library $cell kind] eq "latch" } {
      incr latches $count
    }
  }
  return [list $area $latches]
}

proc mapped_modules { library json } {
  tee -q -o $json stat -json
  set figures [dict create]
  dict for {module cells} [stat_modules $json] {
    dict set figures $module [module_cells $library $cells]
  }
  return $figures
}

proc set_area { figures counts modules } {
  set area 0.0
  foreach module $modules {
    set area [expr { $area + [dict get $counts $module] * [lindex [dict get $figures $module] 0] }]
  }
  return $area
}

# Maps the logic of the design that map_generic left, so that each set of
# modules gets the wire load that the set's own standard-cell area selects.
# The first pass takes the library's own selection, which ABC makes from the
# logic it sees, flops excluded. A set whose area selects another model is
# mapped again from its generic modules with that model, until no model
# changes. Returns the models by set, the area and latches by module, and the
# table.
proc map_settled { vars prefix sets counts library } {
  set table [wire_load_table $vars]
  set log ${prefix}_abc.log
  set constr ${prefix}_abc.constr

  # module names hold brackets, so sets are selected by an attribute
  set index 0
  set tags [dict create]
  dict for {name modules} $sets {
    dict set tags $name set[incr index]
    foreach module $modules {
      rtlil::set_attr -mod -string $module bcp_set [dict get $tags $name]
    }
  }
  design -save generic

  file delete $log
  map_logic $vars $constr [dict get $vars LIB_FILES] {} $log
  map_finish $vars
  set figures [mapped_modules $library ${prefix}_stat.json]
  set used [settled_models $sets [abc_wire_loads $log]]

  set order [lmap row [dict get $table rows] { lindex $row 2 }]
  for {set pass 2} {1} {incr pass} {
    set changed [dict create]
    dict for {name modules} $sets {
      set model [wire_load_model $table [set_area $figures $counts $modules]]
      set current [dict get $used $name]
      if { $current in [list $model empty] } {
        continue
      }
      # A set whose area lies near a step of the table can select the
      # smaller model when mapped with the larger one and the larger when
      # mapped with the smaller. After the first remap it keeps the larger.
      if { $pass > 2 && [lsearch $order $model] < [lsearch $order $current] } {
        continue
      }
      dict lappend changed $model [dict get $tags $name]
    }
    if { [dict size $changed] == 0 } {
      break
    }
    if { $pass > 4 } {
      error "the wire loads did not settle in three passes: $changed after $used"
    }

    file delete $log
    dict for {model names} $changed {
      set selection [lmap tag $names { string cat A:bcp_set= $tag }]
      delete {*}$selection
      design -copy-from generic {*}$selection
      set libs [wire_load_libraries $vars $table $model [file dirname $prefix]/wire_load]
      map_logic $vars $constr $libs $selection $log
    }
    map_finish $vars
    set figures [mapped_modules $library ${prefix}_stat.json]

    # ABC must report the model it was given for every module it mapped
    set reported [settled_models $sets [abc_wire_loads $log]]
    dict for {model names} $changed {
      dict for {name tag} $tags {
        if { $tag ni $names } {
          continue
        }
        if { [dict get $reported $name] ne $model } {
          error "$name: ABC used wire load \"[dict get $reported $name]\", not $model"
        }
        dict set used $name $model
      }
    }
  }
  return [list $used $figures $table]
}

# The one model that ABC reported for the modules of each set, "mixed" where
# they differ. A module that ABC did not report had no logic to map, and a
# set of such modules only is "empty".
proc settled_models { sets reported } {
  set models [dict create]
  dict for {name modules} $sets {
    set seen {}
    foreach module $modules {
      if { [dict exists $reported $module] && [dict get $reported $module] ne "empty" } {
        lappend seen [dict get $reported $module]
      }
    }
    set seen [lsort -unique $seen]
    if { [llength $seen] == 0 } {
      dict set models $name empty
    } elseif { [llength $seen] == 1 } {
      dict set models $name [lindex $seen 0]
    } else {
      dict set models $name mixed
    }
  }
  return $models
}
