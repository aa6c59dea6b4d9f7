rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_residue.sv
rtl/vdf_round_pkg.sv
rtl/vdf_dpd_encode.sv
rtl/vdf_bcd_to_bin.sv
rtl/vdf_round_int.sv
rtl/vdf_round_bin.sv
rtl/vdf_round.sv
dv/unit/round/tb_round.sv
