# kite_jtag timing: clk at 50 MHz with the guard's port budget, tck at its
# limit of clk/4 (12.5 MHz), as the specification's "Timing and implementation".
create_clock -name clk -period 20.0 [get_ports clk]
create_clock -name tck -period 80.0 [get_ports tck]

# clk-side ports: inputs 6 ns after the edge, outputs 6 ns before it.
# sys_status is timed as a clk-domain input, as the subsystem drives it: its
# path to the first tck synchronizer flop then falls under the clk-to-tck
# bound below.
set clk_inputs [get_ports {rst m_dbg_grant m_dbg_rvalid m_dbg_rdata* m_dbg_rresp* sys_status*}]
set clk_outputs [get_ports {m_dbg_req m_dbg_addr* m_dbg_we* m_dbg_wdata* busy core_rst_req}]
set_input_delay -max 6.0 -clock clk $clk_inputs
set_output_delay -max 6.0 -clock clk $clk_outputs
# Hold: the drivers and receivers of the clk-side ports are flops of clk. An
# input may change right at the edge (minimum 0 ns, the driver's clock-to-q not
# counted), and an output must stay until the receiving flop's hold time after
# it: a sky130hd dfxtp's hold is at most 0.05 ns at a short route's slews at
# either corner, taken as 0.1 ns.
set_input_delay -min 0.0 -clock clk $clk_inputs
set_output_delay -min -0.1 -clock clk $clk_outputs
# tck-side ports: the probe drives tms and tdi on the falling edge and samples
# tdo on the rising edge; half of each half period is the cable's and probe's.
# For hold, tms and tdi may change right at the falling edge, and tdo must stay
# until the probe's hold time (taken as the clk side's 0.1 ns) after the rising one.
set_input_delay -max 20.0 -clock tck -clock_fall [get_ports {tms tdi}]
set_input_delay -min 0.0 -clock tck -clock_fall [get_ports {tms tdi}]
set_output_delay -max 20.0 -clock tck [get_ports {tdo tdo_oe}]
set_output_delay -min -0.1 -clock tck [get_ports {tdo tdo_oe}]
# TRST* asserts asynchronously; its release is retimed by the reset synchronizer.
set_input_delay 0.0 -clock tck [get_ports trst_n]
set_false_path -from [get_ports trst_n]

# Environment, as the guard's: a small buffer drives each input, a few gates
# and a short route load each output.
set non_clock_inputs [get_ports {rst m_dbg_grant m_dbg_rvalid m_dbg_rdata* m_dbg_rresp* sys_status* tms tdi trst_n}]
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X $non_clock_inputs
set_load 0.02 [all_outputs]
# Setup uncertainty covers jitter and post-tree skew, hold uncertainty skew only.
set_clock_uncertainty -setup 0.25 [get_clocks {clk tck}]
set_clock_uncertainty -hold 0.10 [get_clocks {clk tck}]
# Ideal clocks before clock-tree synthesis get the slew a built tree delivers.
set_clock_transition 0.15 [get_clocks {clk tck}]

# tck and clk are asynchronous, so no edge relation exists between them. The
# crossing paths are bounded instead of cut: half a clk period keeps the
# payload and the response settled well before the far side samples them (two
# clk or 1.5 tck periods after the handshake level can first be caught), and
# keeps the two synchronizer inputs that set the handshake's latency within the
# one clk cycle the specification's throughput derivation allows for them.
# The core-reset request (tck flop to its clk synchronizer) and sys_status
# (to its tck synchronizers) cross under the same two bounds.
# Hold has no meaning across.
set_max_delay 10.0 -from [get_clocks tck] -to [get_clocks clk]
set_max_delay 10.0 -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
