// ---------------------------------------------------------------------------
// cmd.f : command processor sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
+incdir+rtl/common
rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_ram_sp.v
rtl/common/tmg_secded_cache_enc.v
rtl/common/tmg_secded_cache_dec.v
rtl/crc/tmg_crc_calc.v
rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_scan.v
rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_admit.v
rtl/cmd/tmg_cmd_cache.v
rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v
