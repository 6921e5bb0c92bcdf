// ---------------------------------------------------------------------------
// scl.f : SCL engine sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
-f rtl/sorter/sorter.f
-f rtl/crc/crc.f
rtl/crc/tmg_crc_track.v
rtl/scl/tmg_scl_tables.v
rtl/scl/tmg_scl_planner.v
rtl/scl/tmg_scl_prefetch.v
rtl/scl/tmg_scl_seq.v
rtl/scl/tmg_scl_ptr.v
rtl/scl/tmg_scl_llr.v
rtl/scl/tmg_scl_psum.v
rtl/scl/tmg_scl_pe.v
rtl/scl/tmg_scl_leaf_ctrl.v
rtl/scl/tmg_scl_leaf.v
rtl/scl/tmg_scl_transform.v
rtl/scl/tmg_scl_list.v
rtl/scl/tmg_scl_bits.v
rtl/scl/tmg_scl_final.v
rtl/scl/tmg_scl.v
