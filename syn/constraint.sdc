current_design $::env(DESIGN_NAME)

# core clock 425 MHz, time unit ps
# The flow reads the synthesis target period from a variable named clk_period,
# so the name must stay.
set clk_period 2352
create_clock -name core_clk -period $clk_period [get_ports clk_i]

# AFE frame clock
# It clocks only the write side of the ingress FIFO. The period is the
# shortest frame spacing allowed with drift, 9 core cycles, rather than the
# nominal 10.
set afe_period [expr {9 * $clk_period}]
set afe_clock [get_ports -quiet afe_clk_i]
if {[llength $afe_clock] > 0} {
  create_clock -name afe_clk -period $afe_period $afe_clock
}

# Setup uncertainty covers jitter and the skew of the ideal clock. Hold is
# checked on one edge, where only skew applies.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# core clock ports
# Every unit port is taken to face a flop in the neighbouring unit, which gets
# a quarter of the period. The earliest input change is set just below
# the fastest clock-to-output delay of an ASAP7 flop at the fast corner (34 ps).
set clock_ports [get_ports -quiet {clk_i afe_clk_i}]
set reset_ports [get_ports -quiet {rst_ni afe_rst_ni}]
set afe_inputs [get_ports -quiet {afe_valid_i afe_data_i*}]
set data_inputs [delete_from_list [all_inputs] [concat $clock_ports $reset_ports $afe_inputs]]

set_input_delay -clock core_clk -max [expr {0.25 * $clk_period}] $data_inputs
set_input_delay -clock core_clk -min 30 $data_inputs
set_output_delay -clock core_clk -max [expr {0.25 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 0 [all_outputs]

# AFE deserializer ports
if {[llength $afe_inputs] > 0} {
  set_input_delay -clock afe_clk -max [expr {0.25 * $afe_period}] $afe_inputs
  set_input_delay -clock afe_clk -min 0 $afe_inputs
}

# ingress FIFO crossing
# Every path between the two clocks belongs to the ingress FIFO: the entry
# registers to the read side, each gray pointer into its synchronizer, and
# each side's reset to the clear pins of the other side's peer reset
# synchronizer. On the AFE side its output clears the write pointer and
# enable, and on the core side logic reads it only after two more stages.
# All are held to one core period without clock latency, which keeps the
# pointer bits within one capture period of each other and settles an entry
# well before it is read, two synchronizer stages after its write. The clocks
# are not declared as asynchronous groups, because OpenSTA then drops the max
# delay. Hold is not checked across the crossing.
if {[llength $afe_clock] > 0} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks afe_clk] -to [get_clocks core_clk]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks afe_clk]
  set_false_path -hold -from [get_clocks afe_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks afe_clk]
}

# resets
# The top's reset ports are asserted asynchronously and released through
# rkb_reset_sync, so no path from them is timed. A unit's reset ports come
# from those synchronizers and are released on their own clock, so they are
# timed like data, which makes recovery and removal of every flop checked.
if {[llength $reset_ports] > 0} {
  if {$::env(DESIGN_NAME) eq "rkb_top"} {
    set_false_path -from $reset_ports
  } else {
    set core_reset [get_ports -quiet rst_ni]
    set afe_reset [get_ports -quiet afe_rst_ni]
    if {[llength $core_reset] > 0} {
      set_input_delay -clock core_clk -max [expr {0.25 * $clk_period}] $core_reset
      set_input_delay -clock core_clk -min 30 $core_reset
    }
    if {[llength $afe_reset] > 0} {
      set_input_delay -clock afe_clk -max [expr {0.25 * $afe_period}] $afe_reset
      set_input_delay -clock afe_clk -min 0 $afe_reset
    }

    # Each FIFO side also takes the other side's reset, through its own
    # synchronizer, so that crossing is not timed.
    if {[llength $afe_clock] > 0} {
      set_false_path -from $core_reset -to [get_clocks afe_clk]
      set_false_path -from $afe_reset -to [get_clocks core_clk]
    }
  }
}
