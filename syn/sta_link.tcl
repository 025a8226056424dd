# the whole block or one of its groups, linked from unit netlists and the glue netlist of its top
source [file join [file dirname [info script]] sta.tcl]

set units {bhm_port bhm_ord bhm_dat bhm_xbar bhm_trk bhm_snp bhm_own bhm_mem bhm_err bhm_csr}

# cells and area, with the area of each library cell looked up once
set cells 0
set area 0.0
set cell_areas {}
set leaves [sta::leaf_instance_iterator]
while {[$leaves has_next]} {
  set lib_cell [[$leaves next] liberty_cell]
  set name [$lib_cell name]
  if {![dict exists $cell_areas $name]} {
    dict set cell_areas $name [get_property $lib_cell area]
  }
  incr cells
  set area [expr {$area + [dict get $cell_areas $name]}]
}
$leaves finish

# worst path into every unit instance. an input pin of a unit is a unit boundary, so this is the
# worst path between units (or from a port of the top) that ends in that instance. a pin of a
# unit stands for its whole net here, so the paths are kept only when they end in the instance.
# the reset is left out, because it is unbuffered before placement
set bh [open $out_dir/${top}_boundary.txt w]
puts $bh "cells: $cells"
puts $bh "area: [format %.1f $area] um2"
puts $bh ""
puts $bh [format "%-32s %-10s %10s  %s" instance unit "wns (ps)" "worst path in"]
set instances {}
foreach inst [get_cells *] {
  if {[lsearch -exact $units [get_property $inst ref_name]] >= 0} {
    dict set instances [get_full_name $inst] $inst
  }
}
foreach name [lsort [dict keys $instances]] {
  set inst [dict get $instances $name]
  set unit [get_property $inst ref_name]
  set pins {}
  foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
    if {![string match "*/i_clk" [get_full_name $pin]] &&
        ![string match "*/i_rst_n" [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  set path {}
  foreach candidate [find_timing_paths -path_delay max -through $pins -group_path_count 200 \
                       -endpoint_path_count 1] {
    if {[string first "$name/" [get_full_name [get_property $candidate endpoint]]] == 0} {
      set path $candidate
      break
    }
  }
  if {$path eq ""} {
    puts $bh [format "%-32s %-10s %10s" $name $unit "none of the 200 worst paths on its nets"]
    continue
  }
  puts $bh [format "%-32s %-10s %10.1f  %s -> %s" $name $unit \
              [get_property $path slack] [get_full_name [get_property $path startpoint]] \
              [get_full_name [get_property $path endpoint]]]
}
close $bh
