// ---------------------------------------------------------------------------
// uci.f : UCI encoder sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/crc/crc.f
rtl/uci/tmg_uci_place.v
rtl/uci/tmg_uci_polar.v
rtl/uci/tmg_uci_ilv.v
rtl/uci/tmg_uci_enc.v
