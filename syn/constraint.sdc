# 384 MHz core clock. ASAP7 libraries are in picoseconds.
set clk_period 2604
set clock_port clk

create_clock -name core_clock -period $clk_period [get_ports $clock_port]

# Neighbouring units register their ports, so an input may arrive after
# 30 % of the cycle and an output must leave 30 % before the next edge.
# Hold is checked against a launch flop with no logic after it.
#
# The neighbours hang on the same clock tree as this unit, so once the tree
# is built the budgets count from the clock at one of our own flops. Without
# the reference pin a port would launch at the ideal edge, hundreds of
# picoseconds ahead of our flops, and hold repair would fill the core with
# buffers. Before the tree exists the reference adds nothing.
set io_reference [list]
set unit_flops [all_registers -edge_triggered -clock_pins]
if {[llength $unit_flops] > 0} {
  set io_reference [list -reference_pin [lindex $unit_flops 0]]
}

set io_ports_in [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock core_clock {*}$io_reference $io_ports_in
set_input_delay -min 20 -clock core_clock {*}$io_reference $io_ports_in
set_output_delay -max [expr {0.30 * $clk_period}] -clock core_clock {*}$io_reference [all_outputs]
set_output_delay -min 0 -clock core_clock {*}$io_reference [all_outputs]
