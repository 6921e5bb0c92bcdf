// ---------------------------------------------------------------------------
// llr_store_chk.f : channel LLR store checker and bind
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/llr_store/tmg_llr_store_chk.sv
rtl/llr_store/tmg_llr_store_bind.sv
