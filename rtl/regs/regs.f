// ---------------------------------------------------------------------------
// regs.f : register file sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/regs/tmg_regs.v
