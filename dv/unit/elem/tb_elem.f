rtl/vdf_pkg.sv
rtl/vdf_elem_pkg.sv
rtl/vdf_bcd_add.sv
rtl/vdf_elem_iter.sv
rtl/vdf_elem_log.sv
rtl/vdf_elem_arg.sv
rtl/vdf_elem_final.sv
rtl/vdf_elem.sv
dv/unit/elem/tb_elem.sv
