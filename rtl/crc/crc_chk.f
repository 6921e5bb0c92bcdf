// ---------------------------------------------------------------------------
// crc_chk.f : CRC checkers and their binds
// ---------------------------------------------------------------------------
rtl/crc/tmg_crc_calc_chk.sv
rtl/crc/tmg_crc_check_chk.sv
rtl/crc/tmg_crc_bind.sv
