// ---------------------------------------------------------------------------
// bsched.f : scheduler sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/bsched/tmg_bsched.v
