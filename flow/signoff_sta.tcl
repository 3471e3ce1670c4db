# Layout sign-off on the final database: unrouted nets, setup and hold worst slack
# per corner, the combinational feed-through budget, clock periods and port delays.
# Inputs from the environment: KG_ODB, KG_SDC, KG_SPEF, KG_SLOW_LIB, KG_FAST_LIB;
# KG_GUARD_FIGURES=1 for kite_guard: its 20 ns clk, its core path (which must exist)
# and its size targets. A companion block's periods are those of its constraints.
# Each result is a FIGURE line (or FAIL); SIGNOFF DONE marks a complete run.
set clock_period_ns 20.0
set guard [expr {[info exists ::env(KG_GUARD_FIGURES)] && $::env(KG_GUARD_FIGURES) eq "1"}]
set path_name [expr {$guard ? "core path" : "feed-through path"}]
set failures 0
proc figure {name value target ok} {
  global failures
  puts "FIGURE $name $value (target $target)"
  if {!$ok} { puts "FAIL $name"; incr failures }
}

read_db $::env(KG_ODB)
define_corners slow fast
read_liberty -corner slow $::env(KG_SLOW_LIB)
read_liberty -corner fast $::env(KG_FAST_LIB)
read_sdc $::env(KG_SDC)
read_spef $::env(KG_SPEF)
set_propagated_clock [all_clocks]

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
figure "unrouted nets" $unrouted 0 [expr {$unrouted == 0}]

# The clock stays the specification's, never relaxed.
if {$guard} {
  set period [get_property [get_clocks clk] period]
  figure "clock period ns" $period $clock_period_ns [expr {abs($period - $clock_period_ns) < 1e-6}]
} else {
  foreach clock [all_clocks] {
    puts "FIGURE clock [get_name $clock] period ns [get_property $clock period]"
  }
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_ports [get_full_name $source] }
}

# Every port but a clock carries a maximum and a minimum delay, for setup and for
# hold; a delay line with neither -max nor -min sets both. The guard's boot_done
# also has its false path.
set sdc_lines [split [read [open $::env(KG_SDC)]] "\n"]
set missing_max {}
set missing_min {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[lsearch -exact $clock_ports $name] >= 0 || [$bterm getSigType] in {POWER GROUND}} { continue }
  set kind [expr {[$bterm getIoType] eq "INPUT" ? "input" : "output"}]
  set port_pattern "\\\[get_ports \\{[string map {[ \\[ ] \\]} $name]\\}\\\]"
  set has_max 0
  set has_min 0
  foreach line $sdc_lines {
    if {![string match "set_${kind}_delay *" $line] || ![regexp $port_pattern $line]} { continue }
    if {![regexp { -min( |$)} $line]} { set has_max 1 }
    if {![regexp { -max( |$)} $line]} { set has_min 1 }
  }
  if {!$has_max} { lappend missing_max $name }
  if {!$has_min} { lappend missing_min $name }
}
figure "ports without a maximum delay" [llength $missing_max] 0 [expr {[llength $missing_max] == 0}]
if {[llength $missing_max]} { puts "PORTS without a maximum delay: $missing_max" }
figure "ports without a minimum delay" [llength $missing_min] 0 [expr {[llength $missing_min] == 0}]
if {[llength $missing_min]} { puts "PORTS without a minimum delay: $missing_min" }

# From the data inputs only: a clock input starts no port path.
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports [get_full_name $port]] < 0} { lappend data_inputs $port }
}

foreach corner {slow fast} {
  foreach check {max min} name {setup hold} {
    set slack [sta::worst_slack -corner $corner -$check]
    figure "$name worst slack $corner ns" [format %.3f $slack] ">= 0" [expr {$slack >= 0}]
    if {$slack < 0} {
      puts "PATH failing $name path at $corner:"
      report_checks -path_delay $check -corner $corner -format full
    }
  }
  # The worst hold slack above covers every path; the port paths' own worst, from
  # the inputs' and to the outputs' minimum delays, show that they were timed.
  foreach side {from to} ports [list $data_inputs [all_outputs]] label {"from inputs" "to outputs"} {
    set hold_paths [find_timing_paths -$side $ports -path_delay min -corner $corner]
    if {[llength $hold_paths] == 0} {
      figure "hold paths $label found $corner" 0 1 0
      continue
    }
    set slack [[lindex $hold_paths 0] slack]
    if {$slack eq "INF" || $slack > 1e30} {
      figure "hold worst slack $label $corner" unconstrained ">= 0, constrained" 0
      continue
    }
    set slack_ns [expr {$slack * 1e9}]
    figure "hold worst slack $label $corner ns" [format %.3f $slack_ns] ">= 0" [expr {$slack_ns >= 0}]
    puts "PATH hold $label $corner ends at [get_full_name [[lindex $hold_paths 0] pin]]"
  }
  # Feed-through (the guard's core path): input delay plus output delay leave the
  # specification's 8 ns.
  set core_paths [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max -corner $corner]
  if {[llength $core_paths] == 0} {
    if {$guard} {
      figure "core path found $corner" 0 1 0
    } else {
      puts "FIGURE $path_name $corner none"
    }
  } else {
    set worst [lindex $core_paths 0]
    set delay [expr {[$worst data_arrival_time] * 1e9 - 6.0}]
    figure "$path_name delay $corner ns" [format %.3f $delay] "<= 8" [expr {[$worst slack] >= 0}]
    puts "PATH $path_name $corner ends at [get_full_name [$worst pin]]"
    report_checks -from $data_inputs -to [all_outputs] -path_delay max -corner $corner -format full
  }
}
# Size of the routed block: logic cells without fill, tap and decap cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set flops 0
set logic_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} { continue }
  if {[regexp {__(fill|tapvpwrvgnd|decap)_} [$master getName]]} { continue }
  incr logic_cells
  if {[regexp {__(e|s|se)?df[a-z]*_} [$master getName]]} { incr flops }
  set logic_area [expr {$logic_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
if {$guard} {
  puts "FIGURE routed logic cells $logic_cells (specification: well under 15000)"
  puts "FIGURE routed flops $flops (specification: about 3300)"
} else {
  puts "FIGURE routed logic cells $logic_cells"
  puts "FIGURE routed flops $flops"
}
puts "FIGURE routed logic cell area um2 [format %.0f $logic_area]"
puts "FIGURE die area um2 [format %.0f $die_area]"
report_checks -path_delay max -corner slow -format full
report_checks -path_delay min -corner fast -format full
report_design_area
puts "SIGNOFF DONE failures $failures"
