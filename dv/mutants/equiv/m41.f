// ---------------------------------------------------------------------------
// m41.f : SCL engine sources of the m41 proof, with its black boxes
// ---------------------------------------------------------------------------
// Black boxes
--blackboxed-module tmg_scl_tables
--blackboxed-module tmg_scl_llr
--blackboxed-module tmg_scl_psum
--blackboxed-module tmg_scl_leaf_ctrl
--blackboxed-module tmg_scl_pe
--blackboxed-module tmg_scl_leaf
--blackboxed-module tmg_scl_bits
--blackboxed-module tmg_crc_track
--blackboxed-module tmg_scl_final
--blackboxed-module tmg_sorter
--blackboxed-module tmg_scl_transform
// Sources
+incdir+../../../rtl/include
../../../rtl/sorter/tmg_sorter.v
../../../rtl/crc/tmg_crc_calc.v
../../../rtl/crc/tmg_crc_check.v
../../../rtl/crc/tmg_crc_track.v
../../../rtl/scl/tmg_scl_tables.v
../../../rtl/scl/tmg_scl_planner.v
../../../rtl/scl/tmg_scl_prefetch.v
../../../rtl/scl/tmg_scl_seq.v
../../../rtl/scl/tmg_scl_ptr.v
../../../rtl/scl/tmg_scl_llr.v
../../../rtl/scl/tmg_scl_psum.v
../../../rtl/scl/tmg_scl_pe.v
../../../rtl/scl/tmg_scl_leaf_ctrl.v
../../../rtl/scl/tmg_scl_leaf.v
../../../rtl/scl/tmg_scl_transform.v
../../../rtl/scl/tmg_scl_bits.v
../../../rtl/scl/tmg_scl_final.v
../../../rtl/scl/tmg_scl.v
