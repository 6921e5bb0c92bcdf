# ---------------------------------------------------------------------------
# cmd_order.sby : completion order of the command processor
# ---------------------------------------------------------------------------
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 60

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include --top cmd_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v cmd_order.sv
prep -top cmd_order

[files]
rtl/include/tmg_defs.vh ../../../rtl/include/tmg_defs.vh
rtl/common/tmg_fifo.v ../../../rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v ../../../rtl/common/tmg_ram_1r1w.v
rtl/cmd/tmg_cmd_fetch.v ../../../rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v ../../../rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_rob.v ../../../rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_cpl.v ../../../rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v ../../../rtl/cmd/tmg_cmd.v
cmd_order.sv
