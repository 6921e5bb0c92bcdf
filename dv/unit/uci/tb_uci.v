// ---------------------------------------------------------------------------
// tb_uci.v : UCI encoder with code construction
// ---------------------------------------------------------------------------
`default_nettype none

module tb_uci (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_data,
    res_valid,
    res_ready,
    res_data,
    abort_np,
    wdog_limit,
    wdog_pulse,
    busy,
    pay_rd_req_valid,
    pay_rd_req_ready,
    pay_rd_req_addr,
    pay_rd_req_bytes,
    pay_rd_rsp_valid,
    pay_rd_rsp_ready,
    pay_rd_rsp_data,
    pay_rd_rsp_last,
    pay_rd_rsp_err,
    out_wr_req_valid,
    out_wr_req_ready,
    out_wr_req_addr,
    out_wr_req_beats,
    out_wr_dat_valid,
    out_wr_dat_ready,
    out_wr_dat_data,
    out_wr_dat_strb,
    out_wr_dat_last,
    out_wr_rsp_valid,
    out_wr_rsp_err,
    sched_req_valid,
    sched_req_ready,
    sched_req_target,
    sched_req_type,
    sched_req_log2n,
    sched_req_k,
    sched_req_e
);

  `include "tmg_defs.vh"

  input wire clk;
  input wire rst_n;

  // Jobs and results
  input wire job_valid;
  output wire job_ready;
  input wire [JOB_W-1:0] job_data;
  output wire res_valid;
  input wire res_ready;
  output wire [RESULT_W-1:0] res_data;
  input wire abort_np;
  input wire [WDOG_W-1:0] wdog_limit;
  output wire wdog_pulse;
  output wire busy;

  // Payload read client
  output wire pay_rd_req_valid;
  input wire pay_rd_req_ready;
  output wire [ADDR_W-1:0] pay_rd_req_addr;
  output wire [BYTES_W-1:0] pay_rd_req_bytes;
  input wire pay_rd_rsp_valid;
  output wire pay_rd_rsp_ready;
  input wire [AXI_DATA_W-1:0] pay_rd_rsp_data;
  input wire pay_rd_rsp_last;
  input wire [1:0] pay_rd_rsp_err;

  // Output write client
  output wire out_wr_req_valid;
  input wire out_wr_req_ready;
  output wire [ADDR_W-1:0] out_wr_req_addr;
  output wire [9:0] out_wr_req_beats;
  output wire out_wr_dat_valid;
  input wire out_wr_dat_ready;
  output wire [AXI_DATA_W-1:0] out_wr_dat_data;
  output wire [AXI_STRB_W-1:0] out_wr_dat_strb;
  output wire out_wr_dat_last;
  input wire out_wr_rsp_valid;
  input wire [1:0] out_wr_rsp_err;

  // Decode requests that compete for code construction
  input wire sched_req_valid;
  output wire sched_req_ready;
  input wire [1:0] sched_req_target;
  input wire [3:0] sched_req_type;
  input wire [LOG2N_W-1:0] sched_req_log2n;
  input wire [K_W-1:0] sched_req_k;
  input wire [E_W-1:0] sched_req_e;

  // ===========================================================================
  // Code construction
  // ===========================================================================
  wire uci_cc_req_valid;
  wire uci_cc_req_ready;
  wire [LOG2N_W-1:0] uci_cc_req_log2n;
  wire [K_W-1:0] uci_cc_req_k;
  wire [E_W-1:0] uci_cc_req_e;
  wire [1:0] uci_cc_req_npc;
  wire tbl_valid;
  wire [1:0] tbl_target;
  wire [TBL_SEL_W-1:0] tbl_sel;
  wire [TBL_ADDR_W-1:0] tbl_addr;
  wire [TBL_DATA_W-1:0] tbl_data;
  wire sched_done_pulse;
  wire uci_cc_done_pulse;

  tmg_codecon u_codecon (
      .clk              (clk),
      .rst_n            (rst_n),
      .cc_req_valid     (sched_req_valid),
      .cc_req_ready     (sched_req_ready),
      .cc_req_target    (sched_req_target),
      .cc_req_type      (sched_req_type),
      .cc_req_log2n     (sched_req_log2n),
      .cc_req_k         (sched_req_k),
      .cc_req_e         (sched_req_e),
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
      .cc_done_pulse    (sched_done_pulse),
      .uci_cc_done_pulse(uci_cc_done_pulse)
  );

  // ===========================================================================
  // Encoder
  // ===========================================================================
  tmg_uci_enc u_uci_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_data         (job_data),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_data         (res_data),
      .abort_np         (abort_np),
      .wdog_limit       (wdog_limit),
      .wdog_pulse       (wdog_pulse),
      .pay_rd_req_valid (pay_rd_req_valid),
      .pay_rd_req_ready (pay_rd_req_ready),
      .pay_rd_req_addr  (pay_rd_req_addr),
      .pay_rd_req_bytes (pay_rd_req_bytes),
      .pay_rd_rsp_valid (pay_rd_rsp_valid),
      .pay_rd_rsp_ready (pay_rd_rsp_ready),
      .pay_rd_rsp_data  (pay_rd_rsp_data),
      .pay_rd_rsp_last  (pay_rd_rsp_last),
      .pay_rd_rsp_err   (pay_rd_rsp_err),
      .out_wr_req_valid (out_wr_req_valid),
      .out_wr_req_ready (out_wr_req_ready),
      .out_wr_req_addr  (out_wr_req_addr),
      .out_wr_req_beats (out_wr_req_beats),
      .out_wr_dat_valid (out_wr_dat_valid),
      .out_wr_dat_ready (out_wr_dat_ready),
      .out_wr_dat_data  (out_wr_dat_data),
      .out_wr_dat_strb  (out_wr_dat_strb),
      .out_wr_dat_last  (out_wr_dat_last),
      .out_wr_rsp_valid (out_wr_rsp_valid),
      .out_wr_rsp_err   (out_wr_rsp_err),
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
      .uci_cc_done_pulse(uci_cc_done_pulse),
      .busy             (busy)
  );

endmodule
