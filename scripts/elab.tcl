# Elaboration check: reads the whole design with read_slang and fails on any
# latch, combinational loop, undriven or multiply driven net.

set files {}
set fh [open rtl/kite_guard.f r]
foreach line [split [read $fh] "\n"] {
    if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $fh
yosys read_slang -I rtl --top kite_guard {*}$files
yosys hierarchy -check -top kite_guard
yosys proc
yosys flatten
yosys opt_clean
# A latch is never intended in this design.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# check -assert turns loops, undriven and multiply driven nets into errors.
yosys check -assert
yosys stat
