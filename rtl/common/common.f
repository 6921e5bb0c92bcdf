// ---------------------------------------------------------------------------
// common.f : RAM wrappers, FIFO and SECDED coder
// ---------------------------------------------------------------------------
+incdir+rtl/common
rtl/common/tmg_ram_sp.v
rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_fifo.v
rtl/common/tmg_secded_enc.v
rtl/common/tmg_secded_dec.v
rtl/common/tmg_stream_arb.v
