// ---------------------------------------------------------------------------
// crc.f : CRC calculator and final check
// ---------------------------------------------------------------------------
rtl/crc/tmg_crc_calc.v
rtl/crc/tmg_crc_check.v
