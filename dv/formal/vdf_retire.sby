[tasks]
order
bound retire
cover retire

[options]
order: mode prove
order: depth 10
bound: mode prove
bound: depth 4
cover: mode cover
cover: depth 24

[engines]
order: smtbmc yices
bound: smtbmc yices
cover: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D FORMAL vdf_pkg.sv vdf_regfile_slice.sv vdf_regfile.sv vdf_retire.sv vdf_retire_formal.sv --top vdf_retire_formal
retire: read_slang -D SYNTHESIS -D FORMAL -D RETIRE_BOUND_CHECK vdf_pkg.sv vdf_regfile_slice.sv vdf_regfile.sv vdf_retire.sv vdf_retire_formal.sv --top vdf_retire_formal
prep -top vdf_retire_formal
memory_map
opt -fast

[files]
rtl/vdf_pkg.sv
rtl/vdf_regfile_slice.sv
rtl/vdf_regfile.sv
rtl/vdf_retire.sv
dv/formal/vdf_retire_formal.sv
