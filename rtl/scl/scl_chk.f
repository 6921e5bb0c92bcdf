// ---------------------------------------------------------------------------
// scl_chk.f : SCL engine checkers, with those of the sorter and CRC units
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/sorter/sorter_chk.f
-f rtl/crc/crc_chk.f
rtl/scl/tmg_scl_chk.sv
rtl/scl/tmg_scl_bind.sv
