// ---------------------------------------------------------------------------
// tmg_front_tb.v : register file and command processor for the testbench
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_front_tb (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    desc_rd_req_valid,
    desc_rd_req_ready,
    desc_rd_req_addr,
    desc_rd_req_bytes,
    desc_rd_rsp_valid,
    desc_rd_rsp_ready,
    desc_rd_rsp_data,
    desc_rd_rsp_last,
    desc_rd_rsp_err,
    rec_wr_req_valid,
    rec_wr_req_ready,
    rec_wr_req_addr,
    rec_wr_req_beats,
    rec_wr_dat_valid,
    rec_wr_dat_ready,
    rec_wr_dat_data,
    rec_wr_dat_strb,
    rec_wr_dat_last,
    rec_wr_rsp_valid,
    rec_wr_rsp_err,
    job_valid,
    job_ready,
    job_data,
    uci_ready,
    res_valid,
    res_ready,
    res_data,
    abort_hp,
    abort_np,
    cache_ecc_valid,
    cache_ecc_uncorrectable,
    cache_ecc_entry,
    cache_ecc_syndrome,
    internal_err_pulse,
    cache_inject_arm,
    inject_double,
    inject_bit0,
    inject_bit1,
    cache_inject_taken_pulse
);

  `include "tmg_defs.vh"

  parameter HAS_UCI = 0;

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;
  output wire [1:0] desc_rd_req_valid;
  input wire [1:0] desc_rd_req_ready;
  output wire [2*ADDR_W-1:0] desc_rd_req_addr;
  output wire [2*BYTES_W-1:0] desc_rd_req_bytes;
  input wire [1:0] desc_rd_rsp_valid;
  output wire [1:0] desc_rd_rsp_ready;
  input wire [2*AXI_DATA_W-1:0] desc_rd_rsp_data;
  input wire [1:0] desc_rd_rsp_last;
  input wire [3:0] desc_rd_rsp_err;
  output wire rec_wr_req_valid;
  input wire rec_wr_req_ready;
  output wire [ADDR_W-1:0] rec_wr_req_addr;
  output wire [4:0] rec_wr_req_beats;
  output wire rec_wr_dat_valid;
  input wire rec_wr_dat_ready;
  output wire [AXI_DATA_W-1:0] rec_wr_dat_data;
  output wire [AXI_STRB_W-1:0] rec_wr_dat_strb;
  output wire rec_wr_dat_last;
  input wire rec_wr_rsp_valid;
  input wire [1:0] rec_wr_rsp_err;
  output wire job_valid;
  input wire job_ready;
  output wire [JOB_W-1:0] job_data;
  input wire uci_ready;
  input wire res_valid;
  output wire res_ready;
  input wire [RESULT_W-1:0] res_data;
  output wire abort_hp;
  output wire abort_np;
  output wire cache_ecc_valid;
  output wire cache_ecc_uncorrectable;
  output wire [OCC_W-1:0] cache_ecc_entry;
  output wire [CACHE_CHECK_W-1:0] cache_ecc_syndrome;
  output wire internal_err_pulse;
  input wire cache_inject_arm;
  input wire inject_double;
  input wire [EI_BIT_W-1:0] inject_bit0;
  input wire [EI_BIT_W-1:0] inject_bit1;
  output wire cache_inject_taken_pulse;

  wire [     ADDR_W-1:0] hp_base;
  wire [     ADDR_W-1:0] np_base;
  wire [     ADDR_W-1:0] cq_base;
  wire [RING_SIZE_W-1:0] hp_size;
  wire [RING_SIZE_W-1:0] np_size;
  wire [RING_SIZE_W-1:0] cq_size;
  wire [ RING_IDX_W-1:0] hp_pi;
  wire [ RING_IDX_W-1:0] np_pi;
  wire [ RING_IDX_W-1:0] cq_ci;
  wire [ RING_IDX_W-1:0] hp_ci;
  wire [ RING_IDX_W-1:0] np_ci;
  wire [ RING_IDX_W-1:0] cq_pi;
  wire                   hp_enable;
  wire                   np_enable;
  wire                   hp_run;
  wire                   np_run;
  wire                   hp_setup_ahead;
  wire [            1:0] desc_rd_stop_unused;
  wire                   hp_abort_pulse;
  wire                   np_abort_pulse;
  wire                   hp_setup_pulse;
  wire                   np_setup_pulse;
  wire                   cq_setup_pulse;
  wire                   hp_busy;
  wire                   np_busy;
  wire                   hp_drained;
  wire                   np_drained;
  wire                   hp_aborting;
  wire                   np_aborting;
  wire                   halted;
  wire                   fatal;
  wire                   cq_full;
  wire [      IRQ_W-1:0] event_pulse;

  tmg_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .hp_base           (hp_base),
      .np_base           (np_base),
      .cq_base           (cq_base),
      .hp_size           (hp_size),
      .np_size           (np_size),
      .cq_size           (cq_size),
      .hp_pi             (hp_pi),
      .np_pi             (np_pi),
      .cq_ci             (cq_ci),
      .hp_enable         (hp_enable),
      .np_enable         (np_enable),
      .hp_run            (hp_run),
      .np_run            (np_run),
      .hp_setup_ahead    (hp_setup_ahead),
      .hp_abort_pulse    (hp_abort_pulse),
      .np_abort_pulse    (np_abort_pulse),
      .hp_setup_pulse    (hp_setup_pulse),
      .np_setup_pulse    (np_setup_pulse),
      .cq_setup_pulse    (cq_setup_pulse),
      .bp_shift          (),
      .bp_stable         (),
      .bp_osc            (),
      .bp_noprog         (),
      .bp_amp            (),
      .bp_seed           (),
      .bp_gate_flips     (),
      .bp_gate_conv      (),
      .bp_gate_osc       (),
      .quant_m           (),
      .wdog_bp           (),
      .wdog_scl          (),
      .wdog_uci          (),
      .ecc_inject        (),
      .irq               (irq),
      .hp_ci             (hp_ci),
      .np_ci             (np_ci),
      .cq_pi             (cq_pi),
      .hp_busy           (hp_busy),
      .np_busy           (np_busy),
      .hp_drained        (hp_drained),
      .np_drained        (np_drained),
      .hp_aborting       (hp_aborting),
      .np_aborting       (np_aborting),
      .halted            (halted),
      .fatal             (fatal),
      .cq_full           (cq_full),
      .event_pulse       (event_pulse),
      .ecc_corr_count    (32'd0),
      .ecc_uncorr_count  (32'd0),
      .ecc_first         (32'd0),
      .internal_err_count(32'd0)
  );

  tmg_cmd #(
      .HAS_UCI(HAS_UCI)
  ) u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hp_base                 (hp_base),
      .np_base                 (np_base),
      .cq_base                 (cq_base),
      .hp_size                 (hp_size),
      .np_size                 (np_size),
      .cq_size                 (cq_size),
      .hp_pi                   (hp_pi),
      .np_pi                   (np_pi),
      .cq_ci                   (cq_ci),
      .hp_enable               (hp_enable),
      .np_enable               (np_enable),
      .hp_run                  (hp_run),
      .np_run                  (np_run),
      .hp_setup_ahead          (hp_setup_ahead),
      .hp_abort_pulse          (hp_abort_pulse),
      .np_abort_pulse          (np_abort_pulse),
      .hp_setup_pulse          (hp_setup_pulse),
      .np_setup_pulse          (np_setup_pulse),
      .cq_setup_pulse          (cq_setup_pulse),
      .hp_ci                   (hp_ci),
      .np_ci                   (np_ci),
      .cq_pi                   (cq_pi),
      .hp_busy                 (hp_busy),
      .np_busy                 (np_busy),
      .hp_drained              (hp_drained),
      .np_drained              (np_drained),
      .hp_aborting             (hp_aborting),
      .np_aborting             (np_aborting),
      .halted                  (halted),
      .fatal                   (fatal),
      .cq_full                 (cq_full),
      .event_pulse             (event_pulse),
      .desc_rd_req_valid       (desc_rd_req_valid),
      .desc_rd_req_ready       (desc_rd_req_ready),
      .desc_rd_req_addr        (desc_rd_req_addr),
      .desc_rd_req_bytes       (desc_rd_req_bytes),
      .desc_rd_stop            (desc_rd_stop_unused),
      .desc_rd_withdrawn       (4'd0),
      .desc_rd_rsp_valid       (desc_rd_rsp_valid),
      .desc_rd_rsp_ready       (desc_rd_rsp_ready),
      .desc_rd_rsp_data        (desc_rd_rsp_data),
      .desc_rd_rsp_last        (desc_rd_rsp_last),
      .desc_rd_rsp_err         (desc_rd_rsp_err),
      .rec_wr_req_valid        (rec_wr_req_valid),
      .rec_wr_req_ready        (rec_wr_req_ready),
      .rec_wr_req_addr         (rec_wr_req_addr),
      .rec_wr_req_beats        (rec_wr_req_beats),
      .rec_wr_dat_valid        (rec_wr_dat_valid),
      .rec_wr_dat_ready        (rec_wr_dat_ready),
      .rec_wr_dat_data         (rec_wr_dat_data),
      .rec_wr_dat_strb         (rec_wr_dat_strb),
      .rec_wr_dat_last         (rec_wr_dat_last),
      .rec_wr_rsp_valid        (rec_wr_rsp_valid),
      .rec_wr_rsp_err          (rec_wr_rsp_err),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_data                (job_data),
      .uci_ready               (uci_ready),
      .res_valid               (res_valid),
      .res_ready               (res_ready),
      .res_data                (res_data),
      .abort_hp                (abort_hp),
      .abort_np                (abort_np),
      .cache_ecc_valid         (cache_ecc_valid),
      .cache_ecc_uncorrectable (cache_ecc_uncorrectable),
      .cache_ecc_entry         (cache_ecc_entry),
      .cache_ecc_syndrome      (cache_ecc_syndrome),
      .internal_err_pulse      (internal_err_pulse),
      .cache_inject_arm        (cache_inject_arm),
      .inject_double           (inject_double),
      .inject_bit0             (inject_bit0),
      .inject_bit1             (inject_bit1),
      .cache_inject_taken_pulse(cache_inject_taken_pulse)
  );

endmodule

`default_nettype wire
