rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_residue.sv
rtl/vdf_mul_pkg.sv
rtl/vdf_bcd_add.sv
rtl/vdf_mul_csa.sv
rtl/vdf_mul_tree.sv
rtl/vdf_mul_subtree.sv
rtl/vdf_mul_array.sv
rtl/vdf_mul_compound.sv
rtl/vdf_mul_sum.sv
rtl/vdf_mul.sv
dv/unit/mul/tb_mul.sv
dv/unit/mul/tb_mul_exit.cpp
