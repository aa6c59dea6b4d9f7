rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_residue.sv
dv/unit/residue/tb_residue.sv
