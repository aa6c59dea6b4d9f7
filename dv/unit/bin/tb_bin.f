rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_residue.sv
rtl/vdf_bin_pkg.sv
rtl/vdf_bcd_add.sv
rtl/vdf_mul_compound.sv
rtl/vdf_bin_b2d_rom.sv
rtl/vdf_bin_d2b_rom.sv
rtl/vdf_bin.sv
dv/unit/bin/tb_bin.sv
