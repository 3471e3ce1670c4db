rtl/kite_lockstep/kl_delay_line.v
rtl/kite_lockstep/kl_compare.v
rtl/kite_lockstep/kl_regs.v
rtl/kite_lockstep/kite_lockstep.v
