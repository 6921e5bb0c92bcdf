# ---------------------------------------------------------------------------
# sorter_order.sby : the sorter keeps the L smallest metrics in order
# ---------------------------------------------------------------------------
[tasks]
prove default
prove_lanes4 default
bmc
cover default

[options]
prove: mode prove
prove: depth 1
prove_lanes4: mode prove
prove_lanes4: depth 1
bmc: mode bmc
bmc: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D STAGE_ONLY --top sorter_order tmg_sorter.v sorter_order.sv
prove_lanes4: read_slang -G LANES=4 -G INDEX_W=2 --top sorter_order tmg_sorter.v sorter_order.sv
bmc: read_slang --top sorter_order tmg_sorter.v sorter_order.sv
cover: read_slang --top sorter_order tmg_sorter.v sorter_order.sv
prep -top sorter_order

[files]
../../../rtl/sorter/tmg_sorter.v
sorter_order.sv
