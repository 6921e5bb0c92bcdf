// ---------------------------------------------------------------------------
// llr_store.f : channel LLR store sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
+incdir+rtl/common
rtl/common/tmg_ram_sp.v
rtl/common/tmg_secded_enc.v
rtl/common/tmg_secded_dec.v
rtl/llr_store/tmg_llr_store.v
