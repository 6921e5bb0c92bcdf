# ---------------------------------------------------------------------------
# rob_order.sby : record order of the reorder buffers and completion writer
# ---------------------------------------------------------------------------
[tasks]
prove default
prove_reduced default
prove_shipped default
cover default

[options]
prove: mode prove
prove: depth 2
prove_reduced: mode prove
prove_reduced: depth 2
prove_shipped: mode prove
prove_shipped: depth 2
cover: mode cover
cover: depth 28

[engines]
prove: smtbmc bitwuzla
prove_reduced: smtbmc bitwuzla
prove_shipped: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I rtl/include -I rtl/common --top rob_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v rob_order.sv
cover: read_slang -I rtl/include -I rtl/common --top rob_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v rob_order.sv
prove_reduced: read_slang -G HP_DEPTH=4 -G NP_DEPTH=2 -I rtl/include -I rtl/common --top rob_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v rob_order.sv
prove_shipped: read_slang -G HP_DEPTH=16 -G NP_DEPTH=4 -I rtl/include -I rtl/common --top rob_order rtl/common/tmg_fifo.v rtl/common/tmg_ram_1r1w.v rtl/common/tmg_ram_sp.v rtl/common/tmg_secded_cache_enc.v rtl/common/tmg_secded_cache_dec.v rtl/crc/tmg_crc_calc.v rtl/crc/tmg_crc_check.v rtl/cmd/tmg_cmd_fetch.v rtl/cmd/tmg_cmd_check.v rtl/cmd/tmg_cmd_scan.v rtl/cmd/tmg_cmd_rob.v rtl/cmd/tmg_cmd_admit.v rtl/cmd/tmg_cmd_cache.v rtl/cmd/tmg_cmd_cpl.v rtl/cmd/tmg_cmd.v rob_order.sv
# The fetch, the field checks, the occasion scan and the outcome cache are
# cut out, so the wires that they drive become free inputs
cutpoint w:u_cmd.rob_reserve w:u_cmd.rob_cancel w:u_cmd.rob_accept
cutpoint w:u_cmd.checked_valid w:u_cmd.checked_ring w:u_cmd.checked_entry w:u_cmd.checked_tag w:u_cmd.checked_status w:u_cmd.checked_job w:u_cmd.checked_job_data
cutpoint w:u_cmd.scan_busy w:u_cmd.scan_done_pulse w:u_cmd.lookup_role w:u_cmd.lookup_leader w:u_cmd.lookup_rntis w:u_cmd.lookup_rnti_count
cutpoint w:u_cmd.cache_wr_ready w:u_cmd.cache_rd_ready w:u_cmd.cache_rd_stored w:u_cmd.cache_rd_done_pulse w:u_cmd.cache_rd_complete w:u_cmd.cache_rd_found w:u_cmd.cache_rd_rnti w:u_cmd.cache_rd_rnti_idx w:u_cmd.cache_rd_engine w:u_cmd.cache_rd_bp_iters w:u_cmd.cache_rd_bp_class w:u_cmd.cache_rd_retried w:u_cmd.cache_rd_metric w:u_cmd.cache_rd_payload w:u_cmd.cache_rd_bp_extra w:u_cmd.cache_rd_q_shift
prep -top rob_order
memory_map
opt -fast

[files]
rtl/include/tmg_defs.vh ../../../rtl/include/tmg_defs.vh
rtl/common/tmg_secded_cache_code.vh ../../../rtl/common/tmg_secded_cache_code.vh
rtl/common/tmg_fifo.v ../../../rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v ../../../rtl/common/tmg_ram_1r1w.v
rtl/common/tmg_ram_sp.v ../../../rtl/common/tmg_ram_sp.v
rtl/common/tmg_secded_cache_enc.v ../../../rtl/common/tmg_secded_cache_enc.v
rtl/common/tmg_secded_cache_dec.v ../../../rtl/common/tmg_secded_cache_dec.v
rtl/crc/tmg_crc_calc.v ../../../rtl/crc/tmg_crc_calc.v
rtl/crc/tmg_crc_check.v ../../../rtl/crc/tmg_crc_check.v
rtl/cmd/tmg_cmd_fetch.v ../../../rtl/cmd/tmg_cmd_fetch.v
rtl/cmd/tmg_cmd_check.v ../../../rtl/cmd/tmg_cmd_check.v
rtl/cmd/tmg_cmd_scan.v ../../../rtl/cmd/tmg_cmd_scan.v
rtl/cmd/tmg_cmd_rob.v ../../../rtl/cmd/tmg_cmd_rob.v
rtl/cmd/tmg_cmd_admit.v ../../../rtl/cmd/tmg_cmd_admit.v
rtl/cmd/tmg_cmd_cache.v ../../../rtl/cmd/tmg_cmd_cache.v
rtl/cmd/tmg_cmd_cpl.v ../../../rtl/cmd/tmg_cmd_cpl.v
rtl/cmd/tmg_cmd.v ../../../rtl/cmd/tmg_cmd.v
rob_order.sv
