// ---------------------------------------------------------------------------
// tmg_cmd.v : command processor, rings to jobs and records
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd (
    clk,
    rst_n,
    hp_base,
    np_base,
    cq_base,
    hp_size,
    np_size,
    cq_size,
    hp_pi,
    np_pi,
    cq_ci,
    hp_enable,
    np_enable,
    hp_run,
    np_run,
    hp_setup_ahead,
    hp_abort_pulse,
    np_abort_pulse,
    hp_setup_pulse,
    np_setup_pulse,
    cq_setup_pulse,
    hp_ci,
    np_ci,
    cq_pi,
    hp_busy,
    np_busy,
    hp_drained,
    np_drained,
    hp_aborting,
    np_aborting,
    halted,
    fatal,
    cq_full,
    event_pulse,
    desc_rd_req_valid,
    desc_rd_req_ready,
    desc_rd_req_addr,
    desc_rd_req_bytes,
    desc_rd_stop,
    desc_rd_withdrawn,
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

  // UCI jobs leave on the job stream for the encoder. A build without one
  // sets HAS_UCI to 0, and its UCI jobs complete as UNSUPPORTED.
  parameter HAS_UCI = 1;
  parameter integer HP_ROB_DEPTH = ROB_HP_DEPTH;
  parameter integer NP_ROB_DEPTH = ROB_NP_DEPTH;
  parameter integer OCC_ENTRIES = OCC_MAX;
  parameter integer CACHE_ENTRIES = CACHE_DEPTH;
  parameter integer SCAN_READS = 4;

  localparam integer WORDS_W = 12 * 32;
  localparam integer VISIBLE_W = 6;
  localparam integer RESULT_DATA_W = RESULT_W - Q_STATUS_LSB;
  localparam integer ROB_HP_ENTRY_W = (HP_ROB_DEPTH > 1) ? $clog2(HP_ROB_DEPTH) : 1;
  localparam integer ROB_NP_ENTRY_W = (NP_ROB_DEPTH > 1) ? $clog2(NP_ROB_DEPTH) : 1;

  // A reorder buffer takes its entry from the low bits of the sequence
  // number, and an occasion indexes the group table and the outcome cache by
  // its position, so other sizes stop the build here.
  localparam integer ROB_LIMIT = 1 << ROB_W;
  localparam HP_ROB_BAD = (HP_ROB_DEPTH < 2) || (HP_ROB_DEPTH > ROB_LIMIT) ||
      ((HP_ROB_DEPTH & (HP_ROB_DEPTH - 1)) != 0);
  localparam NP_ROB_BAD = (NP_ROB_DEPTH < 2) || (NP_ROB_DEPTH > ROB_LIMIT) ||
      ((NP_ROB_DEPTH & (NP_ROB_DEPTH - 1)) != 0);
  localparam OCCASION_BAD = (OCC_ENTRIES < 2) || (OCC_ENTRIES > OCC_MAX) ||
      (CACHE_ENTRIES < OCC_ENTRIES) || (CACHE_ENTRIES > (1 << OCC_W));
  localparam SCAN_BAD = (SCAN_READS < 1) || (SCAN_READS > 7);

  generate
    if (HP_ROB_BAD || NP_ROB_BAD || OCCASION_BAD || SCAN_BAD) begin : g_unsupported_size
      tmg_cmd_size_unsupported u_unsupported ();
    end
  endgenerate

  input wire clk;
  input wire rst_n;

  // Ring set-up and control
  input wire [ADDR_W-1:0] hp_base;
  input wire [ADDR_W-1:0] np_base;
  input wire [ADDR_W-1:0] cq_base;
  input wire [RING_SIZE_W-1:0] hp_size;
  input wire [RING_SIZE_W-1:0] np_size;
  input wire [RING_SIZE_W-1:0] cq_size;
  input wire [RING_IDX_W-1:0] hp_pi;
  input wire [RING_IDX_W-1:0] np_pi;
  input wire [RING_IDX_W-1:0] cq_ci;
  input wire hp_enable;
  input wire np_enable;
  input wire hp_run;
  input wire np_run;
  input wire hp_setup_ahead;
  input wire hp_abort_pulse;
  input wire np_abort_pulse;
  input wire hp_setup_pulse;
  input wire np_setup_pulse;
  input wire cq_setup_pulse;

  // Status and events
  output wire [RING_IDX_W-1:0] hp_ci;
  output wire [RING_IDX_W-1:0] np_ci;
  output wire [RING_IDX_W-1:0] cq_pi;
  output wire hp_busy;
  output wire np_busy;
  output wire hp_drained;
  output wire np_drained;
  output wire hp_aborting;
  output wire np_aborting;
  output wire halted;
  output wire fatal;
  output wire cq_full;
  output wire [IRQ_W-1:0] event_pulse;

  // Descriptor reads, client 0 high priority, client 1 normal
  output wire [1:0] desc_rd_req_valid;
  input wire [1:0] desc_rd_req_ready;
  output wire [2*ADDR_W-1:0] desc_rd_req_addr;
  output wire [2*BYTES_W-1:0] desc_rd_req_bytes;
  output wire [1:0] desc_rd_stop;
  input wire [3:0] desc_rd_withdrawn;
  input wire [1:0] desc_rd_rsp_valid;
  output wire [1:0] desc_rd_rsp_ready;
  input wire [2*AXI_DATA_W-1:0] desc_rd_rsp_data;
  input wire [1:0] desc_rd_rsp_last;
  input wire [3:0] desc_rd_rsp_err;

  // Record writes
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

  // Jobs to the scheduler and their results
  output wire job_valid;
  input wire job_ready;
  output wire [JOB_W-1:0] job_data;
  input wire uci_ready;
  input wire res_valid;
  output wire res_ready;
  input wire [RESULT_W-1:0] res_data;

  // Abort state per ring, held until drained
  output wire abort_hp;
  output wire abort_np;

  // Outcome cache errors and injection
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

  // ===========================================================================
  // Abort and drain
  // ===========================================================================
  // A ring drains once its reorder buffer is empty, which covers reads in
  // flight, descriptors in the checks, jobs at the scheduler and the record
  // being written. The high-priority ring also waits for scan reads. A
  // halted ring never drains, so only reset ends its abort.
  reg  [1:0] aborting_reg;
  reg  [1:0] drained_reg;
  wire [1:0] abort_pulse;
  wire [1:0] ring_aborting;
  wire [1:0] rob_empty;
  wire [1:0] drain_done;
  wire       scan_busy;

  assign abort_pulse   = {np_abort_pulse, hp_abort_pulse};
  assign ring_aborting = aborting_reg | abort_pulse;
  assign drain_done    = aborting_reg & rob_empty & {1'b1, !scan_busy} & ~abort_pulse &
      {2{!halted}};

  always @(posedge clk) begin
    if (!rst_n) begin
      aborting_reg <= 2'b00;
      drained_reg  <= 2'b00;
    end else begin
      aborting_reg <= (aborting_reg & ~drain_done) | abort_pulse;
      drained_reg  <= ((drained_reg & ~abort_pulse) | drain_done) & ~{np_enable, hp_enable};
    end
  end

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================
  // A ring's descriptor fetches and scan reads stop while it does not run or
  // the block is halted. Abort, set-up and halt also end the scan, while a
  // disable only pauses it, because its occasion start is an accepted job.
  // The inputs are registers, and the run bit and the set-up flag rise in
  // the access phase of the write that stops the ring, so no read of the
  // ring reaches the AR register at the edge where the stop takes effect.
  // The shared high-priority client withdraws the reads that it holds while
  // the stop is high, the scan's among them. The scan drops its raised
  // request then too, so that it issues its reads again in ring order once
  // the ring runs.
  wire [             1:0] ring_stop;
  wire                    scan_stop;
  wire                    hp_client_stop;
  wire [             1:0] rob_free;
  wire [             1:0] rob_reserve;
  wire [             3:0] rob_cancel;
  wire [             1:0] hp_fetch_withdrawn;
  wire [             1:0] rob_accept;
  wire [     2*ROB_W-1:0] rob_accept_entry;
  wire [             1:0] fetched_valid;
  wire [             1:0] fetched_ready;
  wire [   2*WORDS_W-1:0] fetched_words;
  wire [             3:0] fetched_err;
  wire [     2*ROB_W-1:0] fetched_entry;
  wire [2*RING_IDX_W-1:0] fetched_index;
  wire [ 2*VISIBLE_W-1:0] fetched_visible;
  wire                    hp_fetch_req_valid;
  wire                    hp_fetch_req_ready;
  wire [      ADDR_W-1:0] hp_fetch_req_addr;
  wire [     BYTES_W-1:0] hp_fetch_req_bytes;
  wire                    hp_fetch_rsp_valid;
  wire                    hp_fetch_rsp_ready;
  wire                    admit_start_taken;
  wire                    admit_start_stale;

  assign ring_stop = {!np_run || halted, !hp_run || halted};
  assign scan_stop = ring_aborting[0] || hp_setup_ahead || hp_setup_pulse || halted;
  assign hp_client_stop = ring_stop[0] || scan_stop;
  assign desc_rd_stop = {ring_stop[1], hp_client_stop};

  tmg_cmd_fetch #(
      .ENTRIES    (HP_ROB_DEPTH),
      .HOLD_STARTS(1)
  ) u_fetch_hp (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (hp_enable),
      .aborting        (ring_aborting[0]),
      .halted          (halted),
      .base            (hp_base),
      .size            (hp_size),
      .pi              (hp_pi),
      .setup_pulse     (hp_setup_pulse),
      .stop            (ring_stop[0]),
      .withdrawn       (hp_fetch_withdrawn),
      .ci              (hp_ci),
      .start_taken     (admit_start_taken),
      .start_stale     (admit_start_stale),
      .rob_free        (rob_free[0]),
      .rob_reserve     (rob_reserve[0]),
      .rob_cancel      (rob_cancel[1:0]),
      .rob_accept      (rob_accept[0]),
      .rob_accept_entry(rob_accept_entry[0+:ROB_W]),
      .rd_req_valid    (hp_fetch_req_valid),
      .rd_req_ready    (hp_fetch_req_ready),
      .rd_req_addr     (hp_fetch_req_addr),
      .rd_req_bytes    (hp_fetch_req_bytes),
      .rd_rsp_valid    (hp_fetch_rsp_valid),
      .rd_rsp_ready    (hp_fetch_rsp_ready),
      .rd_rsp_data     (desc_rd_rsp_data[0+:AXI_DATA_W]),
      .rd_rsp_last     (desc_rd_rsp_last[0]),
      .rd_rsp_err      (desc_rd_rsp_err[0+:2]),
      .desc_valid      (fetched_valid[0]),
      .desc_ready      (fetched_ready[0]),
      .desc_words      (fetched_words[0+:WORDS_W]),
      .desc_err        (fetched_err[0+:2]),
      .desc_entry      (fetched_entry[0+:ROB_W]),
      .desc_index      (fetched_index[0+:RING_IDX_W]),
      .desc_visible    (fetched_visible[0+:VISIBLE_W])
  );

  tmg_cmd_fetch #(
      .ENTRIES(NP_ROB_DEPTH)
  ) u_fetch_np (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (np_enable),
      .aborting        (ring_aborting[1]),
      .halted          (halted),
      .base            (np_base),
      .size            (np_size),
      .pi              (np_pi),
      .setup_pulse     (np_setup_pulse),
      .stop            (ring_stop[1]),
      .withdrawn       (desc_rd_withdrawn[3:2]),
      .ci              (np_ci),
      .start_taken     (1'b0),
      .start_stale     (),
      .rob_free        (rob_free[1]),
      .rob_reserve     (rob_reserve[1]),
      .rob_cancel      (rob_cancel[3:2]),
      .rob_accept      (rob_accept[1]),
      .rob_accept_entry(rob_accept_entry[ROB_W+:ROB_W]),
      .rd_req_valid    (desc_rd_req_valid[1]),
      .rd_req_ready    (desc_rd_req_ready[1]),
      .rd_req_addr     (desc_rd_req_addr[ADDR_W+:ADDR_W]),
      .rd_req_bytes    (desc_rd_req_bytes[BYTES_W+:BYTES_W]),
      .rd_rsp_valid    (desc_rd_rsp_valid[1]),
      .rd_rsp_ready    (desc_rd_rsp_ready[1]),
      .rd_rsp_data     (desc_rd_rsp_data[AXI_DATA_W+:AXI_DATA_W]),
      .rd_rsp_last     (desc_rd_rsp_last[1]),
      .rd_rsp_err      (desc_rd_rsp_err[2+:2]),
      .desc_valid      (fetched_valid[1]),
      .desc_ready      (fetched_ready[1]),
      .desc_words      (fetched_words[WORDS_W+:WORDS_W]),
      .desc_err        (fetched_err[2+:2]),
      .desc_entry      (fetched_entry[ROB_W+:ROB_W]),
      .desc_index      (fetched_index[RING_IDX_W+:RING_IDX_W]),
      .desc_visible    (fetched_visible[VISIBLE_W+:VISIBLE_W])
  );

  // ===========================================================================
  // Occasion scan
  // ===========================================================================
  // The scan shares the high-priority read client with the fetch and builds
  // the group table. Abort and ring set-up end it.
  localparam integer UNION_W = RNTI_MAX * RNTI_W;

  wire                  occasion_cancel;
  wire                  scan_start_valid;
  wire [RING_IDX_W-1:0] scan_start_index;
  wire [     OCC_W-1:0] scan_start_count;
  wire                  scan_done_pulse;
  wire [     OCC_W-1:0] lookup_position;
  wire [           1:0] lookup_role;
  wire [     OCC_W-1:0] lookup_leader;
  wire [     OCC_W-1:0] lookup_group;
  wire [   UNION_W-1:0] lookup_rntis;
  wire [           2:0] lookup_rnti_count;

  assign occasion_cancel = ring_aborting[0] || hp_setup_pulse;

  tmg_cmd_scan #(
      .FETCH_READS(HP_ROB_DEPTH),
      .CREDITS    (SCAN_READS),
      .OCC_ENTRIES(OCC_ENTRIES)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .base             (hp_base),
      .size             (hp_size),
      .cancel           (occasion_cancel),
      .start_valid      (scan_start_valid),
      .start_index      (scan_start_index),
      .start_count      (scan_start_count),
      .done_pulse       (scan_done_pulse),
      .busy             (scan_busy),
      .lookup_position  (lookup_position),
      .lookup_role      (lookup_role),
      .lookup_leader    (lookup_leader),
      .lookup_group     (lookup_group),
      .lookup_rntis     (lookup_rntis),
      .lookup_rnti_count(lookup_rnti_count),
      .fetch_req_valid  (hp_fetch_req_valid),
      .fetch_req_ready  (hp_fetch_req_ready),
      .fetch_req_addr   (hp_fetch_req_addr),
      .fetch_req_bytes  (hp_fetch_req_bytes),
      .fetch_rsp_valid  (hp_fetch_rsp_valid),
      .fetch_rsp_ready  (hp_fetch_rsp_ready),
      .fetch_withdrawn  (hp_fetch_withdrawn),
      .stop             (hp_client_stop),
      .withdrawn        (desc_rd_withdrawn[1:0]),
      .rd_req_valid     (desc_rd_req_valid[0]),
      .rd_req_ready     (desc_rd_req_ready[0]),
      .rd_req_addr      (desc_rd_req_addr[0+:ADDR_W]),
      .rd_req_bytes     (desc_rd_req_bytes[0+:BYTES_W]),
      .rd_rsp_valid     (desc_rd_rsp_valid[0]),
      .rd_rsp_ready     (desc_rd_rsp_ready[0]),
      .rd_rsp_data      (desc_rd_rsp_data[0+:AXI_DATA_W]),
      .rd_rsp_last      (desc_rd_rsp_last[0]),
      .rd_rsp_err       (desc_rd_rsp_err[0+:2])
  );

  // ===========================================================================
  // Field checks
  // ===========================================================================
  wire                  checked_valid;
  wire                  checked_ready;
  wire                  checked_ring;
  wire [     ROB_W-1:0] checked_entry;
  wire [     TAG_W-1:0] checked_tag;
  wire [R_STATUS_W-1:0] checked_status;
  wire                  checked_job;
  wire [     JOB_W-1:0] checked_job_data;
  reg                   np_job_valid_reg;

  tmg_cmd_check #(
      .HAS_UCI    (HAS_UCI),
      .OCC_ENTRIES(OCC_ENTRIES)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .hp_valid    (fetched_valid[0]),
      .hp_ready    (fetched_ready[0]),
      .hp_words    (fetched_words[0+:WORDS_W]),
      .hp_err      (fetched_err[0+:2]),
      .hp_entry    (fetched_entry[0+:ROB_W]),
      .hp_index    (fetched_index[0+:RING_IDX_W]),
      .hp_visible  (fetched_visible[0+:VISIBLE_W]),
      .np_valid    (fetched_valid[1]),
      .np_ready    (fetched_ready[1]),
      .np_words    (fetched_words[WORDS_W+:WORDS_W]),
      .np_err      (fetched_err[2+:2]),
      .np_entry    (fetched_entry[ROB_W+:ROB_W]),
      .np_index    (fetched_index[RING_IDX_W+:RING_IDX_W]),
      .np_visible  (fetched_visible[VISIBLE_W+:VISIBLE_W]),
      .np_full     (np_job_valid_reg),
      .out_valid   (checked_valid),
      .out_ready   (checked_ready),
      .out_ring    (checked_ring),
      .out_entry   (checked_entry),
      .out_tag     (checked_tag),
      .out_status  (checked_status),
      .out_job     (checked_job),
      .out_job_data(checked_job_data)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // The abort decision is taken when a checked descriptor leaves the checks.
  // Only a job is aborted there; a rejected descriptor keeps its own status.
  // A job already offered to the scheduler stays offered, and its result is
  // dropped in favour of ABORTED. High-priority descriptors always enter
  // their reorder buffer and are sent later by the admission, in ring order,
  // so scan reads behind them on the read client always drain. The
  // admission's queue has room for every reserved entry and refuses only in
  // the first cycle after reset, before any descriptor can reach the checks.
  // A normal-ring job waits in its own slot. A UCI job leaves it only while
  // the encoder is idle, so it never holds the job bus against the admission.
  reg  [     JOB_W-1:0] np_job_data_reg;
  reg                   job_valid_reg;
  reg  [     JOB_W-1:0] job_data_reg;
  wire                  dispatch_local;
  wire                  dispatch;
  wire [R_STATUS_W-1:0] dispatch_status;
  wire                  job_free;
  wire                  np_load;
  wire                  np_job_uci;
  wire                  bus_job_uci;
  wire                  np_offer;
  wire                  np_send;
  wire                  admit_dispatch_ready;
  wire                  admit_send_valid;
  wire                  admit_send_ready;
  wire [     JOB_W-1:0] admit_send_data;

  assign dispatch_local = !checked_job || ring_aborting[checked_ring];
  assign job_free = !job_valid_reg || job_ready;
  assign checked_ready = (checked_ring == RING_HP) ? admit_dispatch_ready :
      (dispatch_local || !np_job_valid_reg);
  assign dispatch = checked_valid && checked_ready;
  assign dispatch_status = (checked_job && ring_aborting[checked_ring]) ? ST_ABORTED :
      checked_status;
  assign np_load = dispatch && (checked_ring == RING_NP) && !dispatch_local;
  assign np_job_uci = (np_job_data_reg[J_TYPE_LSB+:4] == JOB_UCI);
  assign bus_job_uci = job_valid_reg && (job_data_reg[J_TYPE_LSB+:4] == JOB_UCI);
  // The encoder is still ready in the cycle it takes a UCI job, so a second
  // one waits until that job has left the bus.
  assign np_offer = np_job_valid_reg && (!np_job_uci || (uci_ready && !bus_job_uci));
  assign np_send = np_offer && job_free;
  assign admit_send_ready = job_free && !np_offer;

  // Normal-ring slot
  always @(posedge clk) begin
    if (!rst_n) begin
      np_job_valid_reg <= 1'b0;
    end else if (np_load) begin
      np_job_valid_reg <= 1'b1;
    end else if (np_send) begin
      np_job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (np_load) begin
      np_job_data_reg <= checked_job_data;
    end
  end

  // Job bus
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
    end else if (np_send || (admit_send_valid && admit_send_ready)) begin
      job_valid_reg <= 1'b1;
    end else if (job_ready) begin
      job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (np_send) begin
      job_data_reg <= np_job_data_reg;
    end else if (admit_send_valid && admit_send_ready) begin
      job_data_reg <= admit_send_data;
    end
  end

  // ===========================================================================
  // Reorder buffers
  // ===========================================================================
  wire [                1:0] rob_busy;
  wire [                1:0] head_valid;
  wire [        2*SEQ_W-1:0] head_seq;
  wire [        2*TAG_W-1:0] head_tag;
  wire [   2*R_STATUS_W-1:0] head_status;
  wire [                1:0] head_use_result;
  wire [2*RESULT_DATA_W-1:0] head_result;
  wire [                1:0] retire;
  wire                       result_ring;
  wire                       rob_hp_head_valid;
  wire [ ROB_HP_ENTRY_W-1:0] rob_hp_head_index;
  wire [     R_STATUS_W-1:0] rob_hp_head_status;
  wire                       rob_hp_head_use_result;
  wire [  RESULT_DATA_W-1:0] rob_hp_head_result;
  wire [  RESULT_DATA_W-1:0] np_head_result;
  wire                       release_valid;
  wire [ ROB_HP_ENTRY_W-1:0] release_entry;
  wire                       release_abort;
  wire                       resend_valid;
  wire [ ROB_HP_ENTRY_W-1:0] resend_entry;
  wire [ ROB_NP_ENTRY_W-1:0] unused_np_head_index;

  assign result_ring = res_data[Q_RING_LSB];

  tmg_cmd_rob #(
      .DEPTH(HP_ROB_DEPTH)
  ) u_rob_hp (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (rob_reserve[0]),
      .cancel         (rob_cancel[1:0]),
      .free           (rob_free[0]),
      .empty          (rob_empty[0]),
      .accept         (rob_accept[0]),
      .accept_entry   (rob_accept_entry[0+:ROB_W]),
      .busy           (rob_busy[0]),
      .dispatch       (dispatch && checked_ring == RING_HP),
      .dispatch_entry (checked_entry),
      .dispatch_wait  (!dispatch_local),
      .dispatch_tag   (checked_tag),
      .dispatch_status(dispatch_status),
      .abort_pulse    (abort_pulse[0]),
      .release_valid  (release_valid),
      .release_entry  (release_entry),
      .release_abort  (release_abort),
      .resend_valid   (resend_valid),
      .resend_entry   (resend_entry),
      .result_valid   (res_valid && result_ring == RING_HP),
      .result_entry   (res_data[Q_ROB_LSB+:ROB_W]),
      .result_data    (res_data[RESULT_W-1:Q_STATUS_LSB]),
      .head_valid     (rob_hp_head_valid),
      .head_index     (rob_hp_head_index),
      .head_seq       (head_seq[0+:SEQ_W]),
      .head_tag       (head_tag[0+:TAG_W]),
      .head_status    (rob_hp_head_status),
      .head_use_result(rob_hp_head_use_result),
      .head_result    (rob_hp_head_result),
      .retire         (retire[0])
  );

  tmg_cmd_rob #(
      .DEPTH(NP_ROB_DEPTH)
  ) u_rob_np (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (rob_reserve[1]),
      .cancel         (rob_cancel[3:2]),
      .free           (rob_free[1]),
      .empty          (rob_empty[1]),
      .accept         (rob_accept[1]),
      .accept_entry   (rob_accept_entry[ROB_W+:ROB_W]),
      .busy           (rob_busy[1]),
      .dispatch       (dispatch && checked_ring == RING_NP),
      .dispatch_entry (checked_entry),
      .dispatch_wait  (!dispatch_local),
      .dispatch_tag   (checked_tag),
      .dispatch_status(dispatch_status),
      .abort_pulse    (abort_pulse[1]),
      .release_valid  (1'b0),
      .release_entry  ({ROB_NP_ENTRY_W{1'b0}}),
      .release_abort  (1'b0),
      .resend_valid   (1'b0),
      .resend_entry   ({ROB_NP_ENTRY_W{1'b0}}),
      .result_valid   (res_valid && result_ring == RING_NP),
      .result_entry   (res_data[Q_ROB_LSB+:ROB_W]),
      .result_data    (res_data[RESULT_W-1:Q_STATUS_LSB]),
      .head_valid     (head_valid[1]),
      .head_index     (unused_np_head_index),
      .head_seq       (head_seq[SEQ_W+:SEQ_W]),
      .head_tag       (head_tag[TAG_W+:TAG_W]),
      .head_status    (head_status[R_STATUS_W+:R_STATUS_W]),
      .head_use_result(head_use_result[1]),
      .head_result    (np_head_result),
      .retire         (retire[1])
  );

  // Group fields belong to the command processor, so a normal job's result
  // carries none
  localparam integer RS_FOLLOWER = Q_FOLLOWER_LSB - Q_STATUS_LSB;
  localparam integer RS_LEADER = Q_LEADER_LSB - Q_STATUS_LSB;

  assign head_result[RESULT_DATA_W+:RESULT_DATA_W] = np_head_result &
      ~({{(RESULT_DATA_W - 1) {1'b0}}, 1'b1} << RS_FOLLOWER) &
      ~({{(RESULT_DATA_W - RING_IDX_W) {1'b0}}, {RING_IDX_W{1'b1}}} << RS_LEADER);

  // ===========================================================================
  // Admission and follower completion
  // ===========================================================================
  wire                    cache_clear;
  wire                    cache_wr_valid;
  wire                    cache_wr_ready;
  wire [       OCC_W-1:0] cache_wr_entry;
  wire                    cache_wr_outcome;
  wire                    cache_wr_found;
  wire [      RNTI_W-1:0] cache_wr_rnti;
  wire [  R_ENGINE_W-1:0] cache_wr_engine;
  wire [   BP_ITER_W-1:0] cache_wr_bp_iters;
  wire [  BP_CLASS_W-1:0] cache_wr_bp_class;
  wire                    cache_wr_retried;
  wire [        PM_W-1:0] cache_wr_metric;
  wire [   BP_LIST_W-1:0] cache_wr_bp_extra;
  wire [   Q_SHIFT_W-1:0] cache_wr_q_shift;
  wire [       A_MAX-1:0] cache_wr_payload;
  wire [             7:0] cache_wr_length;
  wire                    cache_rd_valid;
  wire                    cache_rd_ready;
  wire [       OCC_W-1:0] cache_rd_entry;
  wire                    cache_rd_stored;
  wire [     UNION_W-1:0] cache_rd_rntis;
  wire [             2:0] cache_rd_rnti_count;
  wire [             7:0] cache_rd_length;
  wire                    cache_rd_done_pulse;
  wire                    cache_rd_complete;
  wire                    cache_rd_found;
  wire [      RNTI_W-1:0] cache_rd_rnti;
  wire [R_RNTI_IDX_W-1:0] cache_rd_rnti_idx;
  wire [  R_ENGINE_W-1:0] cache_rd_engine;
  wire [   BP_ITER_W-1:0] cache_rd_bp_iters;
  wire [  BP_CLASS_W-1:0] cache_rd_bp_class;
  wire                    cache_rd_retried;
  wire [        PM_W-1:0] cache_rd_metric;
  wire [   BP_LIST_W-1:0] cache_rd_bp_extra;
  wire [   Q_SHIFT_W-1:0] cache_rd_q_shift;
  wire [       A_MAX-1:0] cache_rd_payload;

  tmg_cmd_admit #(
      .DEPTH(HP_ROB_DEPTH)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .size               (hp_size),
      .aborting           (ring_aborting[0]),
      .cancel             (occasion_cancel),
      .dispatch           (dispatch && checked_ring == RING_HP),
      .dispatch_entry     (checked_entry),
      .dispatch_job       (!dispatch_local),
      .dispatch_job_data  (checked_job_data),
      .dispatch_ready     (admit_dispatch_ready),
      .start_taken        (admit_start_taken),
      .start_stale        (admit_start_stale),
      .scan_start_valid   (scan_start_valid),
      .scan_start_index   (scan_start_index),
      .scan_start_count   (scan_start_count),
      .scan_done_pulse    (scan_done_pulse),
      .scan_busy          (scan_busy),
      .lookup_position    (lookup_position),
      .lookup_role        (lookup_role),
      .lookup_leader      (lookup_leader),
      .lookup_group       (lookup_group),
      .lookup_rntis       (lookup_rntis),
      .lookup_rnti_count  (lookup_rnti_count),
      .send_valid         (admit_send_valid),
      .send_ready         (admit_send_ready),
      .send_data          (admit_send_data),
      .release_valid      (release_valid),
      .release_entry      (release_entry),
      .release_abort      (release_abort),
      .resend_valid       (resend_valid),
      .resend_entry       (resend_entry),
      .rob_head_valid     (rob_hp_head_valid),
      .rob_head_entry     (rob_hp_head_index),
      .rob_head_status    (rob_hp_head_status),
      .rob_head_use_result(rob_hp_head_use_result),
      .rob_head_result    (rob_hp_head_result),
      .head_valid         (head_valid[0]),
      .head_status        (head_status[0+:R_STATUS_W]),
      .head_use_result    (head_use_result[0]),
      .head_result        (head_result[0+:RESULT_DATA_W]),
      .retire             (retire[0]),
      .cache_clear        (cache_clear),
      .cache_wr_valid     (cache_wr_valid),
      .cache_wr_ready     (cache_wr_ready),
      .cache_wr_entry     (cache_wr_entry),
      .cache_wr_outcome   (cache_wr_outcome),
      .cache_wr_found     (cache_wr_found),
      .cache_wr_rnti      (cache_wr_rnti),
      .cache_wr_engine    (cache_wr_engine),
      .cache_wr_bp_iters  (cache_wr_bp_iters),
      .cache_wr_bp_class  (cache_wr_bp_class),
      .cache_wr_retried   (cache_wr_retried),
      .cache_wr_metric    (cache_wr_metric),
      .cache_wr_bp_extra  (cache_wr_bp_extra),
      .cache_wr_q_shift   (cache_wr_q_shift),
      .cache_wr_payload   (cache_wr_payload),
      .cache_wr_length    (cache_wr_length),
      .cache_rd_valid     (cache_rd_valid),
      .cache_rd_ready     (cache_rd_ready),
      .cache_rd_entry     (cache_rd_entry),
      .cache_rd_stored    (cache_rd_stored),
      .cache_rd_rntis     (cache_rd_rntis),
      .cache_rd_rnti_count(cache_rd_rnti_count),
      .cache_rd_length    (cache_rd_length),
      .cache_rd_done_pulse(cache_rd_done_pulse),
      .cache_rd_complete  (cache_rd_complete),
      .cache_rd_found     (cache_rd_found),
      .cache_rd_rnti      (cache_rd_rnti),
      .cache_rd_rnti_idx  (cache_rd_rnti_idx),
      .cache_rd_engine    (cache_rd_engine),
      .cache_rd_bp_iters  (cache_rd_bp_iters),
      .cache_rd_bp_class  (cache_rd_bp_class),
      .cache_rd_retried   (cache_rd_retried),
      .cache_rd_metric    (cache_rd_metric),
      .cache_rd_bp_extra  (cache_rd_bp_extra),
      .cache_rd_q_shift   (cache_rd_q_shift),
      .cache_rd_payload   (cache_rd_payload)
  );

  // ===========================================================================
  // Outcome cache
  // ===========================================================================
  tmg_cmd_cache #(
      .DEPTH(CACHE_ENTRIES)
  ) u_cache (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clear                   (cache_clear),
      .wr_valid                (cache_wr_valid),
      .wr_ready                (cache_wr_ready),
      .wr_entry                (cache_wr_entry),
      .wr_outcome              (cache_wr_outcome),
      .wr_found                (cache_wr_found),
      .wr_rnti                 (cache_wr_rnti),
      .wr_engine               (cache_wr_engine),
      .wr_bp_iters             (cache_wr_bp_iters),
      .wr_bp_class             (cache_wr_bp_class),
      .wr_retried              (cache_wr_retried),
      .wr_metric               (cache_wr_metric),
      .wr_bp_extra             (cache_wr_bp_extra),
      .wr_q_shift              (cache_wr_q_shift),
      .wr_payload              (cache_wr_payload),
      .wr_length               (cache_wr_length),
      .rd_valid                (cache_rd_valid),
      .rd_ready                (cache_rd_ready),
      .rd_entry                (cache_rd_entry),
      .rd_stored               (cache_rd_stored),
      .rd_rntis                (cache_rd_rntis),
      .rd_rnti_count           (cache_rd_rnti_count),
      .rd_length               (cache_rd_length),
      .rd_done_pulse           (cache_rd_done_pulse),
      .rd_complete             (cache_rd_complete),
      .rd_found                (cache_rd_found),
      .rd_rnti                 (cache_rd_rnti),
      .rd_rnti_idx             (cache_rd_rnti_idx),
      .rd_engine               (cache_rd_engine),
      .rd_bp_iters             (cache_rd_bp_iters),
      .rd_bp_class             (cache_rd_bp_class),
      .rd_retried              (cache_rd_retried),
      .rd_metric               (cache_rd_metric),
      .rd_bp_extra             (cache_rd_bp_extra),
      .rd_q_shift              (cache_rd_q_shift),
      .rd_payload              (cache_rd_payload),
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

  // ===========================================================================
  // Completion writer
  // ===========================================================================
  wire record_pulse;
  wire fatal_pulse;

  tmg_cmd_cpl u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .cq_base         (cq_base),
      .cq_size         (cq_size),
      .cq_ci           (cq_ci),
      .cq_setup_pulse  (cq_setup_pulse),
      .cq_pi           (cq_pi),
      .cq_full         (cq_full),
      .halted          (halted),
      .record_pulse    (record_pulse),
      .fatal_pulse     (fatal_pulse),
      .head_valid      (head_valid),
      .head_seq        (head_seq),
      .head_tag        (head_tag),
      .head_status     (head_status),
      .head_use_result (head_use_result),
      .head_result     (head_result),
      .retire          (retire),
      .rec_wr_req_valid(rec_wr_req_valid),
      .rec_wr_req_ready(rec_wr_req_ready),
      .rec_wr_req_addr (rec_wr_req_addr),
      .rec_wr_req_beats(rec_wr_req_beats),
      .rec_wr_dat_valid(rec_wr_dat_valid),
      .rec_wr_dat_ready(rec_wr_dat_ready),
      .rec_wr_dat_data (rec_wr_dat_data),
      .rec_wr_dat_strb (rec_wr_dat_strb),
      .rec_wr_dat_last (rec_wr_dat_last),
      .rec_wr_rsp_valid(rec_wr_rsp_valid),
      .rec_wr_rsp_err  (rec_wr_rsp_err)
  );

  // ===========================================================================
  // Events
  // ===========================================================================
  reg [IRQ_W-1:0] event_reg;
  reg [IRQ_W-1:0] event_next;

  always @(*) begin
    event_next                     = {IRQ_W{1'b0}};
    event_next[IRQ_RECORD_BIT]     = record_pulse;
    event_next[IRQ_HP_DRAINED_BIT] = drain_done[0];
    event_next[IRQ_NP_DRAINED_BIT] = drain_done[1];
    event_next[IRQ_FATAL_BIT]      = fatal_pulse;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= {IRQ_W{1'b0}};
    end else begin
      event_reg <= event_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign event_pulse = event_reg;
  assign hp_busy     = rob_busy[0];
  assign np_busy     = rob_busy[1];
  // Mask the drained bits with the enables, so a STATUS read in the cycle
  // after an enable write already sees them cleared
  assign hp_drained  = drained_reg[0] && !hp_enable;
  assign np_drained  = drained_reg[1] && !np_enable;
  assign hp_aborting = aborting_reg[0];
  assign np_aborting = aborting_reg[1];
  assign fatal       = halted;
  assign abort_hp    = aborting_reg[0];
  assign abort_np    = aborting_reg[1];
  assign job_valid   = job_valid_reg;
  assign job_data    = job_data_reg;
  assign res_ready   = 1'b1;

endmodule

`default_nettype wire
