// ---------------------------------------------------------------------------
// bsched.f : scheduler sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/bsched/tmg_bsched_queue.v
rtl/bsched/tmg_bsched_engine.v
rtl/bsched/tmg_bsched.v
