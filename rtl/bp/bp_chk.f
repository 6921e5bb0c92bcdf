// ---------------------------------------------------------------------------
// bp_chk.f : BP engine checkers, with those of the CRC unit
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/crc/tmg_crc_calc_chk.sv
rtl/crc/tmg_crc_check_chk.sv
rtl/crc/tmg_crc_bind.sv
rtl/bp/tmg_bp_core_chk.sv
rtl/bp/tmg_bp_core_bind.sv
rtl/bp/tmg_bp_chk.sv
rtl/bp/tmg_bp_bind.sv
