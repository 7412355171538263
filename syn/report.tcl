set stage $::env(RKB_STAGE)
set summary_file $::env(RKB_SUMMARY)
set path_file $::env(RKB_PATHS)
set path_count 20

# A composed design is timed from its own logic, with every part replaced by
# the timing model written at the part's synthesis. OpenROAD links only
# instances that have a LEF master, and the models have none, so each part
# gets an abstract LEF of its liberty area with unplaced pins.
proc write_part_lef {file_name parts} {
  set out [open $file_name w]
  puts $out "VERSION 5.8 ;"
  puts $out "BUSBITCHARS \"\[\]\" ;"
  puts $out "DIVIDERCHAR \"/\" ;"
  foreach part $parts {
    set cell [lindex [get_lib_cells */$part] 0]
    if {$cell eq ""} {
      error "no timing model of $part"
    }
    set area [get_property $cell area]
    if {$area <= 0} {
      error "timing model of $part has no area"
    }
    set side [expr {ceil(sqrt($area) * 1000) / 1000.0}]
    puts $out "MACRO $part"
    puts $out "  CLASS BLOCK ;"
    puts $out "  ORIGIN 0 0 ;"
    puts $out "  SIZE $side BY $side ;"
    set ports [$cell liberty_port_iterator]
    while {[$ports has_next]} {
      set port [$ports next]
      set names {}
      if {[$port is_bus]} {
        set bits [$port member_iterator]
        while {[$bits has_next]} {
          lappend names [get_name [$bits next]]
        }
      } else {
        lappend names [get_name $port]
      }
      set direction [string toupper [get_property $port direction]]
      foreach name $names {
        puts $out "  PIN $name"
        puts $out "    DIRECTION $direction ;"
        puts $out "    USE SIGNAL ;"
        puts $out "    PORT"
        puts $out "      LAYER M4 ;"
        puts $out "        RECT 0 0 0.024 0.024 ;"
        puts $out "    END"
        puts $out "  END $name"
      }
    }
    puts $out "END $part"
  }
  puts $out "END LIBRARY"
  close $out
}

set parts {}
if {$stage eq "hier"} {
  set parts $::env(RKB_PARTS)
  source $::env(SCRIPTS_DIR)/load.tcl
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  foreach corner {WC BC} {
    foreach lib $::env(RKB_MODELS_$corner) {
      read_liberty -corner $corner $lib
    }
  }
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
  write_part_lef $::env(RKB_PART_LEF) $parts
  read_lef $::env(RKB_PART_LEF)
  read_verilog $::env(RKB_NETLIST)
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
  if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
    source $::env(PLATFORM_DIR)/derate.tcl
  }
  source $::env(PLATFORM_DIR)/setRC.tcl
  set sta_recovery_removal_checks_enabled 0
} elseif {$stage eq "synth"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc

  # Recovery and removal are left to the placed design, where the reset tree
  # is built, so only data pins are timed here.
  set sta_recovery_removal_checks_enabled 0
} elseif {$stage eq "final"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "unknown stage $stage"
}

proc ps {value} {
  return [format "%.1f" $value]
}

# logic depth counts every cell output after the launch point
proc logic_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

# Path ends are only valid until the next path search, so every figure of
# the worst path is taken at once.
proc worst_path {delay corner} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
  if {[llength $path_ends] == 0} {
    error "no constrained $delay path at corner $corner"
  }
  set worst [lindex $path_ends 0]
  foreach path_end $path_ends {
    if {[get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return [dict create \
    slack [get_property $worst slack] \
    start [get_full_name [get_property $worst startpoint]] \
    end [get_full_name [get_property $worst endpoint]] \
    depth [logic_depth $worst]]
}

# cells and area, without fill and tap cells, and for a composed design
# without its parts
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP} || [$master getName] in $parts} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}

