// ---------------------------------------------------------------------------
// codecon_chk.f : code construction checkers
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/codecon/tmg_codecon_chk.sv
rtl/codecon/tmg_codecon_bind.sv
