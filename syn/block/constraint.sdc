set clk_period 2500
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
if {[llength [get_ports -quiet tck]]} {
  create_clock -name tck -period $tck_period [get_ports tck]
  # The two clocks meet only through the handshake wrappers, whose data is held stable.
  set_clock_groups -asynchronous -group clk -group tck
}

# Every port but the clocks and resets gets a maximum and a minimum delay. Link
# ports have their register at the port, so they take the same budget as
# other inputs and outputs.
set resets [get_ports -quiet {rst_n trst_n}]
set clk_inputs {}
set tck_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name in {rst_n trst_n}} { continue }
  if {$name in {tms tdi}} { lappend tck_inputs $port } else { lappend clk_inputs $port }
}
set clk_outputs {}
set tck_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] in {tdo tdo_en}} { lappend tck_outputs $port } else { lappend clk_outputs $port }
}

set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $clk_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $clk_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk $clk_outputs
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk $clk_outputs
if {[llength $tck_inputs]} {
  set_input_delay -max [expr {$tck_period * 0.2}] -clock tck $tck_inputs
  set_input_delay -min [expr {$tck_period * 0.05}] -clock tck $tck_inputs
  # tdo leaves on the falling edge of tck
  set_output_delay -max [expr {$tck_period * 0.2}] -clock tck -clock_fall $tck_outputs
  set_output_delay -min [expr {$tck_period * 0.05}] -clock tck -clock_fall $tck_outputs
}

# Resets are buffered only at placement, so they are left out of timing before then.
if {[llength $resets]} {
  set_false_path -from $resets
}
