# 384 MHz core clock. ASAP7 libraries are in picoseconds.
set clk_period 2604
set clock_port clk

create_clock -name core_clock -period $clk_period [get_ports $clock_port]

# Neighbouring units register their ports, so an input may arrive after
# 30 % of the cycle and an output must leave 30 % before the next edge.
# Hold is checked against a launch flop with no logic after it.
set io_ports_in [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock core_clock $io_ports_in
set_input_delay -min 20 -clock core_clock $io_ports_in
set_output_delay -max [expr {0.30 * $clk_period}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
