set clk_period 2500
set tck_period 20000

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
set has_tck [llength [get_ports -quiet tck]]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
}

# PORTS
# Every port but the clocks has a maximum and a minimum delay, the resets
# included. Link ports have their register at the port, so they take the same
# budget as other inputs and outputs.
set clk_inputs {}
set tck_inputs {}
set tck_resets {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name in {tms tdi}} {
    lappend tck_inputs $port
  } elseif {$name eq "trst_n"} {
    lappend tck_resets $port
  } else {
    lappend clk_inputs $port
  }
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
# IEEE 1149.1 timing: the tester drives tms and tdi from the falling edge of tck
# for the TAP's rising edge, and samples tdo on the rising edge after the TAP
# launches it on the falling edge. Each gets half a tck period less its delay.
if {[llength $tck_inputs]} {
  set_input_delay -max [expr {$tck_period * 0.2}] -clock tck -clock_fall $tck_inputs
  set_input_delay -min [expr {$tck_period * 0.05}] -clock tck -clock_fall $tck_inputs
}
if {[llength $tck_resets]} {
  set_input_delay -max [expr {$tck_period * 0.2}] -clock tck $tck_resets
  set_input_delay -min [expr {$tck_period * 0.05}] -clock tck $tck_resets
}
if {[llength $tck_outputs]} {
  set_output_delay -max [expr {$tck_period * 0.2}] -clock tck $tck_outputs
  set_output_delay -min [expr {$tck_period * 0.05}] -clock tck $tck_outputs
}

# CLOCK CROSSINGS
# clk and tck are asynchronous and meet only in tj_handshake and tj_sync2, where
# the data is held stable until the request has passed two synchronizer flops.
# The crossing paths are bounded to one clk period, without the clock tree
# latency because the launch and capture edges are unrelated, and have no hold
# check for the same reason.
if {$has_tck} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] $clk_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
}

# RESETS BEFORE PLACEMENT
# The reset nets are buffered only at placement, so the timing run after
# synthesis (TJ_STAGE=synth) leaves the reset ports out. Layout times them.
if {[info exists ::env(TJ_STAGE)] && $::env(TJ_STAGE) eq "synth"} {
  set resets [get_ports -quiet {rst_n trst_n}]
  if {[llength $resets]} {
    set_false_path -from $resets
  }
}
