`verilator_config

// Package constants and field helpers serve every unit, so one build never uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tj_pkg.sv" -match "*function variable*"

// The warning is about generated C++ names; the signal is a plain SystemVerilog name.
lint_off -rule SYMRSVDWORD -file "*rtl/tj_*_if.sv" -match "*abort*"
