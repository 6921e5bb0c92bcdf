// ---------------------------------------------------------------------------
// ratercv_chk.f : rate-recovery checkers and binds
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/ratercv/tmg_ratercv_chk.sv
rtl/ratercv/tmg_ratercv_acc_chk.sv
rtl/ratercv/tmg_ratercv_drain_chk.sv
rtl/ratercv/tmg_ratercv_bind.sv
