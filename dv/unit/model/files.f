+incdir+dv/model
rtl/tj_pkg.sv
dv/model/tj_dv_pkg.sv
dv/model/tj_solver_pkg.sv
dv/unit/model/tb_model.sv
