# ---------------------------------------------------------------------------
# cmd_order.sby : completion order of the command processor
# ---------------------------------------------------------------------------
[tasks]
bmc
cover default
cover_occ

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 26
cover_occ: mode cover
cover_occ: depth 60

[engines]
bmc: abc bmc3
cover: btor btormc
cover_occ: btor btormc

[script]
bmc: read_slang -I rtl/include -I rtl/common --top cmd_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v cmd_order.sv
cover: read_slang -D COVER_ENV -I rtl/include -I rtl/common --top cmd_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v cmd_order.sv
cover_occ: read_slang -D COVER_ENV -D COVER_OCC -I rtl/include -I rtl/common --top cmd_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v cmd_order.sv
prep -top cmd_order
# The outcome cache array is cut out of the bounded check, so its read data
# is free in every cycle, which can only add behaviours
bmc: cutpoint w:u_cmd.u_cache.ram_rdata
# Memories become registers, because the BTOR solver takes no memory with a
# zero-width address (one-entry FIFOs)
memory_map

[files]
rtl/include/tmg_defs.vh ../../../rtl/include/tmg_defs.vh
rtl/common/tmg_secded_cache_code.vh ../../../rtl/common/tmg_secded_cache_code.vh
rtl/common/tmg_fifo.v ../../../rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v ../../../rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_ram_sp.v ../../../rtl/common/tmg_ram_sp.v
rtl/common/tmg_secded_cache_enc.v ../../../rtl/common/tmg_secded_cache_enc.v
rtl/common/tmg_secded_cache_dec.v ../../../rtl/common/tmg_secded_cache_dec.v
rtl/crc/tmg_crc_calc.v ../../../rtl/crc/tmg_crc_calc.v
rtl/crc/tmg_crc_check.v ../../../rtl/crc/tmg_crc_check.v
rtl/cmd/tmg_cmd_fetch.v ../../../rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v ../../../rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_scan.v ../../../rtl/cmd/tmg_cmd_scan.v
rtl/cmd/tmg_cmd_rob.v ../../../rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_admit.v ../../../rtl/cmd/tmg_cmd_admit.v
rtl/cmd/tmg_cmd_cache.v ../../../rtl/cmd/tmg_cmd_cache.v
rtl/cmd/tmg_cmd_cpl.v ../../../rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v ../../../rtl/cmd/tmg_cmd.v
cmd_order.sv
