# setup timing of synthesized netlists linked under one top at the slow corner, before placement
# (no wires), worst failing endpoints grouped by the unit that holds their endpoint
foreach lib $::env(BHM_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(BHM_NETLIST) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(BHM_TOP)
read_sdc $::env(BHM_SDC)

set out_dir $::env(BHM_OUT)
set top $::env(BHM_NAME)

# unit of a pin: the instance path without generate scopes, two levels deep
proc unit_of {name} {
  set units {}
  foreach part [split [string map {"\\" ""} $name] "./"] {
    if {[string match "u_*" $part]} {
      lappend units $part
    }
  }
  if {[llength $units] == 0} {
    return "(ports)"
  }
  return [join [lrange $units 0 1] "/"]
}

proc pin_or_port {name} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    return $port
  }
  return [get_pins $name]
}

set paths [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
             -slack_max 0]
set failing [llength $paths]
set worst {}
set count {}
set fh [open $out_dir/${top}_failing.txt w]
foreach path $paths {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $fh [format "%9.1f  %s  ->  %s" $slack $start $end]
  set unit [unit_of $end]
  dict incr count $unit
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $start $end]
  }
}
close $fh

# worst path of each unit in full, for the designers
set rh [open $out_dir/${top}_paths.txt w]
close $rh
dict for {unit info} $worst {
  lassign $info slack start end
  set rh [open $out_dir/${top}_paths.txt a]
  puts $rh "\n### $unit"
  close $rh
  report_checks -path_delay max -from [pin_or_port $start] -to [pin_or_port $end] \
    -fields {fanout} -digits 1 >> $out_dir/${top}_paths.txt
}

set sh [open $out_dir/${top}_timing.txt w]
puts $sh "clock period: [get_property [get_clocks clk] period] ps"
puts $sh "worst setup slack: [format %.1f [worst_slack -max]] ps"
puts $sh "total negative slack: [format %.1f [total_negative_slack -max]] ps"
puts $sh "failing endpoints: $failing"
puts $sh ""
puts $sh [format "%-24s %10s %9s  %s" unit "wns (ps)" endpoints "worst path"]
foreach unit [lsort [dict keys $worst]] {
  lassign [dict get $worst $unit] slack start end
  puts $sh [format "%-24s %10.1f %9d  %s -> %s" $unit $slack [dict get $count $unit] $start $end]
}
close $sh
