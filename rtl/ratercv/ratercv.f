// ---------------------------------------------------------------------------
// ratercv.f : rate recovery sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_fifo.v
rtl/ratercv/tmg_ratercv_acc.v
rtl/ratercv/tmg_ratercv_drain.v
rtl/ratercv/tmg_ratercv.v
