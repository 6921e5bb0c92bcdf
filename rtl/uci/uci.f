// ---------------------------------------------------------------------------
// uci.f : UCI encoder sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/uci/tmg_uci_place.v
rtl/uci/tmg_uci_polar.v
rtl/uci/tmg_uci_ilv.v
rtl/uci/tmg_uci_enc.v
