// ---------------------------------------------------------------------------
// tmg_bsched_bind.sv : binds the scheduler checker
// ---------------------------------------------------------------------------
bind tmg_bsched tmg_bsched_chk u_bsched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_data(job_data),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .rr_start_valid(rr_start_valid),
    .rr_start_ready(rr_start_ready),
    .rr_start_slot(rr_start_slot),
    .rr_start_in_addr(rr_start_in_addr),
    .rr_start_link(rr_start_link),
    .rr_start_link_addr(rr_start_link_addr),
    .rr_start_e(rr_start_e),
    .rr_start_log2n(rr_start_log2n),
    .rr_start_k(rr_start_k),
    .rr_done_valid(rr_done_valid),
    .rr_done_ready(rr_done_ready),
    .rr_done_slot(rr_done_slot),
    .rr_done_err(rr_done_err),
    .rr_done_all_zero(rr_done_all_zero),
    .cc_req_valid(cc_req_valid),
    .cc_req_ready(cc_req_ready),
    .cc_req_payload({cc_req_target, cc_req_type, cc_req_log2n, cc_req_k, cc_req_e}),
    .cc_done_pulse(cc_done_pulse),
    .scl_job_valid(scl_job_valid),
    .scl_job_ready(scl_job_ready),
    .scl_job_slot(scl_job_slot),
    .scl_job_payload({
      scl_job_list_log2, scl_job_log2n, scl_job_k, scl_job_type, scl_job_rnti_cnt, scl_job_rnti
    }),
    .scl_res_valid(scl_res_valid),
    .scl_res_ready(scl_res_ready),
    .scl_res_payload({
      scl_res_status, scl_res_found, scl_res_rnti_idx, scl_res_metric, scl_res_payload
    }),
    .scl_abort_pulse(scl_abort_pulse),
    .alloc_one_hot(free_first),
    .release_mask(release_mask),
    .commit_fire(commit_fire),
    .commit_choice(commit_choice),
    .commit_slot(commit_slot_reg),
    .hp_mask(hp_mask),
    .np_head(np_head),
    .hp_ready(hp_ready)
);
