`verilator_config

// Package constants and field helpers serve every unit, so one build never uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tj_pkg.sv" -match "*function variable*"

// Width-generic functions live in a parameterized class of the package, which is not a file of its own.
lint_off -rule DECLFILENAME -file "*rtl/tj_pkg.sv" -match "*CLASS name: 'vec_ops'*"

// The warning is about generated C++ names; the signal is a plain SystemVerilog name.
lint_off -rule SYMRSVDWORD -file "*rtl/tj_*_if.sv" -match "*abort*"

// The hub package serves the hub's units, and the cluster reads only its link constants.
lint_off -rule UNUSEDPARAM -file "*rtl/tj_hub_pkg.sv"

// A zero-stage link pipe is a wire, so its clock and reset are unused there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tj_link_pipe.sv" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tj_link_pipe.sv" -match "*Signal is not used: 'rst_n'*"
