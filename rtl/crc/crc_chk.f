// ---------------------------------------------------------------------------
// crc_chk.f : CRC checkers and their binds
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/crc/tmg_crc_calc_chk.sv
rtl/crc/tmg_crc_check_chk.sv
rtl/crc/tmg_crc_track_chk.sv
rtl/crc/tmg_crc_bind.sv
rtl/crc/tmg_crc_track_bind.sv
