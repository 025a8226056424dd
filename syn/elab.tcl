yosys -import
set files [list]
set fh [open rtl/bhm.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend files $line }
}
close $fh

read_slang --top bhm_top {*}$files
hierarchy -check -top bhm_top
proc
flatten
opt_clean

# no latch may be inferred anywhere
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven nets, multiple drivers and combinational loops fail the run
check -assert -noinit
