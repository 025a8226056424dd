set files [list]
set fh [open rtl/bhm.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend files $line }
}
close $fh

yosys read_slang --top bhm_top -G RD_TRK=16 -G WR_TRK=8 {*}$files
yosys hierarchy -check -top bhm_top
yosys proc
yosys flatten
yosys opt_clean

# no latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven nets, multiple drivers and combinational loops fail the run
yosys check -assert -noinit
