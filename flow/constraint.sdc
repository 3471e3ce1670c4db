# kite_guard timing: one 50 MHz clock; port budget of the specification's
# "Timing and implementation": inputs 6 ns after the edge, outputs 6 ns before it.
set clk_period 20.0
set io_delay 6.0
create_clock -name clk -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $non_clock_inputs
set_output_delay $io_delay -clock clk [all_outputs]
# boot_done is asynchronous and enters only through the two-flop synchronizer,
# so no timing relation to clk exists on that path.
set_false_path -from [get_ports boot_done]
