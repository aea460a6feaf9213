# Worst paths of the synthesized netlist, run through the flow's "run" target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(TF_REPORT_DIR)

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

# one row per path for worst_paths.py, times in picoseconds
proc write_paths { file corner delay } {
  set channel [open $file w]
  puts $channel "startpoint\tendpoint\tarrival\trequired\tslack"
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 50 \
                  -endpoint_path_count 1 -sort_by_slack] {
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
    puts $channel [format "%s\t%s\t%.1f\t%.1f\t%.1f" $start $end $arrival $required $slack]
  }
  close $channel
}
write_paths $report_dir/setup_wc.tsv WC max
write_paths $report_dir/hold_bc.tsv BC min
