# Elaboration check: reads the whole design with read_slang and fails on any
# latch, combinational loop, undriven or multiply driven net. The guard by
# default; a companion block through KG_ELAB_TOP, KG_ELAB_LIST, KG_ELAB_INCLUDES.

set top kite_guard
set list rtl/kite_guard.f
set includes {rtl}
if {[info exists ::env(KG_ELAB_TOP)]} {
    set top $::env(KG_ELAB_TOP)
    set list $::env(KG_ELAB_LIST)
    set includes $::env(KG_ELAB_INCLUDES)
}
set include_args {}
foreach dir $includes { lappend include_args -I $dir }
set files {}
set fh [open $list r]
foreach line [split [read $fh] "\n"] {
    if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $fh
yosys read_slang {*}$include_args --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
# A latch is never intended in this design.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# check -assert turns loops, undriven and multiply driven nets into errors.
yosys check -assert
yosys stat
