rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_bin_pkg.sv
rtl/vdf_unpack_pkg.sv
rtl/vdf_dpd_decode.sv
rtl/vdf_bid_to_bcd.sv
rtl/vdf_unpack_lane.sv
rtl/vdf_unpack_convert.sv
rtl/vdf_unpack.sv
dv/unit/unpack/tb_unpack.sv
