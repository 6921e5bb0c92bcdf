// ---------------------------------------------------------------------------
// tmg_top.v : Temagami-FEC polar codec top level
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_top #(
    parameter integer ADDR_WIDTH = 40
) (
    input  wire                  clk,
    input  wire                  rst_n,

    // APB4 slave
    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [          11:0] s_apb_paddr,
    input  wire [          31:0] s_apb_pwdata,
    input  wire [           3:0] s_apb_pstrb,
    input  wire [           2:0] s_apb_pprot,
    output wire [          31:0] s_apb_prdata,
    output wire                  s_apb_pready,
    output wire                  s_apb_pslverr,

    // AXI4 master, write address
    output wire [           3:0] m_axi_awid,
    output wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awlock,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire [           3:0] m_axi_awqos,
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,

    // AXI4 master, write data
    output wire [         127:0] m_axi_wdata,
    output wire [          15:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,

    // AXI4 master, write response
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,

    // AXI4 master, read address
    output wire [           3:0] m_axi_arid,
    output wire [ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arlock,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    output wire [           3:0] m_axi_arqos,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,

    // AXI4 master, read data
    input  wire [           3:0] m_axi_rid,
    input  wire [         127:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,

    output wire                  irq
);

  `include "tmg_defs.vh"

  // ===========================================================================
  // Register file to command processor
  // ===========================================================================
  wire [       ADDR_W-1:0] hp_base;
  wire [       ADDR_W-1:0] np_base;
  wire [       ADDR_W-1:0] cq_base;
  wire [  RING_SIZE_W-1:0] hp_size;
  wire [  RING_SIZE_W-1:0] np_size;
  wire [  RING_SIZE_W-1:0] cq_size;
  wire [   RING_IDX_W-1:0] hp_pi;
  wire [   RING_IDX_W-1:0] np_pi;
  wire [   RING_IDX_W-1:0] cq_ci;
  wire                     hp_enable;
  wire                     np_enable;
  wire                     hp_run;
  wire                     np_run;
  wire                     hp_setup_ahead;
  wire                     hp_abort_pulse;
  wire                     np_abort_pulse;
  wire                     hp_setup_pulse;
  wire                     np_setup_pulse;
  wire                     cq_setup_pulse;
  wire [              1:0] bp_shift;
  wire [              5:0] bp_stable;
  wire [              5:0] bp_osc;
  wire [              5:0] bp_noprog;
  wire [     BP_AMP_W-1:0] bp_amp;
  wire [    BP_SEED_W-1:0] bp_seed;
  wire [   BP_FLIPS_W-1:0] bp_gate_flips;
  wire                     bp_gate_conv;
  wire                     bp_gate_osc;
  wire [    QUANT_M_W-1:0] quant_m;
  wire [             19:0] wdog_bp;
  wire [             19:0] wdog_scl;
  wire [             19:0] wdog_uci;
  wire [             31:0] ecc_inject;
  wire [   RING_IDX_W-1:0] hp_ci;
  wire [   RING_IDX_W-1:0] np_ci;
  wire [   RING_IDX_W-1:0] cq_pi;
  wire                     hp_busy;
  wire                     np_busy;
  wire                     hp_drained;
  wire                     np_drained;
  wire                     hp_aborting;
  wire                     np_aborting;
  wire                     halted;
  wire                     fatal;
  wire                     cq_full;
  wire [        IRQ_W-1:0] cmd_event_pulse;
  wire [        IRQ_W-1:0] event_pulse;

  // ===========================================================================
  // DMA clients
  // ===========================================================================
  wire [   RD_CLIENTS-1:0] rd_req_valid;
  wire [   RD_CLIENTS-1:0] rd_req_ready;
  wire [RD_CLIENTS*ADDR_W-1:0] rd_req_addr;
  wire [RD_CLIENTS*BYTES_W-1:0] rd_req_bytes;
  wire [   RD_CLIENTS-1:0] rd_rsp_valid;
  wire [   RD_CLIENTS-1:0] rd_rsp_ready;
  wire [RD_CLIENTS*AXI_DATA_W-1:0] rd_rsp_data;
  wire [   RD_CLIENTS-1:0] rd_rsp_last;
  wire [ RD_CLIENTS*2-1:0] rd_rsp_err;
  wire [   WR_CLIENTS-1:0] wr_req_valid;
  wire [   WR_CLIENTS-1:0] wr_req_ready;
  wire [WR_CLIENTS*ADDR_W-1:0] wr_req_addr;
  wire [WR_CLIENTS*10-1:0] wr_req_beats;
  wire [   WR_CLIENTS-1:0] wr_dat_valid;
  wire [   WR_CLIENTS-1:0] wr_dat_ready;
  wire [WR_CLIENTS*AXI_DATA_W-1:0] wr_dat_data;
  wire [WR_CLIENTS*AXI_STRB_W-1:0] wr_dat_strb;
  wire [   WR_CLIENTS-1:0] wr_dat_last;
  wire [   WR_CLIENTS-1:0] wr_rsp_valid;
  wire [ WR_CLIENTS*2-1:0] wr_rsp_err;

  wire [              1:0] desc_rd_req_valid;
  wire [              1:0] desc_rd_req_ready;
  wire [     2*ADDR_W-1:0] desc_rd_req_addr;
  wire [    2*BYTES_W-1:0] desc_rd_req_bytes;
  wire [              1:0] desc_rd_stop;
  wire [              3:0] desc_rd_withdrawn;
  wire [   RD_CLIENTS-1:0] rd_stop;
  wire [ RD_CLIENTS*2-1:0] rd_withdrawn;
  wire [              1:0] desc_rd_rsp_valid;
  wire [              1:0] desc_rd_rsp_ready;
  wire [ 2*AXI_DATA_W-1:0] desc_rd_rsp_data;
  wire [              1:0] desc_rd_rsp_last;
  wire [              3:0] desc_rd_rsp_err;
  wire                     rec_wr_req_valid;
  wire                     rec_wr_req_ready;
  wire [       ADDR_W-1:0] rec_wr_req_addr;
  wire [              4:0] rec_wr_req_beats;
  wire                     rec_wr_dat_valid;
  wire                     rec_wr_dat_ready;
  wire [   AXI_DATA_W-1:0] rec_wr_dat_data;
  wire [   AXI_STRB_W-1:0] rec_wr_dat_strb;
  wire                     rec_wr_dat_last;
  wire                     rec_wr_rsp_valid;
  wire [              1:0] rec_wr_rsp_err;
  wire                     llr_rd_req_valid;
  wire                     llr_rd_req_ready;
  wire [       ADDR_W-1:0] llr_rd_req_addr;
  wire [      BYTES_W-1:0] llr_rd_req_bytes;
  wire                     llr_rd_rsp_valid;
  wire                     llr_rd_rsp_ready;
  wire [   AXI_DATA_W-1:0] llr_rd_rsp_data;
  wire                     llr_rd_rsp_last;
  wire [              1:0] llr_rd_rsp_err;

  // ===========================================================================
  // Scheduler, rate recovery, code construction, store and SCL
  // ===========================================================================
  wire                     job_valid;
  wire                     job_ready;
  wire [        JOB_W-1:0] job_data;
  wire                     res_valid;
  wire                     res_ready;
  wire [     RESULT_W-1:0] res_data;
  wire                     job_to_uci;
  wire                     sched_job_valid;
  wire                     sched_job_ready;
  wire                     sched_res_valid;
  wire                     sched_res_ready;
  wire [     RESULT_W-1:0] sched_res_data;
  wire                     uci_job_valid;
  wire                     uci_job_ready;
  wire                     uci_res_valid;
  wire                     uci_res_ready;
  wire [     RESULT_W-1:0] uci_res_data;
  wire                     pay_rd_req_valid;
  wire                     pay_rd_req_ready;
  wire [       ADDR_W-1:0] pay_rd_req_addr;
  wire [      BYTES_W-1:0] pay_rd_req_bytes;
  wire                     pay_rd_rsp_valid;
  wire                     pay_rd_rsp_ready;
  wire [   AXI_DATA_W-1:0] pay_rd_rsp_data;
  wire                     pay_rd_rsp_last;
  wire [              1:0] pay_rd_rsp_err;
  wire                     out_wr_req_valid;
  wire                     out_wr_req_ready;
  wire [       ADDR_W-1:0] out_wr_req_addr;
  wire [              9:0] out_wr_req_beats;
  wire                     out_wr_dat_valid;
  wire                     out_wr_dat_ready;
  wire [   AXI_DATA_W-1:0] out_wr_dat_data;
  wire [   AXI_STRB_W-1:0] out_wr_dat_strb;
  wire                     out_wr_dat_last;
  wire                     out_wr_rsp_valid;
  wire [              1:0] out_wr_rsp_err;
  wire                     abort_hp;
  wire                     abort_np;

  wire                     rr_start_valid;
  wire                     rr_start_ready;
  wire [       SLOT_W-1:0] rr_start_slot;
  wire [       ADDR_W-1:0] rr_start_in_addr;
  wire                     rr_start_link;
  wire [       ADDR_W-1:0] rr_start_link_addr;
  wire [          E_W-1:0] rr_start_e;
  wire [      LOG2N_W-1:0] rr_start_log2n;
  wire [          K_W-1:0] rr_start_k;
  wire                     rr_start_quant;
  wire                     rr_done_valid;
  wire                     rr_done_ready;
  wire [       SLOT_W-1:0] rr_done_slot;
  wire [              1:0] rr_done_err;
  wire                     rr_done_all_zero;
  wire [    Q_SHIFT_W-1:0] rr_done_q_shift;

  wire                     cc_req_valid;
  wire                     cc_req_ready;
  wire [              1:0] cc_req_target;
  wire [              3:0] cc_req_type;
  wire [      LOG2N_W-1:0] cc_req_log2n;
  wire [          K_W-1:0] cc_req_k;
  wire [          E_W-1:0] cc_req_e;
  wire                     cc_done_pulse;
  wire                     uci_cc_req_valid;
  wire                     uci_cc_req_ready;
  wire [      LOG2N_W-1:0] uci_cc_req_log2n;
  wire [          K_W-1:0] uci_cc_req_k;
  wire [          E_W-1:0] uci_cc_req_e;
  wire [              1:0] uci_cc_req_npc;
  wire                     uci_cc_done_pulse;
  wire                     tbl_valid;
  wire [              1:0] tbl_target;
  wire [    TBL_SEL_W-1:0] tbl_sel;
  wire [   TBL_ADDR_W-1:0] tbl_addr;
  wire [   TBL_DATA_W-1:0] tbl_data;

  wire                     st_wr_valid;
  wire                     st_wr_ready;
  wire [       SLOT_W-1:0] st_wr_slot;
  wire [        ROW_W-1:0] st_wr_row;
  wire [   ROW_DATA_W-1:0] st_wr_data;
  wire [      LOADERS-1:0] ld_req_valid;
  wire [      LOADERS-1:0] ld_req_ready;
  wire [LOADERS*SLOT_W-1:0] ld_req_slot;
  wire [ LOADERS*ROW_W-1:0] ld_req_row;
  wire [      LOADERS-1:0] ld_rsp_valid;
  wire [LOADERS*ROW_DATA_W-1:0] ld_rsp_data;
  wire [      LOADERS-1:0] ld_rsp_corrected;
  wire [      LOADERS-1:0] ld_rsp_uncorrectable;
  wire                     ecc_event_valid;
  wire [              1:0] ecc_event_loader;
  reg  [  EF_ENGINE_W-1:0] ecc_event_engine;
  wire                     ecc_event_uncorrectable;
  wire [ STORE_ADDR_W-1:0] ecc_event_addr;
  wire [  ROW_CHECK_W-1:0] ecc_event_syndrome;

  wire [  SCL_ENGINES-1:0] scl_enable;
  wire [  SCL_ENGINES-1:0] scl_next_free;
  wire [  SCL_ENGINES-1:0] scl_next_discard_pulse;
  wire [  SCL_ENGINES-1:0] scl_job_valid;
  wire [  SCL_ENGINES-1:0] scl_job_ready;
  wire [SCL_ENGINES*SLOT_W-1:0] scl_job_slot;
  wire [SCL_ENGINES*LIST_LOG2_W-1:0] scl_job_list_log2;
  wire [SCL_ENGINES*LOG2N_W-1:0] scl_job_log2n;
  wire [SCL_ENGINES*K_W-1:0] scl_job_k;
  wire [SCL_ENGINES*4-1:0] scl_job_type;
  wire [SCL_ENGINES*3-1:0] scl_job_rnti_cnt;
  wire [SCL_ENGINES*4*RNTI_W-1:0] scl_job_rnti;
  wire [  SCL_ENGINES-1:0] scl_res_valid;
  wire [  SCL_ENGINES-1:0] scl_res_ready;
  wire [SCL_ENGINES*8-1:0] scl_res_status;
  wire [  SCL_ENGINES-1:0] scl_res_found;
  wire [SCL_ENGINES*2-1:0] scl_res_rnti_idx;
  wire [SCL_ENGINES*PM_W-1:0] scl_res_metric;
  wire [SCL_ENGINES*PAYLOAD_W-1:0] scl_res_payload;
  wire [  SCL_ENGINES-1:0] scl_abort_pulse;
  wire                     bp_next_free;
  wire                     bp_next_discard_pulse;
  wire                     bp_job_valid;
  wire                     bp_job_ready;
  wire [       SLOT_W-1:0] bp_job_slot;
  wire [      LOG2N_W-1:0] bp_job_log2n;
  wire [          K_W-1:0] bp_job_k;
  wire [              3:0] bp_job_type;
  wire [              2:0] bp_job_rnti_cnt;
  wire [   4*RNTI_W-1:0]   bp_job_rnti;
  wire [              1:0] bp_job_term;
  wire [    BP_ITER_W-1:0] bp_job_iter_cap;
  wire [   BP_SCALE_W-1:0] bp_job_scale;
  wire [          E_W-1:0] bp_job_e;
  wire [    BP_LIST_W-1:0] bp_job_list;
  wire [    BP_LIST_W-1:0] bp_job_attempt;
  wire                     bp_res_valid;
  wire                     bp_res_ready;
  wire [              7:0] bp_res_status;
  wire                     bp_res_found;
  wire [              1:0] bp_res_rnti_idx;
  wire [    BP_ITER_W-1:0] bp_res_iters;
  wire [   BP_CLASS_W-1:0] bp_res_class;
  wire [    PAYLOAD_W-1:0] bp_res_payload;
  wire [    BP_LIST_W-1:0] bp_res_extra;
  wire                     bp_abort_pulse;
  wire [  SCL_ENGINES-1:0] scl_internal_err_pulse;

  // ===========================================================================
  // Error unit
  // ===========================================================================
  wire                     clear_corr_pulse;
  wire                     clear_uncorr_pulse;
  wire                     clear_first_pulse;
  wire                     clear_internal_pulse;
  wire                     clear_wdog_pulse;
  wire                     inject_clear_pulse;
  wire                     store_inject_arm;
  wire                     cache_inject_arm;
  wire                     inject_double;
  wire [              7:0] inject_bit0;
  wire [              7:0] inject_bit1;
  wire                     store_inject_taken_pulse;
  wire                     cache_inject_taken_pulse;
  wire                     cache_ecc_valid;
  wire                     cache_ecc_uncorrectable;
  wire [        OCC_W-1:0] cache_ecc_entry;
  wire [              8:0] cache_ecc_syndrome;
  wire                     cmd_internal_err_pulse;
  wire                     bp_internal_err_pulse;
  wire                     bp_wdog_pulse;
  wire [  SCL_ENGINES-1:0] scl_wdog_pulse;
  wire                     uci_wdog_pulse;
  wire [             31:0] ecc_corr_count;
  wire [             31:0] ecc_uncorr_count;
  wire [             31:0] ecc_first;
  wire [             31:0] internal_err_count;
  wire [             31:0] wdog_count;
  wire [        IRQ_W-1:0] err_event_pulse;
  wire [     ERR_SRCS-1:0] internal_err_pulses;
  wire [     ERR_SRCS-1:0] wdog_pulses;

  assign internal_err_pulses = {
    scl_internal_err_pulse[1], cmd_internal_err_pulse, bp_internal_err_pulse, scl_internal_err_pulse[0]
  };
  assign wdog_pulses = {scl_wdog_pulse[1], uci_wdog_pulse, bp_wdog_pulse, scl_wdog_pulse[0]};

  // Store loader to engine code
  localparam [1:0] LOADER_BP_CODE = LOADER_BP[1:0];
  localparam [1:0] LOADER_SCL1_CODE = LOADER_SCL1[1:0];

  always @(*) begin
    case (ecc_event_loader)
      LOADER_BP_CODE:   ecc_event_engine = ENG_BP;
      LOADER_SCL1_CODE: ecc_event_engine = ENG_SCL1;
      default:          ecc_event_engine = ENG_SCL;
    endcase
  end
  assign event_pulse         = cmd_event_pulse | err_event_pulse;


  tmg_err u_err (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .store_ecc_valid         (ecc_event_valid),
      .store_ecc_uncorrectable (ecc_event_uncorrectable),
      .store_ecc_addr          (ecc_event_addr),
      .store_ecc_syndrome      ({1'b0, ecc_event_syndrome}),
      .store_ecc_engine        (ecc_event_engine),
      .cache_ecc_valid         (cache_ecc_valid),
      .cache_ecc_uncorrectable (cache_ecc_uncorrectable),
      .cache_ecc_entry         (cache_ecc_entry),
      .cache_ecc_syndrome      (cache_ecc_syndrome),
      .internal_err_pulse      (internal_err_pulses),
      .wdog_pulse              (wdog_pulses),
      .clear_corr_pulse        (clear_corr_pulse),
      .clear_uncorr_pulse      (clear_uncorr_pulse),
      .clear_first_pulse       (clear_first_pulse),
      .clear_internal_pulse    (clear_internal_pulse),
      .clear_wdog_pulse        (clear_wdog_pulse),
      .ecc_inject              (ecc_inject),
      .inject_clear_pulse      (inject_clear_pulse),
      .store_inject_arm        (store_inject_arm),
      .cache_inject_arm        (cache_inject_arm),
      .inject_double           (inject_double),
      .inject_bit0             (inject_bit0),
      .inject_bit1             (inject_bit1),
      .store_inject_taken_pulse(store_inject_taken_pulse),
      .cache_inject_taken_pulse(cache_inject_taken_pulse),
      .ecc_corr_count          (ecc_corr_count),
      .ecc_uncorr_count        (ecc_uncorr_count),
      .ecc_first               (ecc_first),
      .internal_err_count      (internal_err_count),
      .wdog_count              (wdog_count),
      .event_pulse             (err_event_pulse)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================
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
      .bp_shift          (bp_shift),
      .bp_stable         (bp_stable),
      .bp_osc            (bp_osc),
      .bp_noprog         (bp_noprog),
      .bp_amp            (bp_amp),
      .bp_seed           (bp_seed),
      .bp_gate_flips     (bp_gate_flips),
      .bp_gate_conv      (bp_gate_conv),
      .bp_gate_osc       (bp_gate_osc),
      .quant_m           (quant_m),
      .wdog_bp           (wdog_bp),
      .wdog_scl          (wdog_scl),
      .wdog_uci          (wdog_uci),
      .scl_enable        (scl_enable),
      .ecc_inject        (ecc_inject),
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
      .ecc_corr_count    (ecc_corr_count),
      .ecc_uncorr_count  (ecc_uncorr_count),
      .ecc_first         (ecc_first),
      .internal_err_count(internal_err_count),
      .wdog_count        (wdog_count),
      .clear_corr_pulse  (clear_corr_pulse),
      .clear_uncorr_pulse(clear_uncorr_pulse),
      .clear_first_pulse (clear_first_pulse),
      .clear_internal_pulse(clear_internal_pulse),
      .clear_wdog_pulse  (clear_wdog_pulse),
      .inject_clear_pulse(inject_clear_pulse)
  );

  // ===========================================================================
  // Command processor
  // ===========================================================================
  tmg_cmd #(
      .HAS_UCI(1)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .hp_base          (hp_base),
      .np_base          (np_base),
      .cq_base          (cq_base),
      .hp_size          (hp_size),
      .np_size          (np_size),
      .cq_size          (cq_size),
      .hp_pi            (hp_pi),
      .np_pi            (np_pi),
      .cq_ci            (cq_ci),
      .hp_enable        (hp_enable),
      .np_enable        (np_enable),
      .hp_run           (hp_run),
      .np_run           (np_run),
      .hp_setup_ahead   (hp_setup_ahead),
      .hp_abort_pulse   (hp_abort_pulse),
      .np_abort_pulse   (np_abort_pulse),
      .hp_setup_pulse   (hp_setup_pulse),
      .np_setup_pulse   (np_setup_pulse),
      .cq_setup_pulse   (cq_setup_pulse),
      .hp_ci            (hp_ci),
      .np_ci            (np_ci),
      .cq_pi            (cq_pi),
      .hp_busy          (hp_busy),
      .np_busy          (np_busy),
      .hp_drained       (hp_drained),
      .np_drained       (np_drained),
      .hp_aborting      (hp_aborting),
      .np_aborting      (np_aborting),
      .halted           (halted),
      .fatal            (fatal),
      .cq_full          (cq_full),
      .event_pulse      (cmd_event_pulse),
      .desc_rd_req_valid(desc_rd_req_valid),
      .desc_rd_req_ready(desc_rd_req_ready),
      .desc_rd_req_addr (desc_rd_req_addr),
      .desc_rd_req_bytes(desc_rd_req_bytes),
      .desc_rd_stop     (desc_rd_stop),
      .desc_rd_withdrawn(desc_rd_withdrawn),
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
      .uci_ready        (uci_job_ready),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_data         (res_data),
      .abort_hp         (abort_hp),
      .abort_np         (abort_np),
      .cache_ecc_valid         (cache_ecc_valid),
      .cache_ecc_uncorrectable (cache_ecc_uncorrectable),
      .cache_ecc_entry         (cache_ecc_entry),
      .cache_ecc_syndrome      (cache_ecc_syndrome),
      .internal_err_pulse      (cmd_internal_err_pulse),
      .cache_inject_arm        (cache_inject_arm),
      .inject_double           (inject_double),
      .inject_bit0             (inject_bit0),
      .inject_bit1             (inject_bit1),
      .cache_inject_taken_pulse(cache_inject_taken_pulse)
  );

  // ===========================================================================
  // DMA client map
  // ===========================================================================
  // Read clients in priority order: high-priority descriptors, LLRs, normal
  // descriptors, UCI payloads.
  assign rd_req_valid = {pay_rd_req_valid, desc_rd_req_valid[1], llr_rd_req_valid, desc_rd_req_valid[0]};
  assign rd_req_addr  = {pay_rd_req_addr, desc_rd_req_addr[2*ADDR_W-1:ADDR_W], llr_rd_req_addr,
                         desc_rd_req_addr[ADDR_W-1:0]};
  assign rd_req_bytes = {pay_rd_req_bytes, desc_rd_req_bytes[2*BYTES_W-1:BYTES_W], llr_rd_req_bytes,
                         desc_rd_req_bytes[BYTES_W-1:0]};
  assign rd_rsp_ready = {pay_rd_rsp_ready, desc_rd_rsp_ready[1], llr_rd_rsp_ready, desc_rd_rsp_ready[0]};
  assign rd_stop      = {1'b0, desc_rd_stop[1], 1'b0, desc_rd_stop[0]};

  assign pay_rd_req_ready = rd_req_ready[RD_CLIENT_PAYLOAD];
  assign pay_rd_rsp_valid = rd_rsp_valid[RD_CLIENT_PAYLOAD];
  assign pay_rd_rsp_data  = rd_rsp_data[RD_CLIENT_PAYLOAD*AXI_DATA_W+:AXI_DATA_W];
  assign pay_rd_rsp_last  = rd_rsp_last[RD_CLIENT_PAYLOAD];
  assign pay_rd_rsp_err   = rd_rsp_err[RD_CLIENT_PAYLOAD*2+:2];

  assign desc_rd_req_ready = {rd_req_ready[RD_CLIENT_NP_DESC], rd_req_ready[RD_CLIENT_HP_DESC]};
  assign desc_rd_rsp_valid = {rd_rsp_valid[RD_CLIENT_NP_DESC], rd_rsp_valid[RD_CLIENT_HP_DESC]};
  assign desc_rd_rsp_data  = {rd_rsp_data[RD_CLIENT_NP_DESC*AXI_DATA_W+:AXI_DATA_W],
                              rd_rsp_data[RD_CLIENT_HP_DESC*AXI_DATA_W+:AXI_DATA_W]};
  assign desc_rd_rsp_last  = {rd_rsp_last[RD_CLIENT_NP_DESC], rd_rsp_last[RD_CLIENT_HP_DESC]};
  assign desc_rd_rsp_err   = {rd_rsp_err[RD_CLIENT_NP_DESC*2+:2], rd_rsp_err[RD_CLIENT_HP_DESC*2+:2]};
  assign desc_rd_withdrawn = {rd_withdrawn[RD_CLIENT_NP_DESC*2+:2],
                              rd_withdrawn[RD_CLIENT_HP_DESC*2+:2]};
  wire unused_rd_withdrawn = ^{rd_withdrawn[RD_CLIENT_LLR*2+:2],
                               rd_withdrawn[RD_CLIENT_PAYLOAD*2+:2]};

  assign llr_rd_req_ready = rd_req_ready[RD_CLIENT_LLR];
  assign llr_rd_rsp_valid = rd_rsp_valid[RD_CLIENT_LLR];
  assign llr_rd_rsp_data  = rd_rsp_data[RD_CLIENT_LLR*AXI_DATA_W+:AXI_DATA_W];
  assign llr_rd_rsp_last  = rd_rsp_last[RD_CLIENT_LLR];
  assign llr_rd_rsp_err   = rd_rsp_err[RD_CLIENT_LLR*2+:2];

  // Write clients: completion records, UCI output
  assign wr_req_valid = {out_wr_req_valid, rec_wr_req_valid};
  assign wr_req_addr  = {out_wr_req_addr, rec_wr_req_addr};
  assign wr_req_beats = {out_wr_req_beats, 5'd0, rec_wr_req_beats};
  assign wr_dat_valid = {out_wr_dat_valid, rec_wr_dat_valid};
  assign wr_dat_data  = {out_wr_dat_data, rec_wr_dat_data};
  assign wr_dat_strb  = {out_wr_dat_strb, rec_wr_dat_strb};
  assign wr_dat_last  = {out_wr_dat_last, rec_wr_dat_last};

  assign out_wr_req_ready = wr_req_ready[WR_CLIENT_UCI];
  assign out_wr_dat_ready = wr_dat_ready[WR_CLIENT_UCI];
  assign out_wr_rsp_valid = wr_rsp_valid[WR_CLIENT_UCI];
  assign out_wr_rsp_err   = wr_rsp_err[WR_CLIENT_UCI*2+:2];

  assign rec_wr_req_ready = wr_req_ready[WR_CLIENT_RECORD];
  assign rec_wr_dat_ready = wr_dat_ready[WR_CLIENT_RECORD];
  assign rec_wr_rsp_valid = wr_rsp_valid[WR_CLIENT_RECORD];
  assign rec_wr_rsp_err   = wr_rsp_err[WR_CLIENT_RECORD*2+:2];

  // ===========================================================================
  // DMA engine
  // ===========================================================================
  wire [ADDR_W-1:0] axi_awaddr;
  wire [ADDR_W-1:0] axi_araddr;

  assign m_axi_awaddr = axi_awaddr[ADDR_WIDTH-1:0];
  assign m_axi_araddr = axi_araddr[ADDR_WIDTH-1:0];

  tmg_dma #(
      .ADDR_WIDTH(ADDR_W)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_bytes (rd_req_bytes),
      .rd_stop      (rd_stop),
      .rd_withdrawn (rd_withdrawn),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp_data  (rd_rsp_data),
      .rd_rsp_last  (rd_rsp_last),
      .rd_rsp_err   (rd_rsp_err),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_req_addr),
      .wr_req_beats (wr_req_beats),
      .wr_dat_valid (wr_dat_valid),
      .wr_dat_ready (wr_dat_ready),
      .wr_dat_data  (wr_dat_data),
      .wr_dat_strb  (wr_dat_strb),
      .wr_dat_last  (wr_dat_last),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_err   (wr_rsp_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .idle         ()
  );

  // ===========================================================================
  // Job split and result merge
  // ===========================================================================
  // UCI jobs go to the encoder, decode jobs to the scheduler; results of the
  // two meet in a round-robin arbiter before the reorder buffers.
  assign job_to_uci      = (job_data[J_TYPE_LSB+:4] == JOB_UCI);
  assign sched_job_valid = job_valid && !job_to_uci;
  assign uci_job_valid   = job_valid && job_to_uci;
  assign job_ready       = job_to_uci ? uci_job_ready : sched_job_ready;

  tmg_stream_arb #(
      .WIDTH(RESULT_W)
  ) u_res_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid({uci_res_valid, sched_res_valid}),
      .s_ready({uci_res_ready, sched_res_ready}),
      .s_data ({uci_res_data, sched_res_data}),
      .m_valid(res_valid),
      .m_ready(res_ready),
      .m_data (res_data)
  );

  // ===========================================================================
  // UCI encoder
  // ===========================================================================
  tmg_uci_enc u_uci_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (uci_job_valid),
      .job_ready        (uci_job_ready),
      .job_data         (job_data),
      .res_valid        (uci_res_valid),
      .res_ready        (uci_res_ready),
      .res_data         (uci_res_data),
      .abort_np         (abort_np),
      .wdog_limit       (wdog_uci),
      .wdog_pulse       (uci_wdog_pulse),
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
      .busy             ()
  );

  // ===========================================================================
  // Blind-search scheduler
  // ===========================================================================
  tmg_bsched u_bsched (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (sched_job_valid),
      .job_ready         (sched_job_ready),
      .job_data          (job_data),
      .res_valid         (sched_res_valid),
      .res_ready         (sched_res_ready),
      .res_data          (sched_res_data),
      .abort_hp          (abort_hp),
      .abort_np          (abort_np),
      .rr_start_valid    (rr_start_valid),
      .rr_start_ready    (rr_start_ready),
      .rr_start_slot     (rr_start_slot),
      .rr_start_in_addr  (rr_start_in_addr),
      .rr_start_link     (rr_start_link),
      .rr_start_link_addr(rr_start_link_addr),
      .rr_start_e        (rr_start_e),
      .rr_start_log2n    (rr_start_log2n),
      .rr_start_k        (rr_start_k),
      .rr_start_quant    (rr_start_quant),
      .rr_done_valid     (rr_done_valid),
      .rr_done_ready     (rr_done_ready),
      .rr_done_slot      (rr_done_slot),
      .rr_done_err       (rr_done_err),
      .rr_done_all_zero  (rr_done_all_zero),
      .rr_done_q_shift   (rr_done_q_shift),
      .cc_req_valid      (cc_req_valid),
      .cc_req_ready      (cc_req_ready),
      .cc_req_target     (cc_req_target),
      .cc_req_type       (cc_req_type),
      .cc_req_log2n      (cc_req_log2n),
      .cc_req_k          (cc_req_k),
      .cc_req_e          (cc_req_e),
      .cc_done_pulse     (cc_done_pulse),
      .scl_enable        (scl_enable),
      .scl_next_free     (scl_next_free),
      .scl_next_discard_pulse(scl_next_discard_pulse),
      .scl_job_valid     (scl_job_valid),
      .scl_job_ready     (scl_job_ready),
      .scl_job_slot      (scl_job_slot),
      .scl_job_list_log2 (scl_job_list_log2),
      .scl_job_log2n     (scl_job_log2n),
      .scl_job_k         (scl_job_k),
      .scl_job_type      (scl_job_type),
      .scl_job_rnti_cnt  (scl_job_rnti_cnt),
      .scl_job_rnti      (scl_job_rnti),
      .scl_res_valid     (scl_res_valid),
      .scl_res_ready     (scl_res_ready),
      .scl_res_status    (scl_res_status),
      .scl_res_found     (scl_res_found),
      .scl_res_rnti_idx  (scl_res_rnti_idx),
      .scl_res_metric    (scl_res_metric),
      .scl_res_payload   (scl_res_payload),
      .scl_abort_pulse   (scl_abort_pulse),
      .wdog_scl          (wdog_scl),
      .scl_wdog_pulse    (scl_wdog_pulse),
      .bp_next_free      (bp_next_free),
      .bp_next_discard_pulse(bp_next_discard_pulse),
      .bp_job_valid      (bp_job_valid),
      .bp_job_ready      (bp_job_ready),
      .bp_job_slot       (bp_job_slot),
      .bp_job_log2n      (bp_job_log2n),
      .bp_job_k          (bp_job_k),
      .bp_job_type       (bp_job_type),
      .bp_job_rnti_cnt   (bp_job_rnti_cnt),
      .bp_job_rnti       (bp_job_rnti),
      .bp_job_term       (bp_job_term),
      .bp_job_iter_cap   (bp_job_iter_cap),
      .bp_job_scale      (bp_job_scale),
      .bp_job_e          (bp_job_e),
      .bp_job_list       (bp_job_list),
      .bp_job_attempt    (bp_job_attempt),
      .bp_res_valid      (bp_res_valid),
      .bp_res_ready      (bp_res_ready),
      .bp_res_status     (bp_res_status),
      .bp_res_found      (bp_res_found),
      .bp_res_rnti_idx   (bp_res_rnti_idx),
      .bp_res_iters      (bp_res_iters),
      .bp_res_class      (bp_res_class),
      .bp_res_payload    (bp_res_payload),
      .bp_res_extra      (bp_res_extra),
      .bp_abort_pulse    (bp_abort_pulse)
  );

  // ===========================================================================
  // Rate recovery
  // ===========================================================================
  tmg_ratercv u_ratercv (
      .clk               (clk),
      .rst_n             (rst_n),
      .quant_m           (quant_m),
      .rr_start_valid    (rr_start_valid),
      .rr_start_ready    (rr_start_ready),
      .rr_start_slot     (rr_start_slot),
      .rr_start_in_addr  (rr_start_in_addr),
      .rr_start_link     (rr_start_link),
      .rr_start_link_addr(rr_start_link_addr),
      .rr_start_e        (rr_start_e),
      .rr_start_log2n    (rr_start_log2n),
      .rr_start_k        (rr_start_k),
      .rr_start_quant    (rr_start_quant),
      .rr_done_valid     (rr_done_valid),
      .rr_done_ready     (rr_done_ready),
      .rr_done_slot      (rr_done_slot),
      .rr_done_err       (rr_done_err),
      .rr_done_all_zero  (rr_done_all_zero),
      .rr_done_q_shift   (rr_done_q_shift),
      .llr_rd_req_valid  (llr_rd_req_valid),
      .llr_rd_req_ready  (llr_rd_req_ready),
      .llr_rd_req_addr   (llr_rd_req_addr),
      .llr_rd_req_bytes  (llr_rd_req_bytes),
      .llr_rd_rsp_valid  (llr_rd_rsp_valid),
      .llr_rd_rsp_ready  (llr_rd_rsp_ready),
      .llr_rd_rsp_data   (llr_rd_rsp_data),
      .llr_rd_rsp_last   (llr_rd_rsp_last),
      .llr_rd_rsp_err    (llr_rd_rsp_err),
      .st_wr_valid       (st_wr_valid),
      .st_wr_ready       (st_wr_ready),
      .st_wr_slot        (st_wr_slot),
      .st_wr_row         (st_wr_row),
      .st_wr_data        (st_wr_data)
  );

  // ===========================================================================
  // Channel LLR store
  // ===========================================================================

  tmg_llr_store u_llr_store (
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
      .ld_rsp_data            (ld_rsp_data),
      .ld_rsp_corrected       (ld_rsp_corrected),
      .ld_rsp_uncorrectable   (ld_rsp_uncorrectable),
      .ecc_event_valid        (ecc_event_valid),
      .ecc_event_loader       (ecc_event_loader),
      .ecc_event_uncorrectable(ecc_event_uncorrectable),
      .ecc_event_addr         (ecc_event_addr),
      .ecc_event_syndrome     (ecc_event_syndrome),
      .inject_arm             (store_inject_arm),
      .inject_double          (inject_double),
      .inject_bit0            (inject_bit0),
      .inject_bit1            (inject_bit1),
      .inject_taken_pulse     (store_inject_taken_pulse)
  );

  // ===========================================================================
  // Code construction
  // ===========================================================================
  tmg_codecon u_codecon (
      .clk          (clk),
      .rst_n        (rst_n),
      .cc_req_valid (cc_req_valid),
      .cc_req_ready (cc_req_ready),
      .cc_req_target(cc_req_target),
      .cc_req_type  (cc_req_type),
      .cc_req_log2n (cc_req_log2n),
      .cc_req_k     (cc_req_k),
      .cc_req_e     (cc_req_e),
      .uci_cc_req_valid (uci_cc_req_valid),
      .uci_cc_req_ready (uci_cc_req_ready),
      .uci_cc_req_log2n (uci_cc_req_log2n),
      .uci_cc_req_k     (uci_cc_req_k),
      .uci_cc_req_e     (uci_cc_req_e),
      .uci_cc_req_npc   (uci_cc_req_npc),
      .uci_cc_done_pulse(uci_cc_done_pulse),
      .tbl_valid    (tbl_valid),
      .tbl_target   (tbl_target),
      .tbl_sel      (tbl_sel),
      .tbl_addr     (tbl_addr),
      .tbl_data     (tbl_data),
      .cc_done_pulse(cc_done_pulse)
  );

  // ===========================================================================
  // BP engine
  // ===========================================================================
  // The iteration trace serves the unit testbench only.
  tmg_bp u_bp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tbl_valid           (tbl_valid & (tbl_target == CC_TARGET_BP)),
      .tbl_sel             (tbl_sel),
      .tbl_addr            (tbl_addr),
      .tbl_data            (tbl_data),
      .next_free           (bp_next_free),
      .next_discard_pulse  (bp_next_discard_pulse),
      .job_valid           (bp_job_valid),
      .job_ready           (bp_job_ready),
      .job_slot            (bp_job_slot),
      .job_log2n           (bp_job_log2n),
      .job_k               (bp_job_k),
      .job_type            (bp_job_type),
      .job_rnti_cnt        (bp_job_rnti_cnt),
      .job_rnti            (bp_job_rnti),
      .job_term            (bp_job_term),
      .job_iter_cap        (bp_job_iter_cap),
      .job_scale           (bp_job_scale),
      .job_e               (bp_job_e),
      .job_list            (bp_job_list),
      .job_attempt         (bp_job_attempt),
      .cfg_shift           (bp_shift),
      .cfg_stable          (bp_stable),
      .cfg_osc             (bp_osc),
      .cfg_noprog          (bp_noprog),
      .cfg_amp             (bp_amp),
      .cfg_seed            (bp_seed),
      .cfg_gate_flips      (bp_gate_flips),
      .cfg_gate_conv       (bp_gate_conv),
      .cfg_gate_osc        (bp_gate_osc),
      .cfg_wdog            (wdog_bp),
      .ld_req_valid        (ld_req_valid[LOADER_BP]),
      .ld_req_ready        (ld_req_ready[LOADER_BP]),
      .ld_req_slot         (ld_req_slot[LOADER_BP*SLOT_W+:SLOT_W]),
      .ld_req_row          (ld_req_row[LOADER_BP*ROW_W+:ROW_W]),
      .ld_rsp_valid        (ld_rsp_valid[LOADER_BP]),
      .ld_rsp_data         (ld_rsp_data[LOADER_BP*ROW_DATA_W+:ROW_DATA_W]),
      .ld_rsp_corrected    (ld_rsp_corrected[LOADER_BP]),
      .ld_rsp_uncorrectable(ld_rsp_uncorrectable[LOADER_BP]),
      .res_valid           (bp_res_valid),
      .res_ready           (bp_res_ready),
      .res_status          (bp_res_status),
      .res_found           (bp_res_found),
      .res_rnti_idx        (bp_res_rnti_idx),
      .res_iters           (bp_res_iters),
      .res_class           (bp_res_class),
      .res_payload         (bp_res_payload),
      .res_extra           (bp_res_extra),
      .abort_pulse         (bp_abort_pulse),
      .internal_err_pulse  (bp_internal_err_pulse),
      .wdog_pulse          (bp_wdog_pulse),
      .busy                (),
      .trace_valid         (),
      .trace_iter          (),
      .trace_u             (),
      .trace_x             (),
      .trace_flips         (),
      .trace_g_pass        (),
      .trace_crc_pass      (),
      .trace_attempt       ()
  );

  // ===========================================================================
  // SCL engine 0
  // ===========================================================================
  tmg_scl u_scl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tbl_valid           (tbl_valid & (tbl_target == CC_TARGET_SCL)),
      .tbl_sel             (tbl_sel),
      .tbl_addr            (tbl_addr),
      .tbl_data            (tbl_data),
      .next_free           (scl_next_free[0]),
      .next_discard_pulse  (scl_next_discard_pulse[0]),
      .job_valid           (scl_job_valid[0]),
      .job_ready           (scl_job_ready[0]),
      .job_slot            (scl_job_slot[0+:SLOT_W]),
      .job_list_log2       (scl_job_list_log2[0+:LIST_LOG2_W]),
      .job_log2n           (scl_job_log2n[0+:LOG2N_W]),
      .job_k               (scl_job_k[0+:K_W]),
      .job_type            (scl_job_type[0+:4]),
      .job_rnti_cnt        (scl_job_rnti_cnt[0+:3]),
      .job_rnti            (scl_job_rnti[0+:4*RNTI_W]),
      .ld_req_valid        (ld_req_valid[LOADER_SCL]),
      .ld_req_ready        (ld_req_ready[LOADER_SCL]),
      .ld_req_slot         (ld_req_slot[LOADER_SCL*SLOT_W+:SLOT_W]),
      .ld_req_row          (ld_req_row[LOADER_SCL*ROW_W+:ROW_W]),
      .ld_rsp_valid        (ld_rsp_valid[LOADER_SCL]),
      .ld_rsp_data         (ld_rsp_data[LOADER_SCL*ROW_DATA_W+:ROW_DATA_W]),
      .ld_rsp_corrected    (ld_rsp_corrected[LOADER_SCL]),
      .ld_rsp_uncorrectable(ld_rsp_uncorrectable[LOADER_SCL]),
      .res_valid           (scl_res_valid[0]),
      .res_ready           (scl_res_ready[0]),
      .res_status          (scl_res_status[0+:8]),
      .res_found           (scl_res_found[0]),
      .res_rnti_idx        (scl_res_rnti_idx[0+:2]),
      .res_metric          (scl_res_metric[0+:PM_W]),
      .res_payload         (scl_res_payload[0+:PAYLOAD_W]),
      .abort_pulse         (scl_abort_pulse[0]),
      .internal_err_pulse  (scl_internal_err_pulse[0]),
      .busy                ()
  );


  // ===========================================================================
  // SCL engine 1
  // ===========================================================================
  tmg_scl u_scl1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tbl_valid           (tbl_valid & (tbl_target == CC_TARGET_SCL1)),
      .tbl_sel             (tbl_sel),
      .tbl_addr            (tbl_addr),
      .tbl_data            (tbl_data),
      .next_free           (scl_next_free[1]),
      .next_discard_pulse  (scl_next_discard_pulse[1]),
      .job_valid           (scl_job_valid[1]),
      .job_ready           (scl_job_ready[1]),
      .job_slot            (scl_job_slot[1*SLOT_W+:SLOT_W]),
      .job_list_log2       (scl_job_list_log2[1*LIST_LOG2_W+:LIST_LOG2_W]),
      .job_log2n           (scl_job_log2n[1*LOG2N_W+:LOG2N_W]),
      .job_k               (scl_job_k[1*K_W+:K_W]),
      .job_type            (scl_job_type[1*4+:4]),
      .job_rnti_cnt        (scl_job_rnti_cnt[1*3+:3]),
      .job_rnti            (scl_job_rnti[1*4*RNTI_W+:4*RNTI_W]),
      .ld_req_valid        (ld_req_valid[LOADER_SCL1]),
      .ld_req_ready        (ld_req_ready[LOADER_SCL1]),
      .ld_req_slot         (ld_req_slot[LOADER_SCL1*SLOT_W+:SLOT_W]),
      .ld_req_row          (ld_req_row[LOADER_SCL1*ROW_W+:ROW_W]),
      .ld_rsp_valid        (ld_rsp_valid[LOADER_SCL1]),
      .ld_rsp_data         (ld_rsp_data[LOADER_SCL1*ROW_DATA_W+:ROW_DATA_W]),
      .ld_rsp_corrected    (ld_rsp_corrected[LOADER_SCL1]),
      .ld_rsp_uncorrectable(ld_rsp_uncorrectable[LOADER_SCL1]),
      .res_valid           (scl_res_valid[1]),
      .res_ready           (scl_res_ready[1]),
      .res_status          (scl_res_status[1*8+:8]),
      .res_found           (scl_res_found[1]),
      .res_rnti_idx        (scl_res_rnti_idx[1*2+:2]),
      .res_metric          (scl_res_metric[1*PM_W+:PM_W]),
      .res_payload         (scl_res_payload[1*PAYLOAD_W+:PAYLOAD_W]),
      .abort_pulse         (scl_abort_pulse[1]),
      .internal_err_pulse  (scl_internal_err_pulse[1]),
      .busy                ()
  );

endmodule

`default_nettype wire
