// ---------------------------------------------------------------------------
// cmd_chk.f : command processor checkers
// ---------------------------------------------------------------------------
rtl/cmd/tmg_cmd_chk.sv
rtl/cmd/tmg_cmd_rob_chk.sv
rtl/cmd/tmg_cmd_bind.sv
