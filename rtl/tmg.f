// ---------------------------------------------------------------------------
// tmg.f : synthesizable sources of tmg_top
// ---------------------------------------------------------------------------
+incdir+rtl/include
+incdir+rtl/common
rtl/common/tmg_ram_sp.v
rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_fifo.v
rtl/common/tmg_secded_enc.v
rtl/common/tmg_secded_dec.v
rtl/common/tmg_stream_arb.v
rtl/sorter/tmg_sorter.v
rtl/crc/tmg_crc_calc.v
rtl/crc/tmg_crc_check.v
rtl/crc/tmg_crc_track.v
rtl/regs/tmg_regs.v
rtl/err/tmg_err.v
rtl/common/tmg_secded_cache_enc.v
rtl/common/tmg_secded_cache_dec.v
rtl/cmd/tmg_cmd_scan.v
rtl/cmd/tmg_cmd_admit.v
rtl/cmd/tmg_cmd_cache.v
rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v
rtl/dma/tmg_dma_slice.v
rtl/dma/tmg_dma_split.v
rtl/dma/tmg_dma_rd_client.v
rtl/dma/tmg_dma_rd.v
rtl/dma/tmg_dma_wr.v
rtl/dma/tmg_dma.v
rtl/uci/tmg_uci_place.v
rtl/uci/tmg_uci_polar.v
rtl/uci/tmg_uci_ilv.v
rtl/uci/tmg_uci_enc.v
rtl/bsched/tmg_bsched_queue.v
rtl/bsched/tmg_bsched_engine.v
rtl/bsched/tmg_bsched.v
rtl/ratercv/tmg_ratercv_acc.v
rtl/ratercv/tmg_ratercv_drain.v
rtl/ratercv/tmg_ratercv.v
rtl/llr_store/tmg_llr_store.v
rtl/codecon/tmg_relseq_rom.v
rtl/codecon/tmg_subblock_rom.v
rtl/codecon/tmg_ilv_rom.v
rtl/codecon/tmg_column_rom.v
rtl/codecon/tmg_codecon_frozen.v
rtl/codecon/tmg_codecon_info.v
rtl/codecon/tmg_codecon.v
rtl/bp/tmg_bp_pe.v
rtl/bp/tmg_bp_core_bank.v
rtl/bp/tmg_bp_core_gather.v
rtl/bp/tmg_bp_core_seq.v
rtl/bp/tmg_bp_core.v
rtl/bp/tmg_bp_tables.v
rtl/bp/tmg_bp_perturb.v
rtl/bp/tmg_bp_load.v
rtl/bp/tmg_bp_popcount.v
rtl/bp/tmg_bp_crc.v
rtl/bp/tmg_bp_check.v
rtl/bp/tmg_bp_term.v
rtl/bp/tmg_bp_final.v
rtl/bp/tmg_bp.v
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
rtl/top/tmg_top.v
