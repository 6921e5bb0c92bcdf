// ---------------------------------------------------------------------------
// err_chk.f : error unit checker and bind
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/err/tmg_err_chk.sv
rtl/err/tmg_err_bind.sv
