# kite-lockstep whole-block proofs, abc pdr, at DELAY 0 and 2 (prove_d0, prove_d2); the same
# with unit B's result nets cut (free_b_d0, free_b_d2: a faulty unit, comparator-fault rule
# only); cover runs (cover_d0, cover_d2, smtbmc). Properties, tasks and twins:
# formal/kite_lockstep/proofs.txt.
[tasks]
prove_d0
prove_d2
free_b_d0
free_b_d2
cover_d0
cover_d2

[options]
prove_d0: mode prove
prove_d2: mode prove
free_b_d0: mode prove
free_b_d2: mode prove
cover_d0: mode cover
cover_d2: mode cover
cover_d0: depth 16
cover_d2: depth 16
timeout 1500

[engines]
prove_d0: abc pdr
prove_d2: abc pdr
free_b_d0: abc pdr
free_b_d2: abc pdr
cover_d0: smtbmc yices
cover_d2: smtbmc yices

[script]
prove_d0: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=0
prove_d2: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=2
free_b_d0: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=0 -G FREE_B=1
free_b_d2: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=2 -G FREE_B=1
cover_d0: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=0
cover_d2: read_slang -I rtl/kite_lockstep -f rtl/kite_lockstep/kite_lockstep.f formal/kite_lockstep/kite_lockstep_props.sv --top kite_lockstep_props -G DELAY=2
prep -auto-top
free_b_d0: cutpoint w:u_dut.result_b_fields_n w:u_dut.result_b_any_n w:u_dut.result_b_real_n
free_b_d2: cutpoint w:u_dut.result_b_fields_n w:u_dut.result_b_any_n w:u_dut.result_b_real_n

[files]
rtl rtl
formal formal
