rtl/tj_pkg.sv
dv/model/tj_solver_pkg.sv
dv/unit/solver/tb_solver.sv
