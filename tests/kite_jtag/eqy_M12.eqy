# Attempts to prove mutant M12 (TRST* branch of the holder's STREAM template valid flag) equivalent to the release kite_jtag on every tck-side output wherever the release design's output is defined (from the first TRST* on); run by make mutants-kite_jtag in its work folder, gold m00/, gate m12/. Not yet finished: a run proved 90 of its 105 partitions, none failing, before it was stopped; M12 stays waived in the table.
# The design is the block less its clk side: the master and the two clk-domain
# synchronizers are removed and the master's outputs (ack, lost, response)
# become free inputs, a superset of what the master can drive; the tck side's
# outputs (TDO, its enable, the request level and payload, the core-reset
# request) are all that the clk side and the pins observe of it. Both edges of
# tck and the asynchronous TAP reset are modelled by clk2fflogic (an FF whose
# reset releases with a clock edge keeps its reset value through that edge).
# Registers are matched by name and compared edge by edge, except the template valid flag,
# the TAP controller and the reset synchronizer: these stay inside the
# partitions that read them, so each is checked as a sequential machine in
# which Test-Logic-Reset follows every release of the TAP reset. Strategy: sat
# induction, then abc pdr from any gate state against a gold state that is
# undefined until its reset (eqy's sby strategy with x-propagation).

[gold]
read_verilog -sv -I m00/rtl/kite_jtag m00/rtl/kite_jtag/kj_reset_sync.v m00/rtl/kite_jtag/kj_tck_sync2.v m00/rtl/kite_jtag/kj_sync2.v m00/rtl/kite_jtag/kj_sync2_noreset.v m00/rtl/kite_jtag/kj_tap_ctrl.v m00/rtl/kite_jtag/kj_ir.v m00/rtl/kite_jtag/kj_dr.v m00/rtl/kite_jtag/kj_tck_req.v m00/rtl/kite_jtag/kj_sysctl.v m00/rtl/kite_jtag/kj_clk_master.v m00/rtl/kite_jtag/kite_jtag.v

[gate]
read_verilog -sv -I m12/rtl/kite_jtag m12/rtl/kite_jtag/kj_reset_sync.v m12/rtl/kite_jtag/kj_tck_sync2.v m12/rtl/kite_jtag/kj_sync2.v m12/rtl/kite_jtag/kj_sync2_noreset.v m12/rtl/kite_jtag/kj_tap_ctrl.v m12/rtl/kite_jtag/kj_ir.v m12/rtl/kite_jtag/kj_dr.v m12/rtl/kite_jtag/kj_tck_req.v m12/rtl/kite_jtag/kj_sysctl.v m12/rtl/kite_jtag/kj_clk_master.v m12/rtl/kite_jtag/kite_jtag.v

[script]
hierarchy -check -top kite_jtag
proc
delete kite_jtag/u_master kite_jtag/u_sync_req kite_jtag/u_sync_core_reset
expose -input kite_jtag/w:ack kite_jtag/w:lost kite_jtag/w:resp_rdata kite_jtag/w:resp_code
expose kite_jtag/w:req_level kite_jtag/w:req_addr kite_jtag/w:req_we kite_jtag/w:req_wdata kite_jtag/w:core_reset
delete -port kite_jtag/w:m_dbg_* kite_jtag/w:busy kite_jtag/w:core_rst_req kite_jtag/w:clk kite_jtag/w:rst kite_jtag/w:m_dbg_grant kite_jtag/w:m_dbg_rvalid kite_jtag/w:m_dbg_rdata kite_jtag/w:m_dbg_rresp
flatten
opt_clean
clk2fflogic
opt_clean

[match kite_jtag]
nodefault
gold-nomatch /\$.*/
gold-nomatch u_reset_sync.*
gold-nomatch *tap_rst
gold-nomatch u_tap.*
gold-nomatch u_tck_req.template_valid_reg
gold-match *_reg
gold-match tdo
gold-match tdo_oe
gold-match req_level
gold-match req_addr
gold-match req_we
gold-match req_wdata
gold-match core_reset

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
