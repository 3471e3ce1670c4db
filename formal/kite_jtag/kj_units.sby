# kite-jtag unit proofs (abc pdr, unbounded) and their cover runs (smtbmc). Each property,
# its task and its concurrent twin (rtl/kite_jtag/sva/kj_formal_twins_sva.sv) are listed in
# formal/kite_jtag/proofs.txt.
#   tap:    kj_tap_ctrl alone, one tck edge a step; any start state, tap_rst and tms free.
#   tck:    kj_tap_ctrl, kj_ir, kj_dr and kj_sysctl, both tck edges (multiclock).
#   master: kj_clk_master alone, one clk edge a step, every input free after the first rst.
[tasks]
tap
tap_cover
tck
tck_cover
master
master_cover

[options]
tap: mode prove
tck: mode prove
master: mode prove
tap_cover: mode cover
tck_cover: mode cover
master_cover: mode cover
tap_cover: depth 12
tck_cover: depth 64
master_cover: depth 40
tck: multiclock on
tck_cover: multiclock on
timeout 600

[engines]
tap: abc pdr
tck: abc pdr
master: abc pdr
tap_cover: smtbmc yices
tck_cover: smtbmc yices
master_cover: smtbmc yices

[script]
tap: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_tap_props.sv --top kj_tap_props
tap_cover: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_tap_props.sv --top kj_tap_props
tck: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_tck_props.sv --top kj_tck_props
tck_cover: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_tck_props.sv --top kj_tck_props
master: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_master_props.sv --top kj_master_props
master_cover: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kj_master_props.sv --top kj_master_props
prep -auto-top

[files]
rtl rtl
formal formal
