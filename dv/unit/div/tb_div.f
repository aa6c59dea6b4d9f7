rtl/vdf_pkg.sv
rtl/vdf_residue_pkg.sv
rtl/vdf_div_pkg.sv
rtl/vdf_bcd_add.sv
rtl/vdf_div_select.sv
rtl/vdf_div_step.sv
rtl/vdf_div_final.sv
rtl/vdf_div.sv
dv/unit/div/tb_div.sv
