# Post-floorplan check of the redundant compare: both unit hierarchies must be in the
# netlist with cells and flops of their own. Prints one FIGURE line per unit; a unit that
# is missing, empty or without a flop stops the flow.
set kl_block [ord::get_db_block]
set kl_failures {}
foreach kl_unit {u_unit_a u_unit_b} {
  set kl_found 0
  foreach kl_mod_inst [$kl_block getModInsts] {
    if {[$kl_mod_inst getName] eq $kl_unit} { set kl_found 1 }
  }
  set kl_cells 0
  set kl_flops 0
  foreach kl_inst [$kl_block getInsts] {
    if {[string match "${kl_unit}/*" [$kl_inst getName]]} {
      incr kl_cells
      if {[regexp {^sky130_fd_sc_hd__(df|edf|sdf)} [[$kl_inst getMaster] getName]]} { incr kl_flops }
    }
  }
  puts "FIGURE hierarchy $kl_unit kept $kl_found cells $kl_cells flops $kl_flops"
  if {!$kl_found || $kl_cells == 0 || $kl_flops == 0} { lappend kl_failures $kl_unit }
}
if {[llength $kl_failures] > 0} {
  error "FAIL compare unit hierarchy missing, empty or without flops: $kl_failures"
}
