// ---------------------------------------------------------------------------
// scl_chk.f : SCL engine, sorter and CRC unit checkers
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/sorter/sorter_chk.f
-f rtl/crc/crc_chk.f
rtl/scl/tmg_scl_chk.sv
rtl/scl/tmg_scl_bind.sv
