# kite-scrub proofs, abc pdr, unbounded: the whole block at RAM_BYTES_LOG2 4 (block_small,
# zero_wait_small) and at the default 13 without the two whole-address properties (block,
# zero_wait); the starvation-count properties in tasks of their own at both sizes
# (steal_small, steal_zero_wait_small; steal, steal_zero_wait), with the shadow invariants
# that make them inductive; the SECDED units against the specification function (secded);
# the cover run (cover, smtbmc, bounded). Properties, tasks and twins:
# formal/kite_scrub/proofs.txt.
[tasks]
block_small
zero_wait_small
block
zero_wait
steal_small
steal_zero_wait_small
steal
steal_zero_wait
secded
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40
timeout 1500

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
block_small: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G RAM_BYTES_LOG2=4
zero_wait_small: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G RAM_BYTES_LOG2=4 -G ZERO_WAIT=1
block: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G GROUP=2
zero_wait: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G ZERO_WAIT=1 -G GROUP=2
steal_small: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G RAM_BYTES_LOG2=4 -G GROUP=1
steal_zero_wait_small: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G RAM_BYTES_LOG2=4 -G ZERO_WAIT=1 -G GROUP=1
steal: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G GROUP=1
steal_zero_wait: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G ZERO_WAIT=1 -G GROUP=1
secded: read_slang -I rtl/kite_scrub rtl/kite_scrub/ks_secded_enc.v rtl/kite_scrub/ks_secded_dec.v formal/kite_scrub/ks_secded_props.sv --top ks_secded_props
cover: read_slang -I rtl/kite_scrub -f rtl/kite_scrub/kite_scrub.f formal/kite_scrub/kite_scrub_props.sv --top kite_scrub_props -G RAM_BYTES_LOG2=4
prep -auto-top

[files]
rtl
formal
