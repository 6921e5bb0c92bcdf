// ---------------------------------------------------------------------------
// tmg_llr_store_bind.sv : checker bind of the channel LLR store
// ---------------------------------------------------------------------------
bind tmg_llr_store tmg_llr_store_chk #(
    .RD_LATENCY(STORE_RD_LATENCY),
    .LOADERS   (LOADERS)
) u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .st_wr_valid            (st_wr_valid),
    .st_wr_ready            (st_wr_ready),
    .st_wr_slot             (st_wr_slot),
    .st_wr_row              (st_wr_row),
    .st_wr_data             (st_wr_data),
    .ld_req_valid           (ld_req_valid),
    .ld_req_ready           (ld_req_ready),
    .ld_req_slot            (ld_req_slot),
    .ld_req_row             (ld_req_row),
    .ld_rsp_valid           (ld_rsp_valid),
    .ld_rsp_corrected       (ld_rsp_corrected),
    .ld_rsp_uncorrectable   (ld_rsp_uncorrectable),
    .ecc_event_valid        (ecc_event_valid),
    .ecc_event_loader       (ecc_event_loader),
    .ecc_event_uncorrectable(ecc_event_uncorrectable),
    .ram_ce                 (ram_ce),
    .ram_we                 (ram_we),
    .inject_arm             (inject_arm),
    .inject_taken_pulse     (inject_taken_pulse)
);