# Abc buffers nets as chains and leaves nets into macro pins unbuffered,
# and the flow rebuilds the buffering only after placement. Its buffers are
# therefore removed and every net is buffered again by gain, so that the
# synthesis figures are not set by an overloaded gate or a buffer chain.
# The own logic of a composed design is rebuffered in the same way.
# Every port gets a buffer first, as global placement gives it in a layout.
# Without it an input pin of a timing model carries the load of every gate
# behind it (1.5 pF on fire_i of the transmit sequencer), which the driving
# unit's model cannot drive in a composed parent.
if {$stage in {synth hier}} {
  set synthesized [worst_path max WC]
  remove_buffers
  buffer_ports
  repair_design -pre_placement

  # port timing of the design, for a parent that is timed with it as a part
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      -cell_name $::env(DESIGN_NAME) $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
  }
}
set buffers 0
foreach inst [$block getInsts] {
  if {[string match BUF* [[$inst getMaster] getName]]} {
    incr buffers
  }
}

# setup at the slow corner
set setup [worst_path max WC]
set failing 0
set total_negative 0.0
foreach path_end [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0] {
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    incr failing
    set total_negative [expr {$total_negative + $slack}]
  }
}

# hold at the fast corner
set hold [worst_path min BC]

# ingress FIFO crossing, which must be held by its max delay
set crossings {}
if {[llength [get_clocks -quiet afe_clk]] > 0} {
  foreach {from to} {afe_clk core_clk core_clk afe_clk} {
    set path_ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
      -path_delay max -corner WC -group_path_count 1]
    if {[llength $path_ends] == 0} {
      # With the parts as timing models the FIFO is inside the ingress model,
      # whose own run times the crossing; the script takes its figures.
      if {$stage eq "hier"} {
        puts "no path from $from to $to in the own logic"
        continue
      }
      error "no path from $from to $to"
    }
    set path_end [lindex $path_ends 0]
    if {![$path_end is_path_delay]} {
      error "path from $from to $to is not held by a max delay"
    }
    lappend crossings $from $to [get_property $path_end slack]
  }
}

# recovery and removal of the released resets
proc worst_reset {delay corner} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -path_group asynchronous \
    -group_path_count 1]
  if {[llength $path_ends] == 0} {
    error "no $delay reset path at corner $corner"
  }
  return [get_property [lindex $path_ends 0] slack]
}

# routing violations left by the detailed router
proc drc_count {} {
  set file_name $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $file_name]} {
    error "no $file_name"
  }
  set in [open $file_name]
  set count [regexp -all -line {^\s*violation type:} [read $in]]
  close $in
  return $count
}

set out [open $summary_file w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "stage $stage"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "area_um2 [format %.1f $area]"
puts $out "buffers $buffers"
if {$stage in {synth hier}} {
  puts $out "setup_wns_synthesized_wc_ps [ps [dict get $synthesized slack]]"
}
puts $out "setup_wns_wc_ps [ps [dict get $setup slack]]"
puts $out "setup_tns_wc_ps [ps $total_negative]"
puts $out "setup_failing_endpoints $failing"
puts $out "setup_start [dict get $setup start]"
puts $out "setup_end [dict get $setup end]"
puts $out "setup_depth [dict get $setup depth]"
puts $out "hold_wns_bc_ps [ps [dict get $hold slack]]"
puts $out "hold_start [dict get $hold start]"
puts $out "hold_end [dict get $hold end]"
foreach {from to slack} $crossings {
  puts $out "crossing_${from}_${to}_wc_ps [ps $slack]"
}
if {$stage eq "final"} {
  puts $out "recovery_wns_wc_ps [ps [worst_reset max WC]]"
  puts $out "removal_wns_bc_ps [ps [worst_reset min BC]]"
  puts $out "drc_violations [drc_count]"
}
close $out

# worst paths to distinct endpoints
report_checks -path_delay max -corner WC -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout} -format full > $path_file
report_checks -path_delay max -corner WC -group_path_count 1000 -endpoint_path_count 1 \
  -format end >> $path_file
report_checks -path_delay min -corner BC -group_path_count 1 -format full >> $path_file
foreach {from to slack} $crossings {
  report_checks -from [get_clocks $from] -to [get_clocks $to] -path_delay max -corner WC \
    -format full >> $path_file
}
if {$stage eq "final"} {
  report_checks -path_delay max -corner WC -path_group asynchronous -format full >> $path_file
  report_checks -path_delay min -corner BC -path_group asynchronous -format full >> $path_file
}
