current_design tj_sched_syn

set clk_period 2500
set io_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]

# The shell registers every port, so these delays only reach its own flops.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# The reset net is buffered only at placement, so it is left out of timing before then.
set_false_path -from [get_ports rst_n]
