rtl/kite_lockstep/sva/kl_delay_line_sva.sv
rtl/kite_lockstep/sva/kl_regs_sva.sv
rtl/kite_lockstep/sva/kite_lockstep_sva.sv
rtl/kite_lockstep/sva/kl_formal_twins_sva.sv
