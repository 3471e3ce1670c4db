rtl/kite_scrub/sva/ks_mem_port_sva.sv
rtl/kite_scrub/sva/ks_apb_sva.sv
rtl/kite_scrub/sva/ks_engine_sva.sv
rtl/kite_scrub/sva/ks_formal_twins_sva.sv
