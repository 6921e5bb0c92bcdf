// ---------------------------------------------------------------------------
// err.f : error unit sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/err/tmg_err.v
