// ---------------------------------------------------------------------------
// cmd.f : command processor sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v
rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v
