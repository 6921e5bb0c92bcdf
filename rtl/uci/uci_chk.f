// ---------------------------------------------------------------------------
// uci_chk.f : UCI encoder checkers and binds
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/uci/tmg_uci_place_chk.sv
rtl/uci/tmg_uci_place_bind.sv
rtl/uci/tmg_uci_ilv_chk.sv
rtl/uci/tmg_uci_ilv_bind.sv
rtl/uci/tmg_uci_enc_chk.sv
rtl/uci/tmg_uci_enc_bind.sv
