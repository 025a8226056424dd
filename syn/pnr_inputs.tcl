# hold and setup slack of every input port at every corner, on a design opened with its timing
# (the flow's open_<stage> target with GUI_TIMING=1). a slack of 1e30 means no constrained path
set inputs {}
foreach port [all_inputs -no_clocks] {
  lappend inputs [get_full_name $port]
}

set report [open $::env(REPORTS_DIR)/bhm_inputs.txt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach name [lsort -dictionary $inputs] {
      set paths [find_timing_paths -from [get_ports $name] -path_delay $delay -corner $corner]
      if {[llength $paths] == 0} {
        set slack 1e30
      } else {
        set slack [get_property [lindex $paths 0] slack]
      }
      puts $report "$check $corner $name $slack"
    }
  }
}
close $report
