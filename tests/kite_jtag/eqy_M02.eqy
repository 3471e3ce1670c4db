# Proves mutant M02 (the master's unreachable default arm) equivalent to the release kj_clk_master on every output wherever the release design's output is defined (from the first rst edge on); run by make mutants-kite_jtag in its work folder, gold m00/, gate m02/.
# The master alone is the mutated module; its outputs are all that the rest of
# the block observes of it, so equal outputs for every input sequence make the
# whole block equal. Only the outputs are matched: the state register, flush
# count and flags are compared as one sequential machine, not edge by edge, so
# the reset leaves the unreachable state code out. abc pdr from any gate state
# against a gold state that is undefined until rst (eqy's sby strategy with
# x-propagation).

[gold]
read_verilog -sv -I m00/rtl/kite_jtag m00/rtl/kite_jtag/kj_clk_master.v
prep -top kj_clk_master

[gate]
read_verilog -sv -I m02/rtl/kite_jtag m02/rtl/kite_jtag/kj_clk_master.v
prep -top kj_clk_master

[match kj_clk_master]
nodefault
gold-match m_dbg_req
gold-match m_dbg_addr
gold-match m_dbg_we
gold-match m_dbg_wdata
gold-match ack
gold-match lost
gold-match resp_rdata
gold-match resp_code
gold-match busy

[collect kj_clk_master]
group *

[strategy pdr]
use sby
engine abc pdr
