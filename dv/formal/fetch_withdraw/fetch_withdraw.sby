# ---------------------------------------------------------------------------
# fetch_withdraw.sby : descriptor fetch order with withdrawn reads
# ---------------------------------------------------------------------------
[tasks]
prove default
prove_entry2 default
prove_entry16 default
cover default

[options]
prove: mode prove
prove: depth 4
prove_entry2: mode prove
prove_entry2: depth 4
prove_entry16: mode prove
prove_entry16: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
prove_entry2: smtbmc yices
prove_entry16: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I rtl/include --top fetch_withdraw rtl/cmd/tmg_cmd_fetch.v fetch_withdraw.sv
prove_entry2: read_slang -G ENTRIES=2 -I rtl/include --top fetch_withdraw rtl/cmd/tmg_cmd_fetch.v fetch_withdraw.sv
prove_entry16: read_slang -G ENTRIES=16 -G SIZE_MAX=18 -I rtl/include --top fetch_withdraw rtl/cmd/tmg_cmd_fetch.v fetch_withdraw.sv
cover: read_slang -I rtl/include --top fetch_withdraw rtl/cmd/tmg_cmd_fetch.v fetch_withdraw.sv
prep -top fetch_withdraw
memory_map
opt -fast

[files]
rtl/include/tmg_defs.vh ../../../rtl/include/tmg_defs.vh
rtl/cmd/tmg_cmd_fetch.v ../../../rtl/cmd/tmg_cmd_fetch.v
fetch_withdraw.sv
