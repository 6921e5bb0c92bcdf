// ---------------------------------------------------------------------------
// bsched_chk.f : scheduler checkers
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/bsched/tmg_bsched_chk.sv
rtl/bsched/tmg_bsched_bind.sv
