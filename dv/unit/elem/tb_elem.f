rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_residue.sv
rtl/vdf_elem_pkg.sv
rtl/vdf_elem_types_pkg.sv
rtl/vdf_bcd_add.sv
rtl/vdf_elem_k_rom.sv
rtl/vdf_elem_first_rom.sv
rtl/vdf_elem_row_rom.sv
rtl/vdf_elem_log_rom.sv
rtl/vdf_elem_series_rom.sv
rtl/vdf_elem_log_first_rom.sv
rtl/vdf_elem_c1_rom.sv
rtl/vdf_elem_prod.sv
rtl/vdf_elem_iter.sv
rtl/vdf_elem_log.sv
rtl/vdf_elem_arg.sv
rtl/vdf_elem_final.sv
rtl/vdf_elem_reduce.sv
rtl/vdf_elem.sv
dv/unit/elem/tb_elem.sv
