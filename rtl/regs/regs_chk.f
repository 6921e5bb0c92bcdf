// ---------------------------------------------------------------------------
// regs_chk.f : register file checkers
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/regs/tmg_regs_chk.sv
rtl/regs/tmg_regs_bind.sv
