rtl/kite_lockstep/kl_delay_line.v
rtl/kite_lockstep/kl_compare.v
rtl/kite_lockstep/kl_compare_inv.v
rtl/kite_lockstep/kl_unit_a.v
rtl/kite_lockstep/kl_unit_b.v
rtl/kite_lockstep/kl_regs.v
rtl/kite_lockstep/kite_lockstep.v
