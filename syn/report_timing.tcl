# Worst paths of the synthesized netlist, run through the flow's "run" target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(TF_REPORT_DIR)

# Black-box port budgets of a bottom-up run. The buffer that hier_synth.py
# puts on every data bit of a black-box port gets the budget that
# constraint.sdc gives a port, so each side of a path through the port has
# 70 % of the cycle, in this run and in the black box's own.
set period [get_property [get_clocks core_clock] period]
set budget_in [get_cells -hierarchical -quiet *budget_in_*]
set budget_out [get_cells -hierarchical -quiet *budget_out_*]
if { [llength $budget_in] } {
  set pins [get_pins -of_objects $budget_in -filter "direction == input"]
  set_output_delay -max [expr { 0.30 * $period }] -clock core_clock $pins
  set_output_delay -min 0 -clock core_clock $pins
}
if { [llength $budget_out] } {
  set pins [get_pins -of_objects $budget_out -filter "direction == output"]
  set_input_delay -max [expr { 0.30 * $period }] -clock core_clock $pins
  set_input_delay -min 20 -clock core_clock $pins
}
puts "black-box port bits with budgets: [llength $budget_in] in, [llength $budget_out] out"

proc report_to { file body } {
  sta::redirect_file_begin $file
  uplevel 1 $body
  sta::redirect_file_end
}

report_units
report_to $report_dir/setup_wc.rpt {
  report_checks -corner WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack -fields {slew cap fanout} -digits 1
}
report_to $report_dir/hold_bc.rpt {
  report_checks -corner BC -path_delay min -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack -digits 1
}
report_to $report_dir/area.rpt {
  report_design_area
}

# One row per path for worst_paths.py, times in picoseconds. The data pins
# (path group core_clock) and the asynchronous set and reset pins (recovery
# and removal, path group asynchronous) are listed apart, because the reset
# pins mean nothing before the reset tree is built.
proc write_paths { file corner delay } {
  set channel [open $file w]
  puts $channel "group\tstartpoint\tendpoint\tarrival\trequired\tslack"
  foreach group { core_clock asynchronous } {
    # every failing endpoint, and at least the worst 50
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
                 -endpoint_path_count 1 -sort_by_slack -path_group $group -slack_max 0]
    if { [llength $paths] < 50 } {
      set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 50 \
                   -endpoint_path_count 1 -sort_by_slack -path_group $group]
    }
    foreach path $paths {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      set arrival [get_property [lindex [get_property $path points] end] arrival]
      set slack [get_property $path slack]
      # the path points carry no required time, so it is rebuilt from the slack
      if { $delay == "max" } {
        set required [expr { $arrival + $slack }]
      } else {
        set required [expr { $arrival - $slack }]
      }
      puts $channel [format "%s\t%s\t%s\t%.1f\t%.1f\t%.1f" $group $start $end $arrival $required \
                       $slack]
    }
  }
  close $channel
}
write_paths $report_dir/setup_wc.tsv WC max
write_paths $report_dir/hold_bc.tsv BC min
