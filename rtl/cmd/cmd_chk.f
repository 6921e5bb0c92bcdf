// ---------------------------------------------------------------------------
// cmd_chk.f : command processor checkers
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/cmd/tmg_cmd_chk.sv
rtl/cmd/tmg_cmd_fetch_chk.sv
rtl/cmd/tmg_cmd_rob_chk.sv
rtl/cmd/tmg_cmd_scan_chk.sv
rtl/cmd/tmg_cmd_admit_chk.sv
rtl/cmd/tmg_cmd_cache_chk.sv
rtl/cmd/tmg_cmd_bind.sv
