# ---------------------------------------------------------------------------
# scl_ptr.sby : no-alias proof of the pointer memory
# ---------------------------------------------------------------------------
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top tmg_scl_ptr_formal tmg_scl_ptr.v tmg_scl_ptr_formal.sv
prep -top tmg_scl_ptr_formal

[files]
../../../rtl/scl/tmg_scl_ptr.v
tmg_scl_ptr_formal.sv
