// ---------------------------------------------------------------------------
// bp.f : BP engine sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/crc/crc.f
rtl/bp/tmg_bp_pe.v
rtl/bp/tmg_bp_core_bank.v
rtl/bp/tmg_bp_core_gather.v
rtl/bp/tmg_bp_core_seq.v
rtl/bp/tmg_bp_core.v
rtl/bp/tmg_bp_tables.v
rtl/codecon/tmg_subblock_rom.v
rtl/bp/tmg_bp_perturb.v
rtl/bp/tmg_bp_load.v
rtl/bp/tmg_bp_popcount.v
rtl/bp/tmg_bp_crc.v
rtl/bp/tmg_bp_check.v
rtl/bp/tmg_bp_term.v
rtl/bp/tmg_bp_final.v
rtl/bp/tmg_bp.v
