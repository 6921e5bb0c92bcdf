// ---------------------------------------------------------------------------
// tmg_cmd_chk.sv : handshake and record-order assertions
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_chk #(
    parameter int ADDR_W   = 40,
    parameter int BYTES_W  = 14,
    parameter int JOB_W    = 275,
    parameter int RESULT_W = 215,
    parameter int HP_DEPTH = 16,
    parameter int NP_DEPTH = 4,
    parameter int HP_ENTRY_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] desc_rd_req_valid,
    input logic [           1:0] desc_rd_req_ready,
    input logic [  2*ADDR_W-1:0] desc_rd_req_addr,
    input logic [ 2*BYTES_W-1:0] desc_rd_req_bytes,
    input logic [           1:0] desc_rd_stop,
    input logic [           1:0] fetch_stop,
    input logic [           1:0] fetch_req_valid,
    input logic [           1:0] desc_rd_rsp_valid,
    input logic [           1:0] desc_rd_rsp_ready,
    input logic [         255:0] desc_rd_rsp_data,
    input logic [           1:0] desc_rd_rsp_last,
    input logic [           3:0] desc_rd_rsp_err,
    input logic                  rec_wr_req_valid,
    input logic                  rec_wr_req_ready,
    input logic [    ADDR_W-1:0] rec_wr_req_addr,
    input logic [           4:0] rec_wr_req_beats,
    input logic                  rec_wr_dat_valid,
    input logic                  rec_wr_dat_ready,
    input logic [         127:0] rec_wr_dat_data,
    input logic [          15:0] rec_wr_dat_strb,
    input logic                  rec_wr_dat_last,
    input logic                  rec_wr_rsp_valid,
    input logic [           1:0] rec_wr_rsp_err,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic [     JOB_W-1:0] job_data,
    input logic                  uci_ready,
    input logic                  res_valid,
    input logic                  res_ready,
    input logic [  RESULT_W-1:0] res_data,
    input logic                  hp_drained,
    input logic                  np_drained,
    input logic                  abort_hp,
    input logic                  abort_np,
    input logic [           1:0] fetch_req_take,
    input logic [           3:0] fetch_withdrawn,
    input logic [           1:0] fetch_last_take,
    input logic [           1:0] abort_pulse,
    input logic                  check_valid,
    input logic                  check_ready,
    input logic                  dispatch,
    input logic                  dispatch_ring,
    input logic [           3:0] dispatch_entry,
    input logic [          15:0] dispatch_tag,
    input logic [           7:0] dispatch_check_status,
    input logic                  dispatch_job,
    input logic [          63:0] dispatch_rntis,
    input logic [           2:0] dispatch_rnti_count,
    input logic                  release_valid,
    input logic [HP_ENTRY_W-1:0] release_entry,
    input logic                  release_abort,
    input logic                  resend_valid,
    input logic [HP_ENTRY_W-1:0] resend_entry,
    input logic                  admit_pulse,
    input logic [HP_ENTRY_W-1:0] admit_entry,
    input logic [           9:0] admit_leader,
    input logic                  lookup_done,
    input logic                  lookup_found,
    input logic [           1:0] lookup_rnti_idx,
    input logic [          15:0] lookup_rnti,
    input logic [           1:0] lookup_engine,
    input logic [           5:0] lookup_bp_iters,
    input logic [           2:0] lookup_bp_class,
    input logic                  lookup_retried,
    input logic [           9:0] lookup_metric,
    input logic [         139:0] lookup_payload,
    input logic [           1:0] lookup_bp_extra,
    input logic [           3:0] lookup_q_shift
);

  `TMG_CHK_ARMED(clk, rst_n)

  localparam int J_RING_LSB = 0;
  localparam int J_ROB_LSB = 1;
  localparam int Q_RING_LSB = 0;
  localparam int Q_ROB_LSB = 1;

  // The coverage simulator settles the model at time 0 with random inputs and
  // a clock edge, before the testbench drives reset, so every check is off at
  // time 0.

  // ===========================================================================
  // Stream handshakes
  // ===========================================================================
  // $stable in this loop takes part-selects of the ports only. The
  // coverage simulator keeps one stored copy for a signal declared inside a
  // generate loop and gives every ring the copy of ring 0.
  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    // A stopped ring takes its waiting request back
    a_desc_req_hold :
    assert property (@(posedge clk) disable iff (!chk_armed)
        rst_n && desc_rd_req_valid[ring] && !desc_rd_req_ready[ring] |=> desc_rd_stop[ring] ||
        desc_rd_req_valid[ring] && $stable(
        desc_rd_req_addr[ring*ADDR_W+:ADDR_W]
    ) && $stable(
        desc_rd_req_bytes[ring*BYTES_W+:BYTES_W]
    ));

    a_fetch_stopped :
    assert property (@(posedge clk) disable iff (!chk_armed)
        rst_n && fetch_stop[ring] |-> !fetch_req_valid[ring]);

    // Scan reads of the high-priority ring take words 0 to 7 only
    a_desc_req_size :
    assert property (@(posedge clk) disable iff (!chk_armed)
        rst_n && desc_rd_req_valid[ring] |-> (desc_rd_req_bytes[ring*BYTES_W+:BYTES_W] == BYTES_W'(64) ||
        (ring == 0 && desc_rd_req_bytes[ring*BYTES_W+:BYTES_W] == BYTES_W'(32))) &&
        desc_rd_req_addr[ring*ADDR_W+:6] == 6'd0);

    a_desc_rsp_hold :
    assert property (@(posedge clk) disable iff (!chk_armed)
        rst_n && desc_rd_rsp_valid[ring] && !desc_rd_rsp_ready[ring] |=> desc_rd_rsp_valid[ring] &&
        $stable(
        desc_rd_rsp_data[ring*128+:128]
    ) && $stable(
        desc_rd_rsp_last[ring]
    ) && $stable(
        desc_rd_rsp_err[ring*2+:2]
    ));
  end

  a_rec_req_hold :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_req_valid && !rec_wr_req_ready |=> rec_wr_req_valid && $stable(
      rec_wr_req_addr
  ) && $stable(
      rec_wr_req_beats
  ));

  a_rec_dat_hold :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_dat_valid && !rec_wr_dat_ready |=> rec_wr_dat_valid && $stable(
      rec_wr_dat_data
  ) && $stable(
      rec_wr_dat_strb
  ) && $stable(
      rec_wr_dat_last
  ));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_valid && !job_ready |=> job_valid && $stable(
      job_data
  ));

  a_res_hold :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));

  // ===========================================================================
  // Jobs at the scheduler
  // ===========================================================================
  // One result per job, for an entry that was given out and not yet answered
  logic [1:0][15:0] given_reg;
  logic             job_take;
  logic             res_take;
  logic             job_ring;
  logic [3:0]       job_entry;
  logic             res_ring;
  logic [3:0]       res_entry;

  assign job_take  = job_valid && job_ready;
  assign res_take  = res_valid && res_ready;
  assign job_ring  = job_data[J_RING_LSB];
  assign job_entry = job_data[J_ROB_LSB+:4];
  assign res_ring  = res_data[Q_RING_LSB];
  assign res_entry = res_data[Q_ROB_LSB+:4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_reg <= '0;
    end else begin
      if (res_take) begin
        given_reg[res_ring][res_entry] <= 1'b0;
      end
      if (job_take) begin
        given_reg[job_ring][job_entry] <= 1'b1;
      end
    end
  end

  a_job_entry_free :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_take |-> !given_reg[job_ring][job_entry] || (res_take && res_ring == job_ring &&
      res_entry == job_entry));

  a_job_entry_range :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_valid |-> job_entry < (job_ring ? NP_DEPTH : HP_DEPTH));

  a_result_for_job :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && res_take |-> given_reg[res_ring][res_entry]);

  // Check 11 lets a decode job with extra BP attempts through only with a
  // list of four or more. UCI jobs ignore the BP fields.
  localparam int J_TYPE_LSB = 5;
  localparam int J_LIST_LSB = 38;
  localparam int J_BP_EN_LSB = 40;
  localparam int J_BP_LIST_LSB = 272;
  localparam logic [3:0] TYPE_UCI = 4'd3;

  a_job_bp_list_needs_list :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_valid && job_data[J_TYPE_LSB+:4] != TYPE_UCI && job_data[J_BP_EN_LSB] &&
      job_data[J_BP_LIST_LSB+:2] != 2'd0 |-> job_data[J_LIST_LSB+:2] >= 2'd2);

  localparam int J_QUANT_LSB = 274;
  localparam int Q_Q_SHIFT_LSB = 211;

  a_job_uci_no_quant :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_valid && job_data[J_TYPE_LSB+:4] == TYPE_UCI |-> !job_data[J_QUANT_LSB]);

  // A job sent with QUANT 0 comes back with Q_SHIFT 0
  logic [1:0][15:0] quant_reg;

  always_ff @(posedge clk) begin
    if (job_take) quant_reg[job_ring][job_entry] <= job_data[J_QUANT_LSB];
  end

  a_result_q_shift_mode :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && res_take && !quant_reg[res_ring][res_entry] |-> res_data[Q_Q_SHIFT_LSB+:4] == 4'd0);

  // UCI jobs wait in the normal-ring slot, never on the job bus. The encoder
  // leaves idle only by taking a job, so its ready holds once one is offered.
  a_job_uci_ready :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && job_valid && job_data[J_TYPE_LSB+:4] == TYPE_UCI |-> uci_ready);

  // A normal-ring descriptor never waits at the end of the checks, so the
  // high-priority descriptors behind it keep reaching the admission
  a_check_np_no_wait :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && check_valid && dispatch_ring |-> check_ready);

  // ===========================================================================
  // Record writes
  // ===========================================================================
  // A record is a two-beat body with the old phase, then after the body's
  // response a one-beat rewrite of word 0 with the new phase.
  logic               body_open_reg;
  logic               phase_due_reg;
  logic               phase_open_reg;
  logic [  1:0]       beats_left_reg;
  logic [255:0]       body_reg;
  logic [  1:0][15:0] accepted_reg;
  logic [  1:0][15:0] records_reg;
  logic [  1:0][ 4:0] reads_open_reg;
  logic               req_take;
  logic               dat_take;
  logic               body_rsp_ok;
  logic               phase_rsp_ok;
  logic               record_ring;
  logic [ 15:0]       record_seq;

  assign req_take     = rec_wr_req_valid && rec_wr_req_ready;
  assign dat_take     = rec_wr_dat_valid && rec_wr_dat_ready;
  assign body_rsp_ok  = rec_wr_rsp_valid && body_open_reg && !rec_wr_rsp_err[1];
  assign phase_rsp_ok = rec_wr_rsp_valid && phase_open_reg && !rec_wr_rsp_err[1];
  assign record_ring  = body_reg[1];
  assign record_seq   = body_reg[47:32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      body_open_reg  <= 1'b0;
      phase_due_reg  <= 1'b0;
      phase_open_reg <= 1'b0;
      beats_left_reg <= 2'd0;
      accepted_reg   <= '0;
      records_reg    <= '0;
      reads_open_reg <= '0;
    end else begin
      if (req_take) begin
        beats_left_reg <= rec_wr_req_beats[1:0];
        body_open_reg  <= (rec_wr_req_beats == 5'd2);
        phase_open_reg <= (rec_wr_req_beats == 5'd1);
        if (rec_wr_req_beats == 5'd1) begin
          phase_due_reg <= 1'b0;
        end
      end else if (dat_take) begin
        beats_left_reg <= beats_left_reg - 1'b1;
      end
      if (rec_wr_rsp_valid) begin
        body_open_reg  <= 1'b0;
        phase_open_reg <= 1'b0;
      end
      if (body_rsp_ok) begin
        phase_due_reg <= 1'b1;
      end
      if (phase_rsp_ok) begin
        records_reg[record_ring] <= records_reg[record_ring] + 1'b1;
      end
      for (int ring = 0; ring < 2; ring++) begin
        // Descriptor fetches only; scan reads of the high-priority ring
        // are checked by the scan's own checker
        if (fetch_last_take[ring]) begin
          accepted_reg[ring] <= accepted_reg[ring] + 1'b1;
        end
        reads_open_reg[ring] <= reads_open_reg[ring] + 5'(fetch_req_take[ring]) -
            5'(fetch_last_take[ring]) - 5'(fetch_withdrawn[ring*2+:2]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take && body_open_reg && beats_left_reg == 2'd2) begin
      body_reg[127:0] <= rec_wr_dat_data;
    end
    if (dat_take && body_open_reg && beats_left_reg == 2'd1) begin
      body_reg[255:128] <= rec_wr_dat_data;
    end
  end

  a_request_beats :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_req_valid |-> rec_wr_req_beats == 5'd1 || rec_wr_req_beats == 5'd2);

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_req_valid |-> rec_wr_req_addr[4:0] == 5'd0);

  a_body_when_idle :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_req_valid && rec_wr_req_beats == 5'd2 |->
      !body_open_reg && !phase_due_reg && !phase_open_reg);

  a_phase_after_body_response :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_req_valid && rec_wr_req_beats == 5'd1 |-> phase_due_reg && !body_open_reg);

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_dat_valid |-> beats_left_reg != 2'd0 && !req_take);

  a_data_last :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_dat_valid |-> rec_wr_dat_last == (beats_left_reg == 2'd1));

  a_body_strobes :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_dat_valid && body_open_reg |-> rec_wr_dat_strb == 16'hFFFF);

  a_phase_word :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_dat_valid && phase_open_reg |-> rec_wr_dat_strb == 16'h000F &&
      rec_wr_dat_data[127:32] == '0 && rec_wr_dat_data[31:1] == body_reg[31:1] &&
      rec_wr_dat_data[0] != body_reg[0]);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && rec_wr_rsp_valid |-> (body_open_reg || phase_open_reg) && beats_left_reg == 2'd0);

  // ===========================================================================
  // Completion order
  // ===========================================================================
  // Each ring's records carry consecutive sequence numbers, and no record is
  // written for a descriptor that was not accepted.
  a_ring_order :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> record_seq == records_reg[record_ring]);

  a_record_accepted :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> records_reg[record_ring] != accepted_reg[record_ring]);

  // Each record carries the tag of the descriptor that it reports, or 0 when
  // the fetch of that descriptor returned a read error. Descriptors are
  // fetched in ring order, so the n-th fetch of a ring is its n-th record.
  localparam int TAGS = 64;

  logic [ 1:0]                 first_beat_reg;
  logic [ 1:0][    15:0]       read_tag_reg;
  logic [ 1:0]                 read_err_reg;
  logic [ 1:0][TAGS-1:0][15:0] fetched_tag_reg;
  logic [ 1:0][    15:0]       beat_tag;
  logic [ 1:0]                 beat_err;
  logic [15:0]                 record_tag;
  logic [15:0]                 expected_tag;

  assign record_tag   = body_reg[31:16];
  assign expected_tag = fetched_tag_reg[record_ring][records_reg[record_ring][5:0]];

  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      beat_tag[ring] = first_beat_reg[ring] ? desc_rd_rsp_data[ring*128+16+:16] : read_tag_reg[ring];
      beat_err[ring] = desc_rd_rsp_err[ring*2+1] || (!first_beat_reg[ring] && read_err_reg[ring]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat_reg <= '1;
      read_err_reg   <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (desc_rd_rsp_valid[ring] && desc_rd_rsp_ready[ring]) begin
          first_beat_reg[ring] <= desc_rd_rsp_last[ring];
          read_tag_reg[ring]   <= beat_tag[ring];
          read_err_reg[ring]   <= beat_err[ring];
        end
      end
    end
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && fetch_last_take[ring]) begin
        fetched_tag_reg[ring][accepted_reg[ring][5:0]] <= beat_err[ring] ? 16'd0 : beat_tag[ring];
      end
    end
  end

  a_record_tag :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> record_tag == expected_tag)
  else $error("record tag %h, descriptor tag %h", $sampled(record_tag), $sampled(expected_tag));

  a_tags_kept :
  assert property (@(posedge clk) disable iff (!chk_armed)
      !rst_n || (accepted_reg[0] - records_reg[0] < 16'(TAGS) &&
                 accepted_reg[1] - records_reg[1] < 16'(TAGS)));

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!chk_armed)
      !rst_n || reads_open_reg[0] <= 5'(HP_DEPTH) && reads_open_reg[1] <= 5'(NP_DEPTH));

  // ===========================================================================
  // Record contents
  // ===========================================================================
  // Each reorder buffer entry keeps what its record must carry: the tag and
  // status given at dispatch, the result of its own job, an abort while that
  // job had no result, and for a high-priority follower the outcome of its
  // lookup. A ring's record is compared with its head entry when it counts.
  localparam int DEPTH_MAX = (HP_DEPTH > NP_DEPTH) ? HP_DEPTH : NP_DEPTH;
  localparam int FIELDS_W = RESULT_W - 5;
  localparam int RS_FOUND = 8;
  localparam int RS_FOLLOWER = 9;
  localparam int RS_RNTI_IDX = 10;
  localparam int RS_RNTI = 12;
  localparam int RS_ENGINE = 28;
  localparam int RS_BP_ITERS = 30;
  localparam int RS_BP_CLASS = 36;
  localparam int RS_RETRIED = 39;
  localparam int RS_METRIC = 40;
  localparam int RS_LEADER = 50;
  localparam int RS_PAYLOAD = 60;
  localparam int RS_BP_EXTRA = 204;
  localparam int RS_Q_SHIFT = 206;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_NOT_FOUND = 8'h01;
  localparam logic [7:0] ST_ABORTED = 8'h40;

  logic [         1:0][DEPTH_MAX-1:0]               m_disp_reg;
  logic [         1:0][DEPTH_MAX-1:0]               m_local_reg;
  logic [         1:0][DEPTH_MAX-1:0]               m_wait_reg;
  logic [         1:0][DEPTH_MAX-1:0]               m_aborted_reg;
  logic [         1:0][DEPTH_MAX-1:0]               m_result_in_reg;
  logic [         1:0][DEPTH_MAX-1:0][        15:0] m_tag_reg;
  logic [         1:0][DEPTH_MAX-1:0][         7:0] m_status_reg;
  logic [         1:0][DEPTH_MAX-1:0][FIELDS_W-1:0] m_result_reg;
  logic [HP_DEPTH-1:0]                              m_admitted_reg;
  logic [HP_DEPTH-1:0]                              m_resolved_reg;
  logic [HP_DEPTH-1:0][ FIELDS_W-1:0]               m_outcome_reg;
  logic [HP_DEPTH-1:0][         63:0]               m_rntis_reg;
  logic [HP_DEPTH-1:0][          2:0]               m_rnti_count_reg;
  logic [HP_DEPTH-1:0][          9:0]               m_leader_reg;
  logic [         1:0][DEPTH_MAX-1:0]               head;
  logic [         1:0]                              retire;
  logic [FIELDS_W-1:0]                              lookup_outcome;
  logic [         1:0]                              ring_aborting;

  // A ring aborts from its request until it has drained
  assign ring_aborting = {abort_np, abort_hp} | abort_pulse;

  always_comb begin
    head = '0;
    head[0][records_reg[0]%16'(HP_DEPTH)] = 1'b1;
    head[1][records_reg[1]%16'(NP_DEPTH)] = 1'b1;
    retire = {phase_rsp_ok && record_ring, phase_rsp_ok && !record_ring};
    lookup_outcome = '0;
    lookup_outcome[7:0] = lookup_found ? ST_OK : ST_NOT_FOUND;
    lookup_outcome[RS_FOUND] = lookup_found;
    lookup_outcome[RS_FOLLOWER] = 1'b1;
    lookup_outcome[RS_RNTI_IDX+:2] = lookup_rnti_idx;
    lookup_outcome[RS_RNTI+:16] = lookup_rnti;
    lookup_outcome[RS_ENGINE+:2] = lookup_engine;
    lookup_outcome[RS_BP_ITERS+:6] = lookup_bp_iters;
    lookup_outcome[RS_BP_CLASS+:3] = lookup_bp_class;
    lookup_outcome[RS_RETRIED] = lookup_retried;
    lookup_outcome[RS_METRIC+:10] = lookup_metric;
    lookup_outcome[RS_PAYLOAD+:140] = lookup_payload;
    lookup_outcome[RS_BP_EXTRA+:2] = lookup_bp_extra;
    lookup_outcome[RS_Q_SHIFT+:4] = lookup_q_shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_disp_reg      <= '0;
      m_local_reg     <= '0;
      m_wait_reg      <= '0;
      m_aborted_reg   <= '0;
      m_result_in_reg <= '0;
      m_admitted_reg  <= '0;
      m_resolved_reg  <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        for (int entry = 0; entry < DEPTH_MAX; entry++) begin
          if (retire[ring] && head[ring][entry]) begin
            m_disp_reg[ring][entry]      <= 1'b0;
            m_local_reg[ring][entry]     <= 1'b0;
            m_aborted_reg[ring][entry]   <= 1'b0;
            m_result_in_reg[ring][entry] <= 1'b0;
            if (ring == 0 && entry < HP_DEPTH) begin
              m_admitted_reg[entry] <= 1'b0;
              m_resolved_reg[entry] <= 1'b0;
            end
          end
          if (dispatch && dispatch_ring == ring[0] && dispatch_entry == 4'(entry)) begin
            m_disp_reg[ring][entry]  <= 1'b1;
            m_local_reg[ring][entry] <= !dispatch_job || ring_aborting[ring];
            m_wait_reg[ring][entry]  <= dispatch_job && !ring_aborting[ring];
          end
          if (res_take && res_ring == ring[0] && res_entry == 4'(entry)) begin
            m_wait_reg[ring][entry]      <= 1'b0;
            m_result_in_reg[ring][entry] <= 1'b1;
          end else if (abort_pulse[ring] && m_wait_reg[ring][entry]) begin
            m_aborted_reg[ring][entry] <= 1'b1;
          end
          if (ring == 0 && entry < HP_DEPTH) begin
            if (release_valid && release_entry == HP_ENTRY_W'(entry)) begin
              m_wait_reg[0][entry] <= 1'b0;
              if (release_abort) m_aborted_reg[0][entry] <= 1'b1;
            end
            if (resend_valid && resend_entry == HP_ENTRY_W'(entry)) m_wait_reg[0][entry] <= 1'b1;
            if (admit_pulse && admit_entry == HP_ENTRY_W'(entry)) m_admitted_reg[entry] <= 1'b1;
            if (lookup_done && head[0][entry]) m_resolved_reg[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      for (int entry = 0; entry < DEPTH_MAX; entry++) begin
        if (dispatch && dispatch_ring == ring[0] && dispatch_entry == 4'(entry)) begin
          m_tag_reg[ring][entry] <= dispatch_tag;
          m_status_reg[ring][entry] <= (dispatch_job && ring_aborting[ring]) ? ST_ABORTED :
              dispatch_check_status;
          if (ring == 0 && entry < HP_DEPTH) begin
            m_rntis_reg[entry]      <= dispatch_rntis;
            m_rnti_count_reg[entry] <= dispatch_rnti_count;
          end
        end
        if (res_take && res_ring == ring[0] && res_entry == 4'(entry)) begin
          m_result_reg[ring][entry] <= res_data[RESULT_W-1:5];
        end
      end
    end
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      if (admit_pulse && admit_entry == HP_ENTRY_W'(entry)) m_leader_reg[entry] <= admit_leader;
      if (lookup_done && head[0][entry]) begin
        m_outcome_reg[entry] <= lookup_outcome;
        m_outcome_reg[entry][RS_LEADER+:10] <= m_leader_reg[entry];
      end
    end
  end

  // A member reports FOUND only for an RNTI of its own list, at its lowest
  // index there, and NOT_FOUND without RNTI and payload otherwise
  function automatic logic [FIELDS_W-1:0] filtered_of(
      input logic [FIELDS_W-1:0] result, input logic [63:0] rntis, input logic [2:0] count);
    logic [FIELDS_W-1:0] fields;
    logic                in_list;
    logic [         1:0] index;
    in_list = 1'b0;
    index   = 2'd0;
    for (int item = 3; item >= 0; item--) begin
      if (item < int'(count) && rntis[item*16+:16] == result[RS_RNTI+:16]) begin
        in_list = 1'b1;
        index   = 2'(item);
      end
    end
    fields                = result;
    fields[RS_FOLLOWER]   = 1'b0;
    fields[RS_LEADER+:10] = '0;
    if (result[7:0] == ST_OK && result[RS_FOUND]) begin
      if (in_list) begin
        fields[RS_RNTI_IDX+:2] = index;
      end else begin
        fields[7:0]             = ST_NOT_FOUND;
        fields[RS_FOUND]        = 1'b0;
        fields[RS_RNTI_IDX+:2]  = '0;
        fields[RS_RNTI+:16]     = '0;
        fields[RS_PAYLOAD+:144] = '0;
      end
    end
    return fields;
  endfunction

  // Record layout of the specification, phase bit left at 0
  function automatic logic [255:0] record_of(
      input logic ring, input logic [15:0] seq, input logic [15:0] tag, input logic [7:0] status,
      input logic with_fields, input logic [FIELDS_W-1:0] fields);
    logic [255:0] record;
    record        = '0;
    record[1]     = ring;
    record[31:16] = tag;
    record[47:32] = seq;
    record[15:8]  = with_fields ? fields[7:0] : status;
    if (with_fields) begin
      record[2]       = fields[RS_FOUND];
      record[3]       = fields[RS_FOLLOWER];
      record[63:48]   = fields[RS_RNTI+:16];
      record[65:64]   = fields[RS_RNTI_IDX+:2];
      record[67:66]   = fields[RS_ENGINE+:2];
      record[73:68]   = fields[RS_BP_ITERS+:6];
      record[76:74]   = fields[RS_BP_CLASS+:3];
      record[77]      = fields[RS_RETRIED];
      record[87:78]   = fields[RS_METRIC+:10];
      record[89:88]   = fields[RS_BP_EXTRA+:2];
      record[93:90]   = fields[RS_Q_SHIFT+:4];
      record[105:96]  = fields[RS_LEADER+:10];
      record[255:112] = fields[RS_PAYLOAD+:144];
    end
    return record;
  endfunction

  // An aborted entry reports ABORTED and a rejected one its own status, both
  // without fields, and a follower that completed from its leader takes the
  // copied outcome
  logic [1:0][255:0] expected_record;
  logic [1:0]        head_complete;

  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      automatic logic [15:0] tag = '0;
      automatic logic [7:0] status = '0;
      automatic logic local_entry = 1'b0;
      automatic logic aborted = 1'b0;
      automatic logic waiting = 1'b0;
      automatic logic dispatched = 1'b0;
      automatic logic result_in = 1'b0;
      automatic logic resolved = 1'b0;
      automatic logic admitted = 1'b0;
      automatic logic [FIELDS_W-1:0] fields = '0;
      for (int entry = 0; entry < DEPTH_MAX; entry++) begin
        if (head[ring][entry]) begin
          tag                   = m_tag_reg[ring][entry];
          status                = m_status_reg[ring][entry];
          local_entry           = m_local_reg[ring][entry];
          aborted               = m_aborted_reg[ring][entry];
          waiting               = m_wait_reg[ring][entry];
          dispatched            = m_disp_reg[ring][entry];
          result_in             = m_result_in_reg[ring][entry];
          fields                = m_result_reg[ring][entry];
          fields[RS_FOLLOWER]   = 1'b0;
          fields[RS_LEADER+:10] = '0;
          if (ring == 0 && entry < HP_DEPTH) begin
            fields =
                filtered_of(m_result_reg[0][entry], m_rntis_reg[entry], m_rnti_count_reg[entry]);
            resolved = m_resolved_reg[entry];
            admitted = m_admitted_reg[entry];
            if (resolved) fields = m_outcome_reg[entry];
          end
        end
      end
      if (resolved) begin
        expected_record[ring] = record_of(ring[0], records_reg[ring], tag, status, 1'b1, fields);
      end else begin
        expected_record[ring] = record_of(
          ring[0],
          records_reg[ring],
          tag,
          aborted ? ST_ABORTED : status,
          !aborted && !local_entry,
          fields
        );
      end
      head_complete[ring] = dispatched && !waiting && (ring == 1 || admitted) &&
          (resolved || aborted || local_entry || result_in);
    end
  end

  a_record_fields :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> body_reg[255:1] == expected_record[record_ring][255:1])
  else $error("record %h, expected %h", $sampled(body_reg), $sampled(expected_record[record_ring]));

  // Q_SHIFT is a decode outcome, so an aborted, rejected or failed job has
  // none, and a shift outside -2 to +4 is never reported
  a_result_q_shift_status :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && res_take && res_data[5+:8] != ST_OK && res_data[5+:8] != ST_NOT_FOUND |->
      res_data[5+RS_Q_SHIFT+:4] == 4'd0);

  a_record_q_shift_status :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok && body_reg[15:8] != ST_OK && body_reg[15:8] != ST_NOT_FOUND |->
      body_reg[93:90] == 4'd0);

  a_record_q_shift_range :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> $signed(body_reg[93:90]) >= -4'sd2 &&
      $signed(body_reg[93:90]) <= 4'sd4);

  a_lookup_q_shift_range :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && lookup_done |-> $signed(lookup_q_shift) >= -4'sd2 && $signed(lookup_q_shift) <= 4'sd4);

  a_record_complete :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && phase_rsp_ok |-> head_complete[record_ring]);

  // ===========================================================================
  // Drain
  // ===========================================================================
  a_hp_drained_empty :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && $rose(
      hp_drained
  ) |-> given_reg[0] == '0 && reads_open_reg[0] == '0 && records_reg[0] == accepted_reg[0]);

  a_np_drained_empty :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && $rose(
      np_drained
  ) |-> given_reg[1] == '0 && reads_open_reg[1] == '0 && records_reg[1] == accepted_reg[1]);

  a_hp_abort_fetch_stops :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && abort_hp && $past(
      abort_hp
  ) && !$past(
      desc_rd_req_valid[0]
  ) |-> !desc_rd_req_valid[0]);

  a_np_abort_fetch_stops :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && abort_np && $past(
      abort_np
  ) && !$past(
      desc_rd_req_valid[1]
  ) |-> !desc_rd_req_valid[1]);

  // A high-priority descriptor never waits at the end of the checks either,
  // because the admission's queue has room for every reserved entry
  a_check_hp_no_wait :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && check_valid && !dispatch_ring |-> check_ready);

endmodule
