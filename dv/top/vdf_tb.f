dv/top/vdf_model_pkg.sv
dv/top/vdf_tb_if.sv
dv/top/vdf_fault_pkg.sv
dv/top/vdf_tb_pkg.sv
dv/top/vdf_invariants.sv
dv/top/vdf_elem_bound.sv
dv/top/vdf_fault_engine.sv
dv/top/vdf_tb_top.sv
