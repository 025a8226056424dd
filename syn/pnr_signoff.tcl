# routing state and slack of every corner after the final report, read by pnr_check.py. a slack
# of 1e30 means no constrained path, which the check fails
proc path_slack {paths} {
  if {[llength $paths] == 0} {
    return 1e30
  }
  return [get_property [lindex $paths 0] slack]
}

set signoff [open $::env(REPORTS_DIR)/bhm_signoff.txt w]
puts $signoff "routed [design_is_routed]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $signoff "$check $corner ws [worst_slack -$delay -corner $corner]"
    puts $signoff "$check $corner tns [total_negative_slack -$delay -corner $corner]"
    set from_inputs [find_timing_paths -from [all_inputs -no_clocks] -path_delay $delay \
                       -corner $corner]
    puts $signoff "$check $corner input_ws [path_slack $from_inputs]"
    set to_outputs [find_timing_paths -to [all_outputs] -path_delay $delay -corner $corner]
    puts $signoff "$check $corner output_ws [path_slack $to_outputs]"
  }
}
close $signoff
