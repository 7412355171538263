current_design $::env(DESIGN_NAME)

# core clock 425 MHz, time unit ps
# The flow reads the synthesis target period from a variable named clk_period,
# so the name must stay.
set clk_period 2352
create_clock -name core_clk -period $clk_period [get_ports clk_i]

# AFE frame clock
# It clocks only the write side of the ingress FIFO and is asynchronous to the
# core clock. Every crossing goes through rkb_async_fifo or rkb_sync. The
# period is the shortest frame spacing allowed with drift, 9 core cycles,
# rather than the nominal 10.
set afe_period [expr {9 * $clk_period}]
if {[llength [get_ports -quiet afe_clk_i]] > 0} {
  create_clock -name afe_clk -period $afe_period [get_ports afe_clk_i]
  set_clock_groups -asynchronous -group core_clk -group afe_clk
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

# Reset ports are asserted asynchronously and released through rkb_reset_sync,
# so no path from them is timed.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
