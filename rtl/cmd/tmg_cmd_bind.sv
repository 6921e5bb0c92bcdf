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
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_rd_req_valid(desc_rd_req_valid),
    .desc_rd_req_ready(desc_rd_req_ready),
    .desc_rd_req_addr (desc_rd_req_addr),
    .desc_rd_req_bytes(desc_rd_req_bytes),
    .desc_rd_rsp_valid(desc_rd_rsp_valid),
    .desc_rd_rsp_ready(desc_rd_rsp_ready),
    .desc_rd_rsp_data (desc_rd_rsp_data),
    .desc_rd_rsp_last (desc_rd_rsp_last),
    .desc_rd_rsp_err  (desc_rd_rsp_err),
    .rec_wr_req_valid (rec_wr_req_valid),
    .rec_wr_req_ready (rec_wr_req_ready),
    .rec_wr_req_addr  (rec_wr_req_addr),
    .rec_wr_req_beats (rec_wr_req_beats),
    .rec_wr_dat_valid (rec_wr_dat_valid),
    .rec_wr_dat_ready (rec_wr_dat_ready),
    .rec_wr_dat_data  (rec_wr_dat_data),
    .rec_wr_dat_strb  (rec_wr_dat_strb),
    .rec_wr_dat_last  (rec_wr_dat_last),
    .rec_wr_rsp_valid (rec_wr_rsp_valid),
    .rec_wr_rsp_err   (rec_wr_rsp_err),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job_data         (job_data),
    .res_valid        (res_valid),
    .res_ready        (res_ready),
    .res_data         (res_data),
    .hp_drained       (hp_drained),
    .np_drained       (np_drained),
    .abort_hp         (abort_hp),
    .abort_np         (abort_np)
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
