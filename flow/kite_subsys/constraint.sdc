# kite_subsys timing: clk at 50 MHz with the guard's port budget and environment, tck at
# the loader's limit of clk/4 (12.5 MHz), as the specification's "Timing and
# implementation".
create_clock -name clk -period 20.0 [get_ports clk]
create_clock -name tck -period 80.0 [get_ports tck]

# clk-side ports: inputs 6 ns after the edge, outputs 6 ns before it, so a feed-through
# path has 8 ns.
set tck_side_inputs [get_ports {tms tdi trst_n}]
set clk_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact {clk tck tms tdi trst_n} $name] < 0} { lappend clk_inputs $port }
}
set clk_outputs {}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[lsearch -exact {tdo tdo_oe} $name] < 0} { lappend clk_outputs $port }
}
set_input_delay -max 6.0 -clock clk $clk_inputs
set_output_delay -max 6.0 -clock clk $clk_outputs
# Hold: the drivers and receivers of the clk-side ports are flops of clk. An input may
# change right at the edge (minimum 0 ns, the driver's clock-to-q not counted), and an
# output must stay until the receiving flop's hold time after it: a sky130hd dfxtp's hold
# is at most 0.05 ns at a short route's slews at either corner, taken as 0.1 ns.
set_input_delay -min 0.0 -clock clk $clk_inputs
set_output_delay -min -0.1 -clock clk $clk_outputs
# boot_done is asynchronous and enters only through the guard's two-flop synchronizer.
set_false_path -from [get_ports boot_done]

# tck-side ports: the probe drives tms and tdi on the falling edge and samples tdo on the
# rising edge; half of each half period is the cable's and probe's.
# For hold, tms and tdi may change right at the falling edge, and tdo must stay until the
# probe's hold time (taken as the clk side's 0.1 ns) after the rising one.
set_input_delay -max 20.0 -clock tck -clock_fall [get_ports {tms tdi}]
set_input_delay -min 0.0 -clock tck -clock_fall [get_ports {tms tdi}]
set_output_delay -max 20.0 -clock tck [get_ports {tdo tdo_oe}]
set_output_delay -min -0.1 -clock tck [get_ports {tdo tdo_oe}]
# TRST* asserts asynchronously; its release is retimed by the loader's reset synchronizer.
set_input_delay 0.0 -clock tck [get_ports trst_n]
set_false_path -from [get_ports trst_n]

# Environment, as the guard's: the core, the RAM banks and the system are standard-cell
# logic of the same library, so a small buffer drives each input, and 0.02 pF stands for
# a few fan-out gates and a short route on each output.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [concat $clk_inputs $tck_side_inputs]
set_load 0.02 [all_outputs]
# Setup uncertainty covers jitter and post-tree skew, hold uncertainty skew only.
set_clock_uncertainty -setup 0.25 [get_clocks {clk tck}]
set_clock_uncertainty -hold 0.10 [get_clocks {clk tck}]
# Ideal clocks before clock-tree synthesis get the slew a built tree delivers.
set_clock_transition 0.15 [get_clocks {clk tck}]

# tck and clk are asynchronous, so no edge relation exists between them. The crossing
# paths are bounded instead of cut, at half a clk period, as in the loader's own
# constraints (*kite-jtag JTAG loader: specification*, "Timing and implementation").
set_max_delay 10.0 -from [get_clocks tck] -to [get_clocks clk]
set_max_delay 10.0 -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
