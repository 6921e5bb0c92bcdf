// ---------------------------------------------------------------------------
// codecon.f : code construction sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/codecon/tmg_relseq_rom.v
rtl/codecon/tmg_subblock_rom.v
rtl/codecon/tmg_ilv_rom.v
rtl/codecon/tmg_column_rom.v
rtl/codecon/tmg_codecon_frozen.v
rtl/codecon/tmg_codecon_info.v
rtl/codecon/tmg_codecon.v
