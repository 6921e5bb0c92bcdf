// ---------------------------------------------------------------------------
// tmg_cmd_bind.sv : checker bindings of the command processor
// ---------------------------------------------------------------------------
bind tmg_cmd tmg_cmd_chk #(
    .ADDR_W  (ADDR_W),
    .BYTES_W (BYTES_W),
    .JOB_W   (JOB_W),
    .RESULT_W(RESULT_W),
    .HP_DEPTH(HP_ROB_DEPTH),
    .NP_DEPTH(NP_ROB_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_rd_req_valid(desc_rd_req_valid),
    .desc_rd_req_ready(desc_rd_req_ready),
    .desc_rd_req_addr(desc_rd_req_addr),
    .desc_rd_req_bytes(desc_rd_req_bytes),
    .desc_rd_rsp_valid(desc_rd_rsp_valid),
    .desc_rd_rsp_ready(desc_rd_rsp_ready),
    .desc_rd_rsp_data(desc_rd_rsp_data),
    .desc_rd_rsp_last(desc_rd_rsp_last),
    .desc_rd_rsp_err(desc_rd_rsp_err),
    .rec_wr_req_valid(rec_wr_req_valid),
    .rec_wr_req_ready(rec_wr_req_ready),
    .rec_wr_req_addr(rec_wr_req_addr),
    .rec_wr_req_beats(rec_wr_req_beats),
    .rec_wr_dat_valid(rec_wr_dat_valid),
    .rec_wr_dat_ready(rec_wr_dat_ready),
    .rec_wr_dat_data(rec_wr_dat_data),
    .rec_wr_dat_strb(rec_wr_dat_strb),
    .rec_wr_dat_last(rec_wr_dat_last),
    .rec_wr_rsp_valid(rec_wr_rsp_valid),
    .rec_wr_rsp_err(rec_wr_rsp_err),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_data(job_data),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .hp_drained(hp_drained),
    .np_drained(np_drained),
    .abort_hp(abort_hp),
    .abort_np(abort_np),
    .fetch_req_take({
      desc_rd_req_valid[1] && desc_rd_req_ready[1], hp_fetch_req_valid && hp_fetch_req_ready
    }),
    .fetch_last_take({
      desc_rd_rsp_valid[1] && desc_rd_rsp_ready[1] && desc_rd_rsp_last[1],
      hp_fetch_rsp_valid && hp_fetch_rsp_ready && desc_rd_rsp_last[0]
    })
);

bind tmg_cmd_fetch tmg_cmd_fetch_chk #(
    .ENTRIES    (ENTRIES),
    .HOLD_STARTS(HOLD_STARTS),
    .RING_IDX_W (RING_IDX_W),
    .LEVEL_W    (LEVEL_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .setup_pulse  (setup_pulse),
    .size         (size),
    .ci           (ci),
    .ci_count     (ci_reg),
    .push_index   (track_head[RING_IDX_W-1:0]),
    .fetched_start(fetched_start),
    .hold_push    (hold_push),
    .hold_pop     (hold_pop),
    .start_taken  (start_taken),
    .held_count   (held_count_reg),
    .skip_count   (skip_count_reg)
);

bind tmg_cmd_rob tmg_cmd_rob_chk #(
    .DEPTH  (DEPTH),
    .ENTRY_W(ENTRY_W),
    .COUNT_W(COUNT_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reserve       (reserve),
    .accept        (accept),
    .dispatch      (dispatch),
    .dispatch_index(dispatch_index),
    .dispatch_wait (dispatch_wait),
    .abort_pulse   (abort_pulse),
    .result_valid  (result_valid),
    .result_index  (result_index),
    .retire        (retire),
    .head_valid    (head_valid),
    .head_entry    (head_entry),
    .occupancy     (occupancy),
    .reserve_count (reserve_count_reg),
    .accept_count  (accept_count_reg),
    .retire_count  (retire_count_reg),
    .dispatched    (dispatched_reg),
    .waiting       (waiting_reg)
);

bind tmg_cmd_scan tmg_cmd_scan_chk #(
    .CREDITS(CREDITS),
    .GROUPS (OCC_ENTRIES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cancel         (cancel),
    .start          (start),
    .start_count    (start_count),
    .done_pulse     (done_pulse),
    .scan_state     (scan_state_reg),
    .fetch_req_valid(fetch_req_valid),
    .fetch_req_ready(fetch_req_ready),
    .fetch_req_addr (fetch_req_addr),
    .scan_req_valid (scan_req_valid_reg),
    .scan_req_ready (scan_req_ready),
    .scan_req_addr  (scan_req_addr_reg),
    .rd_req_valid   (rd_req_valid),
    .rd_req_ready   (rd_req_ready),
    .rd_rsp_valid   (rd_rsp_valid),
    .rd_rsp_ready   (rd_rsp_ready),
    .rd_rsp_last    (rd_rsp_last),
    .tag_valid      (tag_valid),
    .tag_ready      (tag_ready),
    .in_flight      (in_flight_reg),
    .consume        (consume),
    .match_write    (match_write),
    .match_position (match_position_reg),
    .selecting      (match_state_reg == MATCH_SELECT),
    .hit            (hit_reg),
    .open_groups    (open_reg)
);

bind tmg_cmd_admit tmg_cmd_admit_chk #(
    .DEPTH  (DEPTH),
    .ENTRY_W(ENTRY_W),
    .JOB_W  (JOB_W)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .aborting           (aborting),
    .dispatch           (dispatch),
    .dispatch_entry     (dispatch_entry[ENTRY_W-1:0]),
    .admit              (admit_state_reg == ADMIT_DECIDE),
    .admit_entry        (item_entry),
    .admit_follower     (role == ROLE_FOLLOWER),
    .scan_start_valid   (scan_start_valid),
    .in_occasion        (in_occasion_reg),
    .send_valid         (send_valid),
    .send_ready         (send_ready),
    .send_data          (send_data),
    .release_valid      (release_valid),
    .release_entry      (release_entry),
    .resend_valid       (resend_valid),
    .resend_entry       (resend_entry),
    .head_valid         (head_valid),
    .head_entry         (rob_head_entry),
    .admitted           (admitted_reg),
    .follows            (follows_reg),
    .resolved           (resolved_reg),
    .retire             (retire),
    .cache_wr_valid     (cache_wr_valid),
    .cache_wr_ready     (cache_wr_ready),
    .cache_rd_valid     (cache_rd_valid),
    .cache_rd_ready     (cache_rd_ready),
    .cache_rd_done_pulse(cache_rd_done_pulse)
);

bind tmg_cmd_cache tmg_cmd_cache_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .wr_valid          (wr_valid),
    .wr_ready          (wr_ready),
    .wr_entry          (wr_entry),
    .wr_outcome        (wr_outcome),
    .rd_valid          (rd_valid),
    .rd_ready          (rd_ready),
    .rd_entry          (rd_entry),
    .rd_stored         (rd_stored),
    .rd_done_pulse     (rd_done_pulse),
    .ram_ce            (ram_write || read_start),
    .ram_we            (ram_write),
    .ram_addr          (read_start ? rd_entry : write_entry_reg),
    .write_state       (write_state_reg),
    .read_state        (read_state_reg),
    .recheck_done      (recheck_done),
    .ecc_valid         (cache_ecc_valid),
    .internal_err_pulse(internal_err_pulse),
    .inject_arm        (cache_inject_arm),
    .inject_taken_pulse(cache_inject_taken_pulse)
);
