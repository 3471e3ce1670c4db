rtl/kite_irqmon/ki_line.v
rtl/kite_irqmon/ki_stats.v
rtl/kite_irqmon/ki_regs.v
rtl/kite_irqmon/kite_irqmon.v
