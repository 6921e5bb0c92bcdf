// ---------------------------------------------------------------------------
// tmg_codecon_bind.sv : binds the code construction checker
// ---------------------------------------------------------------------------
bind tmg_codecon tmg_codecon_chk u_codecon_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cc_req_valid     (cc_req_valid),
    .cc_req_ready     (cc_req_ready),
    .cc_req_target    (cc_req_target),
    .cc_req_type      (cc_req_type),
    .cc_req_log2n     (cc_req_log2n),
    .cc_req_k         (cc_req_k),
    .cc_req_e         (cc_req_e),
    .uci_cc_req_valid (uci_cc_req_valid),
    .uci_cc_req_ready (uci_cc_req_ready),
    .uci_cc_req_log2n (uci_cc_req_log2n),
    .uci_cc_req_k     (uci_cc_req_k),
    .uci_cc_req_e     (uci_cc_req_e),
    .uci_cc_req_npc   (uci_cc_req_npc),
    .tbl_valid        (tbl_valid),
    .tbl_target       (tbl_target),
    .tbl_sel          (tbl_sel),
    .tbl_addr         (tbl_addr),
    .tbl_data         (tbl_data),
    .cc_done_pulse    (cc_done_pulse),
    .uci_cc_done_pulse(uci_cc_done_pulse)
);
