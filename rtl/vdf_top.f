rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_round_pkg.sv
rtl/vdf_bin_pkg.sv
rtl/vdf_unpack_pkg.sv
rtl/vdf_mul_pkg.sv
rtl/vdf_div_pkg.sv
rtl/vdf_elem_pkg.sv
rtl/vdf_elem_types_pkg.sv
rtl/vdf_reserve.sv
rtl/vdf_operand_select.sv
rtl/vdf_issue.sv
rtl/vdf_dpd_decode.sv
rtl/vdf_bid_to_bcd.sv
rtl/vdf_unpack_lane.sv
rtl/vdf_unpack_convert.sv
rtl/vdf_unpack.sv
rtl/vdf_residue.sv
rtl/vdf_bcd_add.sv
rtl/vdf_align.sv
rtl/vdf_add_special.sv
rtl/vdf_add_compare.sv
rtl/vdf_add.sv
rtl/vdf_hold.sv
rtl/vdf_mul_csa.sv
rtl/vdf_mul_tree.sv
rtl/vdf_mul_subtree.sv
rtl/vdf_mul_array.sv
rtl/vdf_mul_compound.sv
rtl/vdf_mul_sum.sv
rtl/vdf_mul.sv
rtl/vdf_div_select.sv
rtl/vdf_div_step.sv
rtl/vdf_div_final.sv
rtl/vdf_div.sv
rtl/vdf_elem_k_rom.sv
rtl/vdf_elem_first_rom.sv
rtl/vdf_elem_row_rom.sv
rtl/vdf_elem_log_rom.sv
rtl/vdf_elem_series_rom.sv
rtl/vdf_elem_log_first_rom.sv
rtl/vdf_elem_c1_rom.sv
rtl/vdf_elem_arg.sv
rtl/vdf_elem_prod.sv
rtl/vdf_elem_iter.sv
rtl/vdf_elem_log.sv
rtl/vdf_elem_final.sv
rtl/vdf_elem_reduce.sv
rtl/vdf_elem.sv
rtl/vdf_cvt.sv
rtl/vdf_bin_b2d_rom.sv
rtl/vdf_bin_d2b_rom.sv
rtl/vdf_bin.sv
rtl/vdf_dpd_encode.sv
rtl/vdf_bcd_to_bin.sv
rtl/vdf_round_int.sv
rtl/vdf_round_bin.sv
rtl/vdf_round.sv
rtl/vdf_regfile_slice.sv
rtl/vdf_regfile.sv
rtl/vdf_retire.sv
rtl/vdf_lsq.sv
rtl/vdf_top.sv
