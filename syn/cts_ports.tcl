# port timing against the own clock tree
# A unit port faces a flop of a neighbouring unit on the same clock tree, but a
# port delay is counted from the ideal clock edge, so after clock tree synthesis
# every port-to-flop path would be charged the whole insertion delay in the hold
# check, and every flop-to-port path in the setup check. Before the first timing
# repair each port delay is therefore counted from the clock pin of the flop whose
# latency is nearest the mean of its clock's flops, in every corner.
proc rkb_reference_ports {} {
  set references {}
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set pins [get_pins -quiet -of_objects [all_registers -clock $name] \
      -filter "direction == input && is_clock == 1"]
    if {[llength $pins] == 0} {
      continue
    }
    set arrivals {}
    foreach pin $pins {
      lappend arrivals [get_property $pin arrival_max_rise]
    }
    set mean [expr {[tcl::mathop::+ {*}$arrivals] / [llength $arrivals]}]
    set best {}
    set best_distance {}
    foreach pin $pins arrival $arrivals {
      set distance [expr {abs($arrival - $mean)}]
      if {$best eq {} || $distance < $best_distance} {
        set best $pin
        set best_distance $distance
      }
    }
    dict set references $name [get_full_name $best]
    puts "ports of $name counted from [get_full_name $best], latency [format %.1f [get_property $best arrival_max_rise]] ps at the slow corner against a mean of [format %.1f $mean]"
  }

  # the constraints as read, each port delay again with its reference pin
  set sdc [file join $::env(RESULTS_DIR) rkb_ports_before_reference.sdc]
  write_sdc -no_timestamp $sdc
  set stream [open $sdc r]
  set lines [split [read $stream] "\n"]
  close $stream
  file delete $sdc
  foreach line $lines {
    if {![regexp {^set_(input|output)_delay .*-clock \[get_clocks \{(\w+)\}\]} $line -> kind clock]} {
      continue
    }
    if {![dict exists $references $clock] || [string match "*-reference_pin*" $line]} {
      continue
    }
    regsub { -add_delay} $line {} line
    if {![regsub {(\[get_ports (\{[^\}]*\}|[^ \{\}]+)\])$} $line "-reference_pin \[get_pins {[dict get $references $clock]}\] \\1" line]} {
      error "no port list found in: $line"
    }
    eval $line
  }
}

rename repair_timing_helper rkb_flow_repair_timing_helper
proc repair_timing_helper {args} {
  rkb_reference_ports
  if {[info exists ::env(RKB_MAX_BUFFER_PERCENT)]} {
    lappend args -max_buffer_percent $::env(RKB_MAX_BUFFER_PERCENT)
  }
  rkb_flow_repair_timing_helper {*}$args
}
