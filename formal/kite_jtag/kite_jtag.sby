# kite-jtag whole-block proofs, both clocks free (multiclock), abc pdr, and their cover run
# (smtbmc). block: the default build (ADDR_W 30, SYS_STATUS_W 4); block_small: ADDR_W 12,
# SYS_STATUS_W 1. block_cover frees the TAP state, the instruction and the data shift
# register (cut points): a real scan is too deep for the cover run, so it shows the
# crossing's conditions reachable from any TAP behaviour. Properties, tasks and twins:
# formal/kite_jtag/proofs.txt.
[tasks]
block
block_small
block_cover

[options]
block: mode prove
block_small: mode prove
block_cover: mode cover
block_cover: depth 48
multiclock on
timeout 1200

[engines]
block: abc pdr
block_small: abc pdr
block_cover: smtbmc yices

[script]
block: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kite_jtag_props.sv --top kite_jtag_props
block_small: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kite_jtag_props.sv --top kite_jtag_props -G ADDR_W=12 -G SYS_STATUS_W=1
block_cover: read_slang -I rtl/kite_jtag -f rtl/kite_jtag/kite_jtag.f formal/kite_jtag/kite_jtag_props.sv --top kite_jtag_props -G ADDR_W=12 -G SYS_STATUS_W=1
prep -auto-top
block_cover: cutpoint w:u_dut.u_tap.state_reg w:u_dut.u_ir.instruction_reg w:u_dut.u_dr.shift_reg

[files]
rtl rtl
formal formal
