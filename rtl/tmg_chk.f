// ---------------------------------------------------------------------------
// tmg_chk.f : bound checkers of tmg_top
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/bsched/bsched_chk.f
rtl/bp/tmg_bp_core_chk.sv
rtl/bp/tmg_bp_core_bind.sv
rtl/bp/tmg_bp_chk.sv
rtl/bp/tmg_bp_bind.sv
-f rtl/cmd/cmd_chk.f
-f rtl/codecon/codecon_chk.f
-f rtl/common/common_chk.f
-f rtl/crc/crc_chk.f
-f rtl/dma/dma_chk.f
-f rtl/err/err_chk.f
-f rtl/llr_store/llr_store_chk.f
-f rtl/ratercv/ratercv_chk.f
-f rtl/regs/regs_chk.f
-f rtl/scl/scl_chk.f
-f rtl/sorter/sorter_chk.f
-f rtl/uci/uci_chk.f
