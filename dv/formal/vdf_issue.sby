[tasks]
order
bound
head
cover

[options]
order: mode prove
order: depth 1
bound: mode prove
bound: depth 1
head: mode prove
head: depth 20
cover: mode cover
cover: depth 14

[engines]
order: smtbmc bitwuzla
bound: smtbmc bitwuzla
head: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D FORMAL vdf_pkg.sv vdf_operand_select.sv vdf_reserve.sv vdf_issue.sv vdf_issue_formal.sv --top vdf_issue_formal
bound: read_slang -D SYNTHESIS -D FORMAL -D ISSUE_BOUND_CHECK vdf_pkg.sv vdf_operand_select.sv vdf_reserve.sv vdf_issue.sv vdf_issue_formal.sv --top vdf_issue_formal
head: read_slang -D SYNTHESIS -D FORMAL -D ISSUE_HEAD_CHECK vdf_pkg.sv vdf_operand_select.sv vdf_reserve.sv vdf_issue.sv vdf_issue_formal.sv --top vdf_issue_formal
cover: read_slang -D SYNTHESIS -D FORMAL -D ISSUE_HEAD_CHECK vdf_pkg.sv vdf_operand_select.sv vdf_reserve.sv vdf_issue.sv vdf_issue_formal.sv --top vdf_issue_formal
prep -top vdf_issue_formal
memory_map
opt -fast

[files]
rtl/vdf_pkg.sv
rtl/vdf_operand_select.sv
rtl/vdf_reserve.sv
rtl/vdf_issue.sv
dv/formal/vdf_issue_formal.sv
