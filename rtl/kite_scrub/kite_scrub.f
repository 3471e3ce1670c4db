rtl/kite_scrub/ks_secded_enc.v
rtl/kite_scrub/ks_secded_dec.v
rtl/kite_scrub/ks_datapath.v
rtl/kite_scrub/ks_engine.v
rtl/kite_scrub/ks_regs.v
rtl/kite_scrub/kite_scrub.v
