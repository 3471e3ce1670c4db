# Timing of a companion block's floorplan database at the slow and fast corners:
# worst setup slack, the longest input-to-output (combinational feed-through)
# path against the 8 ns port budget, and the synthesized size.
# Inputs from the environment: KG_ODB, KG_SDC, KG_STAT, KG_SLOW_LIB, KG_FAST_LIB, and
# optionally KG_NAMED_PATH (a path with its own limit, checked at the slow corner).
# Each result is a FIGURE line (or FAIL); STA DONE marks a complete run.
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

foreach clock [all_clocks] {
  puts "FIGURE clock [get_name $clock] period ns [get_property $clock period]"
}
set data_inputs {}
set clock_ports {}
foreach clock [all_clocks] { lappend clock_ports {*}[get_property $clock sources] }
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} { lappend data_inputs $port }
}
foreach corner {slow fast} {
  set slack [sta::worst_slack -corner $corner -max]
  figure "setup worst slack $corner ns" [format %.3f $slack] ">= 0" [expr {$slack >= 0}]
  if {$slack < 0} {
    puts "PATH failing setup path at $corner:"
    report_checks -path_delay max -corner $corner -format full
  }
  # A feed-through path starts at a data input, 6 ns after the edge.
  set through [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max -corner $corner]
  if {[llength $through] == 0} {
    puts "FIGURE feed-through path $corner none"
  } else {
    set worst [lindex $through 0]
    set delay [expr {[$worst data_arrival_time] * 1e9 - 6.0}]
    figure "feed-through path delay $corner ns" [format %.3f $delay] "<= 8" [expr {[$worst slack] >= 0}]
    puts "PATH feed-through path $corner ends at [get_full_name [$worst pin]]"
    report_checks -from $data_inputs -to [all_outputs] -path_delay max -corner $corner -format full
  }
}
report_checks -path_delay max -corner slow -format full

# A named combinational path with its own limit, when the block's make rule gives one in
# KG_NAMED_PATH as "name|input ports|output ports|limit ns" (port patterns as get_ports takes).
if {[info exists ::env(KG_NAMED_PATH)] && $::env(KG_NAMED_PATH) ne ""} {
  lassign [split $::env(KG_NAMED_PATH) "|"] path_name path_from path_to path_limit
  foreach corner {slow fast} {
    set paths [find_timing_paths -from [get_ports $path_from] -to [get_ports $path_to] \
      -path_delay max -corner $corner]
    if {[llength $paths] == 0} {
      puts "FAIL no path $path_name ($path_from to $path_to) at $corner"
      incr failures
      continue
    }
    set worst [lindex $paths 0]
    set delay [expr {[$worst data_arrival_time] * 1e9 - 6.0}]
    figure "path $path_name $corner ns" [format %.3f $delay] "<= $path_limit" \
      [expr {$corner ne "slow" || $delay <= $path_limit}]
    puts "PATH $path_name $corner ends at [get_full_name [$worst pin]]"
  }
}

set stat [read [open $::env(KG_STAT)]]
# A hierarchical synthesis lists each kept module alone, then the whole design under
# "design hierarchy" (counts including submodules): only that part is the total.
set hier_at [string first "=== design hierarchy ===" $stat]
if {$hier_at >= 0} { set stat [string range $stat $hier_at end] }
if {[regexp -line {^\s*([0-9]+)\s+[0-9.E+]*\s*cells$} $stat -> cells]} {
  puts "FIGURE synthesized cells $cells"
} else {
  puts "FAIL no cell count in synth_stat.txt"
  incr failures
}
set flops 0
foreach line [split $stat "\n"] {
  # Every flop cell of the library, either clock edge: [e|s|se]df* (dfxtp, dfrtn, dfbbn,
  # edfxtp, sdfxtp and the rest), as flow/signoff_sta.tcl counts the routed ones.
  if {[regexp {^\s*([0-9]+)\s+.*sky130_fd_sc_hd__(e|s|se)?df[a-z]*_} $line -> count]} {
    incr flops $count
  }
}
puts "FIGURE synthesized flops $flops"
puts "STA DONE failures $failures"
