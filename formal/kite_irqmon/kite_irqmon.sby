# kite-irqmon proofs: ki_line (line_prove, abc pdr) and ki_stats (stats_prove, abc pdr; the
# histogram sum in hist_prove, k-induction with smtbmc) at CNT_W 4 and IRQ_W 2, as the
# specification's "Sign-off: formal properties" sets; cover runs (line_cover, stats_cover,
# smtbmc, bounded). Properties, tasks and twins: formal/kite_irqmon/proofs.txt.
[tasks]
line_prove
line_cover
stats_prove
hist_prove
stats_cover

[options]
line_prove: mode prove
line_cover: mode cover
line_cover: depth 24
stats_prove: mode prove
hist_prove: mode prove
hist_prove: depth 12
stats_cover: mode cover
stats_cover: depth 12
timeout 1500

[engines]
line_prove: abc pdr
line_cover: smtbmc yices
stats_prove: abc pdr
hist_prove: smtbmc yices
stats_cover: smtbmc yices

[script]
line_prove: read_slang -I rtl/kite_irqmon rtl/kite_irqmon/ki_line.v formal/kite_irqmon/ki_line_props.sv --top ki_line_props -G CNT_W=4
line_cover: read_slang -I rtl/kite_irqmon rtl/kite_irqmon/ki_line.v formal/kite_irqmon/ki_line_props.sv --top ki_line_props -G CNT_W=4
stats_prove: read_slang -I rtl/kite_irqmon rtl/kite_irqmon/ki_stats.v formal/kite_irqmon/ki_stats_props.sv --top ki_stats_props -G CNT_W=4 -G IRQ_W=2 -G HIST=0
hist_prove: read_slang -I rtl/kite_irqmon rtl/kite_irqmon/ki_stats.v formal/kite_irqmon/ki_stats_props.sv --top ki_stats_props -G CNT_W=4 -G IRQ_W=2 -G HIST=1
stats_cover: read_slang -I rtl/kite_irqmon rtl/kite_irqmon/ki_stats.v formal/kite_irqmon/ki_stats_props.sv --top ki_stats_props -G CNT_W=4 -G IRQ_W=2 -G HIST=1
prep -auto-top

[files]
rtl rtl
formal formal
