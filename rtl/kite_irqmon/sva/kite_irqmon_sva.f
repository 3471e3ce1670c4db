rtl/kite_irqmon/sva/ki_line_sva.sv
rtl/kite_irqmon/sva/ki_stats_sva.sv
rtl/kite_irqmon/sva/ki_regs_sva.sv
rtl/kite_irqmon/sva/kite_irqmon_sva.sv
rtl/kite_irqmon/sva/ki_formal_twins_sva.sv
