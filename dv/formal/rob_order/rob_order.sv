// ---------------------------------------------------------------------------
// rob_order.sv : record order proof of the reorder buffers and writer
// ---------------------------------------------------------------------------
`default_nettype none

module rob_order #(
    parameter int HP_DEPTH = 2,
    parameter int NP_DEPTH = 2,
    parameter int CQ_SIZE  = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  9:0] cq_ci,
    input logic         hp_enable,
    input logic         np_enable,
    input logic         hp_abort_pulse,
    input logic         np_abort_pulse,
    input logic         hp_setup_pulse,
    input logic         rec_wr_req_ready,
    input logic         rec_wr_dat_ready,
    input logic         rec_wr_rsp_valid,
    input logic [  1:0] rec_wr_rsp_err,
    input logic         job_ready,
    input logic         uci_ready,
    input logic         res_valid,
    input logic [214:0] res_data
);

  `include "tmg_defs.vh"

  localparam int DEPTH_MAX = (HP_DEPTH > NP_DEPTH) ? HP_DEPTH : NP_DEPTH;
  localparam int FIELDS_W = RESULT_W - Q_STATUS_LSB;
  localparam int RECORD_W = REC_BYTES * 8;
  localparam int UNION_W = RNTI_MAX * RNTI_W;
  localparam int HP_ENTRY_W = $clog2(HP_DEPTH);

  // Result fields, relative to the stored result
  localparam int RS_FOUND = Q_FOUND_LSB - Q_STATUS_LSB;
  localparam int RS_FOLLOWER = Q_FOLLOWER_LSB - Q_STATUS_LSB;
  localparam int RS_RNTI_IDX = Q_RNTI_IDX_LSB - Q_STATUS_LSB;
  localparam int RS_RNTI = Q_RNTI_LSB - Q_STATUS_LSB;
  localparam int RS_ENGINE = Q_ENGINE_LSB - Q_STATUS_LSB;
  localparam int RS_BP_ITERS = Q_BP_ITERS_LSB - Q_STATUS_LSB;
  localparam int RS_BP_CLASS = Q_BP_CLASS_LSB - Q_STATUS_LSB;
  localparam int RS_RETRIED = Q_RETRIED_LSB - Q_STATUS_LSB;
  localparam int RS_METRIC = Q_METRIC_LSB - Q_STATUS_LSB;
  localparam int RS_LEADER = Q_LEADER_LSB - Q_STATUS_LSB;
  localparam int RS_PAYLOAD = Q_PAYLOAD_LSB - Q_STATUS_LSB;
  localparam int RS_BP_EXTRA = Q_BP_EXTRA_LSB - Q_STATUS_LSB;
  localparam int RS_Q_SHIFT = Q_Q_SHIFT_LSB - Q_STATUS_LSB;

  // Writer states
  localparam logic [3:0] CPL_IDLE = 4'd0;
  localparam logic [3:0] CPL_BUILD = 4'd1;
  localparam logic [3:0] CPL_BODY_REQ = 4'd2;
  localparam logic [3:0] CPL_BODY_LOW = 4'd3;
  localparam logic [3:0] CPL_BODY_HIGH = 4'd4;
  localparam logic [3:0] CPL_BODY_RSP = 4'd5;
  localparam logic [3:0] CPL_PHASE_REQ = 4'd6;
  localparam logic [3:0] CPL_PHASE_BEAT = 4'd7;
  localparam logic [3:0] CPL_PHASE_RSP = 4'd8;
  localparam logic [3:0] CPL_HALT = 4'd9;

  // Admission and follower states
  localparam logic [2:0] ADMIT_IDLE = 3'd0;
  localparam logic [2:0] ADMIT_SCAN = 3'd1;
  localparam logic [2:0] ADMIT_LOOKUP = 3'd2;
  localparam logic [2:0] ADMIT_UNION = 3'd3;
  localparam logic [2:0] ADMIT_DECIDE = 3'd4;
  localparam logic [2:0] ADMIT_SEND = 3'd5;
  localparam logic [2:0] ADMIT_FALLBACK_READ = 3'd6;
  localparam logic [2:0] ADMIT_FALLBACK_SEND = 3'd7;
  localparam logic [1:0] FOLLOW_IDLE = 2'd0;
  localparam logic [1:0] FOLLOW_READ = 2'd1;
  localparam logic [1:0] FOLLOW_SEND = 2'd2;

  logic         rec_wr_req_valid;
  logic [ 39:0] rec_wr_req_addr;
  logic [  4:0] rec_wr_req_beats;
  logic         rec_wr_dat_valid;
  logic [127:0] rec_wr_dat_data;
  logic [ 15:0] rec_wr_dat_strb;
  logic         rec_wr_dat_last;
  logic         job_valid;
  logic [274:0] job_data;
  logic         res_ready;
  logic         hp_aborting;
  logic         np_aborting;

  // The fetch, the field checks, the occasion scan and the outcome cache are
  // cut out by the job script, so the wires that they drive are free here
  // and the assumptions below keep their rules.
  tmg_cmd #(
      .HP_ROB_DEPTH (HP_DEPTH),
      .NP_ROB_DEPTH (NP_DEPTH),
      .OCC_ENTRIES  (2),
      .CACHE_ENTRIES(2),
      .SCAN_READS   (1)
  ) u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hp_base                 (40'd0),
      .np_base                 (40'h1000),
      .cq_base                 (40'h2000),
      .hp_size                 (11'd8),
      .np_size                 (11'd8),
      .cq_size                 (11'(CQ_SIZE)),
      .hp_pi                   (10'd0),
      .np_pi                   (10'd0),
      .cq_ci                   (cq_ci),
      .hp_enable               (hp_enable),
      .np_enable               (np_enable),
      .hp_run                  (hp_enable),
      .np_run                  (np_enable),
      .hp_setup_ahead          (1'b0),
      .hp_abort_pulse          (hp_abort_pulse),
      .np_abort_pulse          (np_abort_pulse),
      .hp_setup_pulse          (hp_setup_pulse),
      .np_setup_pulse          (1'b0),
      .cq_setup_pulse          (1'b0),
      .hp_ci                   (),
      .np_ci                   (),
      .cq_pi                   (),
      .hp_busy                 (),
      .np_busy                 (),
      .hp_drained              (),
      .np_drained              (),
      .hp_aborting             (hp_aborting),
      .np_aborting             (np_aborting),
      .halted                  (),
      .fatal                   (),
      .cq_full                 (),
      .event_pulse             (),
      .desc_rd_req_valid       (),
      .desc_rd_req_ready       (2'b00),
      .desc_rd_req_addr        (),
      .desc_rd_req_bytes       (),
      .desc_rd_stop            (),
      .desc_rd_withdrawn       (4'd0),
      .desc_rd_rsp_valid       (2'b00),
      .desc_rd_rsp_ready       (),
      .desc_rd_rsp_data        (256'd0),
      .desc_rd_rsp_last        (2'b00),
      .desc_rd_rsp_err         (4'd0),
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
      .abort_hp                (),
      .abort_np                (),
      .cache_ecc_valid         (),
      .cache_ecc_uncorrectable (),
      .cache_ecc_entry         (),
      .cache_ecc_syndrome      (),
      .internal_err_pulse      (),
      .cache_inject_arm        (1'b0),
      .inject_double           (1'b0),
      .inject_bit0             (8'd0),
      .inject_bit1             (8'd0),
      .cache_inject_taken_pulse()
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (first)
      assume (!rst_n);
      else assume (rst_n);
  end

  function automatic int depth_of(input int ring);
    return (ring == 0) ? HP_DEPTH : NP_DEPTH;
  endfunction

  // Entry of a count. Depths are powers of two, so this is a mask, which
  // keeps dividers out of the solver's problem.
  function automatic logic [15:0] entry_of(input int ring, input logic [15:0] count);
    return count & 16'(depth_of(ring) - 1);
  endfunction

  // ===========================================================================
  // Cut boundary
  // ===========================================================================
  // Descriptors are reserved at fetch issue while the buffer has room,
  // accepted at the end of their read and dispatched by the checks in fetch
  // order, one ring at a time.
  logic [1:0][15:0] reserved;
  logic [1:0][15:0] accepted;
  logic [1:0][15:0] dispatched;
  logic [1:0][15:0] records;
  logic [1:0]       dispatch;
  logic             checked_ring;
  logic [3:0]       checked_entry;

  assign checked_ring  = u_cmd.checked_ring;
  assign checked_entry = u_cmd.checked_entry;

  always @* begin
    for (int ring = 0; ring < 2; ring++) begin
      dispatch[ring] = u_cmd.dispatch && checked_ring == ring[0];
      if (u_cmd.rob_reserve[ring]) assume (reserved[ring] - records[ring] != 16'(depth_of(ring)));
      if (u_cmd.rob_accept[ring]) assume (accepted[ring] != reserved[ring]);
      // Withdrawn reads give back reservations whose descriptor is not accepted
      if (u_cmd.rob_cancel[ring*2+:2] != 2'd0) begin
        assume (!u_cmd.rob_reserve[ring]);
        assume (reserved[ring] - accepted[ring] - 16'(u_cmd.rob_accept[ring]) >=
                16'(u_cmd.rob_cancel[ring*2+:2]));
      end
    end
    if (u_cmd.checked_valid) begin
      assume (dispatched[checked_ring] != accepted[checked_ring]);
      assume (checked_entry == 4'(entry_of(checked_ring, dispatched[checked_ring])));
      assume (u_cmd.checked_job_data[J_RING_LSB] == checked_ring);
      assume (u_cmd.checked_job_data[J_ROB_LSB+:ROB_W] == checked_entry);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved   <= '0;
      accepted   <= '0;
      dispatched <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        reserved[ring] <= reserved[ring] + 16'(u_cmd.rob_reserve[ring]) -
            16'(u_cmd.rob_cancel[ring*2+:2]);
        if (u_cmd.rob_accept[ring]) accepted[ring] <= accepted[ring] + 16'd1;
        if (dispatch[ring]) dispatched[ring] <= dispatched[ring] + 16'd1;
      end
    end
  end

  // The scheduler answers only a job that it took and has not answered
  logic [1:0][DEPTH_MAX-1:0] given;
  logic                      job_take;
  logic                      job_ring;
  logic [3:0]                job_entry;
  logic                      res_ring;
  logic [3:0]                res_entry;

  assign job_take  = job_valid && job_ready;
  assign job_ring  = job_data[J_RING_LSB];
  assign job_entry = job_data[J_ROB_LSB+:ROB_W];
  assign res_ring  = res_data[Q_RING_LSB];
  assign res_entry = res_data[Q_ROB_LSB+:ROB_W];

  always @* begin
    if (res_valid) begin
      assume (5'(res_entry) < 5'(depth_of(res_ring)));
      assume (given[res_ring][res_entry]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      given <= '0;
    end else begin
      if (res_valid) given[res_ring][res_entry] <= 1'b0;
      if (job_take) given[job_ring][job_entry] <= 1'b1;
    end
  end

  // One cache lookup at a time, answered once
  logic read_open;

  always @* begin
    if (u_cmd.cache_rd_done_pulse) assume (read_open);
  end

  always @(posedge clk) begin
    if (!rst_n) read_open <= 1'b0;
    else if (u_cmd.cache_rd_valid && u_cmd.cache_rd_ready) read_open <= 1'b1;
    else if (u_cmd.cache_rd_done_pulse) read_open <= 1'b0;
  end

  // Record writes are answered after their last beat
  logic [1:0] writes_done;

  always @* begin
    if (rec_wr_rsp_valid) assume (writes_done != 2'd0);
    assume (cq_ci < 10'(CQ_SIZE));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_done <= 2'd0;
    end else begin
      writes_done <= writes_done + 2'(rec_wr_dat_valid && rec_wr_dat_ready && rec_wr_dat_last) -
          2'(rec_wr_rsp_valid);
    end
  end

  // ===========================================================================
  // Entry model
  // ===========================================================================
  // Each entry keeps what its record must carry: the tag and status given at
  // dispatch, the result of its own job, an abort while its job had no
  // result, and for a high-priority follower the outcome of its lookup.
  logic [         1:0][ DEPTH_MAX-1:0]                 m_disp;
  logic [         1:0][ DEPTH_MAX-1:0]                 m_local;
  logic [         1:0][ DEPTH_MAX-1:0]                 m_wait;
  logic [         1:0][ DEPTH_MAX-1:0]                 m_aborted;
  logic [         1:0][ DEPTH_MAX-1:0]                 m_has_result;
  logic [         1:0][ DEPTH_MAX-1:0][     TAG_W-1:0] m_tag;
  logic [         1:0][ DEPTH_MAX-1:0][R_STATUS_W-1:0] m_status;
  logic [         1:0][ DEPTH_MAX-1:0][  FIELDS_W-1:0] m_result;
  logic [HP_DEPTH-1:0]                                 m_admitted;
  logic [HP_DEPTH-1:0]                                 m_resolved;
  logic [HP_DEPTH-1:0][  FIELDS_W-1:0]                 m_outcome;
  logic [HP_DEPTH-1:0][   UNION_W-1:0]                 m_rntis;
  logic [HP_DEPTH-1:0][           2:0]                 m_rnti_count;
  logic [HP_DEPTH-1:0][RING_IDX_W-1:0]                 m_leader;
  logic [        15:0]                                 admitted;
  logic [         1:0]                                 ring_aborting;
  logic [         1:0]                                 abort_pulse;
  logic [         1:0][ DEPTH_MAX-1:0]                 head;
  logic [         1:0]                                 retire;
  logic                                                admit;
  logic [HP_DEPTH-1:0]                                 admit_entry;
  logic                                                resolve;

  assign abort_pulse   = {np_abort_pulse, hp_abort_pulse};
  assign ring_aborting = {np_aborting, hp_aborting} | abort_pulse;
  assign admit         = u_cmd.u_admit.admit_state_reg == ADMIT_DECIDE;
  assign resolve       = u_cmd.cache_rd_done_pulse && u_cmd.cache_rd_complete;

  // Window of dispatched and admitted entries, from the counts
  always @* begin
    for (int ring = 0; ring < 2; ring++) begin
      for (int entry = 0; entry < DEPTH_MAX; entry++) begin
        m_disp[ring][entry] = (entry < depth_of(ring)) &&
            entry_of(ring, 16'(entry) - records[ring]) < (dispatched[ring] - records[ring]);
        head[ring][entry] = (entry < depth_of(ring)) && 16'(entry) == entry_of(ring, records[ring]);
      end
    end
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      m_admitted[entry]  = entry_of(0, 16'(entry) - records[0]) < (admitted - records[0]);
      admit_entry[entry] = admit && 16'(entry) == entry_of(0, admitted);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_local      <= '0;
      m_wait       <= '0;
      m_aborted    <= '0;
      m_has_result <= '0;
      m_resolved   <= '0;
      admitted     <= '0;
    end else begin
      if (admit) admitted <= admitted + 16'd1;
      for (int ring = 0; ring < 2; ring++) begin
        for (int entry = 0; entry < depth_of(ring); entry++) begin
          if (retire[ring] && head[ring][entry]) begin
            m_local[ring][entry] <= 1'b0;
            m_aborted[ring][entry] <= 1'b0;
            m_has_result[ring][entry] <= 1'b0;
            if (ring == 0) m_resolved[entry] <= 1'b0;
          end
          if (dispatch[ring] && checked_entry == 4'(entry)) begin
            m_local[ring][entry] <= !u_cmd.checked_job || ring_aborting[ring];
            m_wait[ring][entry]  <= u_cmd.checked_job && !ring_aborting[ring];
          end
          if (res_valid && res_ring == ring[0] && res_entry == 4'(entry)) begin
            m_wait[ring][entry]       <= 1'b0;
            m_has_result[ring][entry] <= 1'b1;
          end else if (abort_pulse[ring] && m_wait[ring][entry]) begin
            m_aborted[ring][entry] <= 1'b1;
          end
          if (ring == 0) begin
            if (u_cmd.release_valid && u_cmd.release_entry == HP_ENTRY_W'(entry)) begin
              m_wait[0][entry] <= 1'b0;
              if (u_cmd.release_abort) m_aborted[0][entry] <= 1'b1;
            end
            if (u_cmd.resend_valid && u_cmd.resend_entry == HP_ENTRY_W'(entry)) begin
              m_wait[0][entry] <= 1'b1;
            end
            if (resolve && head[0][entry]) m_resolved[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Data kept per entry, without reset
  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      for (int entry = 0; entry < depth_of(ring); entry++) begin
        if (dispatch[ring] && checked_entry == 4'(entry)) begin
          m_tag[ring][entry] <= u_cmd.checked_tag;
          m_status[ring][entry] <= (u_cmd.checked_job && ring_aborting[ring]) ? ST_ABORTED :
              u_cmd.checked_status;
          if (ring == 0) begin
            m_rntis[entry]      <= u_cmd.checked_job_data[J_RNTI_LSB+:UNION_W];
            m_rnti_count[entry] <= u_cmd.checked_job_data[J_RNTI_CNT_LSB+:3];
          end
        end
        if (res_valid && res_ring == ring[0] && res_entry == 4'(entry)) begin
          m_result[ring][entry] <= res_data[RESULT_W-1:Q_STATUS_LSB];
        end
      end
    end
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      if (admit_entry[entry]) m_leader[entry] <= u_cmd.u_admit.leader_index;
      if (resolve && head[0][entry]) m_outcome[entry] <= outcome_of(entry);
    end
  end

  // A follower's outcome as the cache reports it
  function automatic logic [FIELDS_W-1:0] outcome_of(input int entry);
    logic [FIELDS_W-1:0] outcome;
    outcome                            = '0;
    outcome[R_STATUS_W-1:0]            = u_cmd.cache_rd_found ? ST_OK : ST_NOT_FOUND;
    outcome[RS_FOUND]                  = u_cmd.cache_rd_found;
    outcome[RS_FOLLOWER]               = 1'b1;
    outcome[RS_RNTI_IDX+:R_RNTI_IDX_W] = u_cmd.cache_rd_rnti_idx;
    outcome[RS_RNTI+:RNTI_W]           = u_cmd.cache_rd_rnti;
    outcome[RS_ENGINE+:R_ENGINE_W]     = u_cmd.cache_rd_engine;
    outcome[RS_BP_ITERS+:BP_ITER_W]    = u_cmd.cache_rd_bp_iters;
    outcome[RS_BP_CLASS+:BP_CLASS_W]   = u_cmd.cache_rd_bp_class;
    outcome[RS_RETRIED]                = u_cmd.cache_rd_retried;
    outcome[RS_METRIC+:PM_W]           = u_cmd.cache_rd_metric;
    outcome[RS_LEADER+:RING_IDX_W]     = m_leader[entry];
    outcome[RS_PAYLOAD+:A_MAX]         = u_cmd.cache_rd_payload;
    outcome[RS_BP_EXTRA+:BP_LIST_W]    = u_cmd.cache_rd_bp_extra;
    outcome[RS_Q_SHIFT+:Q_SHIFT_W]     = u_cmd.cache_rd_q_shift;
    return outcome;
  endfunction

  // ===========================================================================
  // Expected records
  // ===========================================================================
  // A member reports FOUND only for an RNTI of its own list, at its lowest
  // index there, and NOT_FOUND without RNTI and payload otherwise
  function automatic logic [FIELDS_W-1:0] filtered_of(
      input logic [FIELDS_W-1:0] result, input logic [UNION_W-1:0] rntis, input logic [2:0] count);
    logic [FIELDS_W-1:0] fields;
    logic                in_list;
    logic [         1:0] index;
    in_list = 1'b0;
    index   = 2'd0;
    for (int item = RNTI_MAX - 1; item >= 0; item--) begin
      if (item < int'(count) && rntis[item*RNTI_W+:RNTI_W] == result[RS_RNTI+:RNTI_W]) begin
        in_list = 1'b1;
        index   = 2'(item);
      end
    end
    fields                        = result;
    fields[RS_FOLLOWER]           = 1'b0;
    fields[RS_LEADER+:RING_IDX_W] = '0;
    if (result[R_STATUS_W-1:0] == ST_OK && result[RS_FOUND]) begin
      if (in_list) begin
        fields[RS_RNTI_IDX+:R_RNTI_IDX_W] = index;
      end else begin
        fields[R_STATUS_W-1:0]            = ST_NOT_FOUND;
        fields[RS_FOUND]                  = 1'b0;
        fields[RS_RNTI_IDX+:R_RNTI_IDX_W] = '0;
        fields[RS_RNTI+:RNTI_W]           = '0;
        fields[RS_PAYLOAD+:PAYLOAD_W]     = '0;
      end
    end
    return fields;
  endfunction

  function automatic logic [RECORD_W-1:0] record_of(
      input logic ring, input logic [15:0] seq, input logic [TAG_W-1:0] tag,
      input logic [R_STATUS_W-1:0] status, input logic with_fields,
      input logic [FIELDS_W-1:0] fields);
    logic [RECORD_W-1:0] record;
    record                           = '0;
    record[R_RING_BIT]               = ring;
    record[R_TAG_LSB+:TAG_W]         = tag;
    record[32+R_SEQ_LSB+:SEQ_W]      = seq;
    record[R_STATUS_LSB+:R_STATUS_W] = with_fields ? fields[R_STATUS_W-1:0] : status;
    if (with_fields) begin
      record[R_FOUND_BIT]                     = fields[RS_FOUND];
      record[R_FOLLOWER_BIT]                  = fields[RS_FOLLOWER];
      record[32+R_RNTI_LSB+:RNTI_W]           = fields[RS_RNTI+:RNTI_W];
      record[64+R_RNTI_IDX_LSB+:R_RNTI_IDX_W] = fields[RS_RNTI_IDX+:R_RNTI_IDX_W];
      record[64+R_ENGINE_LSB+:R_ENGINE_W]     = fields[RS_ENGINE+:R_ENGINE_W];
      record[64+R_BP_ITERS_LSB+:BP_ITER_W]    = fields[RS_BP_ITERS+:BP_ITER_W];
      record[64+R_BP_CLASS_LSB+:BP_CLASS_W]   = fields[RS_BP_CLASS+:BP_CLASS_W];
      record[64+R_RETRIED_BIT]                = fields[RS_RETRIED];
      record[64+R_METRIC_LSB+:PM_W]           = fields[RS_METRIC+:PM_W];
      record[64+R_BP_EXTRA_LSB+:R_BP_EXTRA_W] = fields[RS_BP_EXTRA+:R_BP_EXTRA_W];
      record[64+R_Q_SHIFT_LSB+:R_Q_SHIFT_W]   = fields[RS_Q_SHIFT+:R_Q_SHIFT_W];
      record[R_LEADER_LSB+:RING_IDX_W]        = fields[RS_LEADER+:RING_IDX_W];
      record[R_PAYLOAD_LSB+:PAYLOAD_W]        = fields[RS_PAYLOAD+:PAYLOAD_W];
    end
    return record;
  endfunction

  // The record due next on each ring, from the entry at its head. An aborted
  // entry reports ABORTED and a rejected one its own status, both without
  // fields, and a follower that completed from its leader takes the copied
  // outcome.
  logic [1:0][RECORD_W-1:0] expected;
  logic [1:0]               head_done;
  logic [1:0]               head_fields_known;

  always @* begin
    for (int ring = 0; ring < 2; ring++) begin
      automatic logic [TAG_W-1:0] tag = '0;
      automatic logic [R_STATUS_W-1:0] status = '0;
      automatic logic local_entry = 1'b0;
      automatic logic aborted = 1'b0;
      automatic logic waiting = 1'b0;
      automatic logic dispatched_entry = 1'b0;
      automatic logic has_result = 1'b0;
      automatic logic resolved = 1'b0;
      automatic logic admitted_entry = 1'b0;
      automatic logic [FIELDS_W-1:0] fields = '0;
      for (int entry = 0; entry < depth_of(ring); entry++) begin
        if (head[ring][entry]) begin
          tag = m_tag[ring][entry];
          status = m_status[ring][entry];
          local_entry = m_local[ring][entry];
          aborted = m_aborted[ring][entry];
          waiting = m_wait[ring][entry];
          dispatched_entry = m_disp[ring][entry];
          has_result = m_has_result[ring][entry];
          fields = (ring == 0) ? filtered_of(m_result[0][entry], m_rntis[entry],
                                             m_rnti_count[entry]) : m_result[ring][entry];
          if (ring == 0) begin
            resolved = m_resolved[entry];
            admitted_entry = m_admitted[entry];
            if (resolved) fields = m_outcome[entry];
          end else begin
            fields[RS_FOLLOWER] = 1'b0;
            fields[RS_LEADER+:RING_IDX_W] = '0;
          end
        end
      end
      if (resolved) begin
        expected[ring] = record_of(ring[0], records[ring], tag, status, 1'b1, fields);
      end else begin
        expected[ring] = record_of(
          ring[0],
          records[ring],
          tag,
          aborted ? ST_ABORTED : status,
          !aborted && !local_entry,
          fields
        );
      end
      head_done[ring] = dispatched_entry && !waiting && (ring == 1 || admitted_entry);
      head_fields_known[ring] = resolved || aborted || local_entry || has_result;
    end
  end

  // ===========================================================================
  // Record port
  // ===========================================================================
  // A record counts once its phase write is answered. Its ring comes from
  // the body's first beat.
  logic         body_open;
  logic         phase_due;
  logic         phase_open;
  logic [  1:0] beats_left;
  logic [127:0] body_low;
  logic         body_ring;
  logic         dat_take;
  logic         phase_rsp_ok;
  logic         first_beat;
  logic         second_beat;
  logic         phase_beat;

  assign dat_take     = rec_wr_dat_valid && rec_wr_dat_ready;
  assign first_beat   = dat_take && body_open && beats_left == 2'd2;
  assign second_beat  = dat_take && body_open && beats_left == 2'd1;
  assign phase_beat   = dat_take && phase_open;
  assign phase_rsp_ok = rec_wr_rsp_valid && phase_open && !rec_wr_rsp_err[1];
  assign body_ring    = body_low[R_RING_BIT];
  assign retire       = {phase_rsp_ok && body_ring, phase_rsp_ok && !body_ring};

  always @(posedge clk) begin
    if (!rst_n) begin
      body_open  <= 1'b0;
      phase_due  <= 1'b0;
      phase_open <= 1'b0;
      beats_left <= 2'd0;
      records    <= '0;
    end else begin
      if (rec_wr_req_valid && rec_wr_req_ready) begin
        beats_left <= rec_wr_req_beats[1:0];
        body_open  <= (rec_wr_req_beats == 5'd2);
        phase_open <= (rec_wr_req_beats == 5'd1);
        if (rec_wr_req_beats == 5'd1) phase_due <= 1'b0;
      end else if (dat_take) begin
        beats_left <= beats_left - 2'd1;
      end
      if (rec_wr_rsp_valid) begin
        body_open  <= 1'b0;
        phase_open <= 1'b0;
        if (body_open && !rec_wr_rsp_err[1]) phase_due <= 1'b1;
      end
      if (phase_rsp_ok) records[body_ring] <= records[body_ring] + 16'd1;
    end
    if (first_beat) body_low <= rec_wr_dat_data;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Each ring's records carry consecutive sequence numbers, one per
  // dispatched entry whose outcome is in, with the tag, status and fields of
  // that entry. The phase write follows the body's response and rewrites
  // word 0 with the other phase.
  always @(posedge clk) begin
    if (rst_n && !first) begin
      if (first_beat) begin
        a_body_low :
        assert (rec_wr_dat_data[127:1] == expected[rec_wr_dat_data[R_RING_BIT]][127:1]);
      end
      if (second_beat) begin
        a_body_high : assert (rec_wr_dat_data == expected[body_ring][255:128]);
      end
      if (phase_beat) begin
        a_phase_word :
        assert (rec_wr_dat_data[127:32] == '0 && rec_wr_dat_data[31:1] == body_low[31:1] &&
                rec_wr_dat_data[0] != body_low[0]);
      end
      if (phase_rsp_ok) begin
        a_record_accepted : assert (records[body_ring] != accepted[body_ring]);
        a_record_complete : assert (head_done[body_ring] && head_fields_known[body_ring]);
      end
      if (rec_wr_req_valid && rec_wr_req_beats == 5'd1) begin
        a_phase_after_body : assert (phase_due && !body_open);
      end
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // Views of the units' own registers, per ring
  localparam int META_W = TAG_W + R_STATUS_W;
  localparam int STORE_RNTI_LSB = J_RNTI_LSB - J_TYPE_LSB;
  localparam int STORE_COUNT_LSB = J_RNTI_CNT_LSB - J_TYPE_LSB;
  localparam int ITEM_W = HP_ENTRY_W + 1 + 1 + OCC_W + RING_IDX_W;
  localparam int BODY_DEPTH = HP_DEPTH - 1;
  localparam int LEVEL_W = $clog2(2 * HP_DEPTH);

  // Place in the queue's body, from a pointer plus an offset below its depth
  function automatic logic [LEVEL_W-1:0] body_index(input logic [LEVEL_W-1:0] index);
    return (index >= LEVEL_W'(BODY_DEPTH)) ? index - LEVEL_W'(BODY_DEPTH) : index;
  endfunction

  logic [         1:0][DEPTH_MAX-1:0]               rob_dispatched;
  logic [         1:0][DEPTH_MAX-1:0]               rob_waiting;
  logic [         1:0][DEPTH_MAX-1:0]               rob_aborted;
  logic [         1:0][DEPTH_MAX-1:0]               rob_local;
  logic [         1:0][         15:0]               rob_reserve_count;
  logic [         1:0][         15:0]               rob_accept_count;
  logic [         1:0][         15:0]               rob_retire_count;
  logic [         1:0][DEPTH_MAX-1:0][  META_W-1:0] rob_meta;
  logic [         1:0][DEPTH_MAX-1:0][FIELDS_W-1:0] rob_result;
  logic [         1:0][   META_W-1:0]               rob_meta_read;
  logic [         1:0][ FIELDS_W-1:0]               rob_result_read;
  logic [         1:0][   META_W-1:0]               head_meta;
  logic [         1:0][ FIELDS_W-1:0]               head_result;
  logic [HP_DEPTH-1:0][   ITEM_W-1:0]               items;
  logic [HP_DEPTH-1:0]                              item_due;
  logic [ LEVEL_W-1:0]                              item_level;

  logic                                             items_fifo;
  logic [ LEVEL_W-1:0]                              body_level;
  logic [ LEVEL_W-1:0]                              read_pointer;
  logic [ LEVEL_W-1:0]                              write_pointer;

  assign body_level    = (item_level == '0) ? '0 : item_level - LEVEL_W'(1);
  assign read_pointer  = LEVEL_W'(u_cmd.u_admit.u_items.g_registers.g_body.read_pointer_reg);
  assign write_pointer = LEVEL_W'(u_cmd.u_admit.u_items.g_registers.g_body.write_pointer_reg);

  always @* begin
    rob_dispatched                  = '0;
    rob_waiting                     = '0;
    rob_aborted                     = '0;
    rob_local                       = '0;
    rob_meta                        = '0;
    rob_result                      = '0;
    rob_dispatched[0][HP_DEPTH-1:0] = u_cmd.u_rob_hp.dispatched_reg;
    rob_waiting[0][HP_DEPTH-1:0]    = u_cmd.u_rob_hp.waiting_reg;
    rob_aborted[0][HP_DEPTH-1:0]    = u_cmd.u_rob_hp.aborted_reg;
    rob_local[0][HP_DEPTH-1:0]      = u_cmd.u_rob_hp.local_reg;
    rob_dispatched[1][NP_DEPTH-1:0] = u_cmd.u_rob_np.dispatched_reg;
    rob_waiting[1][NP_DEPTH-1:0]    = u_cmd.u_rob_np.waiting_reg;
    rob_aborted[1][NP_DEPTH-1:0]    = u_cmd.u_rob_np.aborted_reg;
    rob_local[1][NP_DEPTH-1:0]      = u_cmd.u_rob_np.local_reg;
    rob_reserve_count[0]            = 16'(u_cmd.u_rob_hp.reserve_count_reg);
    rob_reserve_count[1]            = 16'(u_cmd.u_rob_np.reserve_count_reg);
    rob_accept_count[0]             = u_cmd.u_rob_hp.accept_count_reg;
    rob_accept_count[1]             = u_cmd.u_rob_np.accept_count_reg;
    rob_retire_count[0]             = u_cmd.u_rob_hp.retire_count_reg;
    rob_retire_count[1]             = u_cmd.u_rob_np.retire_count_reg;
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      rob_meta[0][entry]   = u_cmd.u_rob_hp.u_meta.g_registers.mem[entry];
      rob_result[0][entry] = u_cmd.u_rob_hp.u_result.g_registers.mem[entry];
    end
    for (int entry = 0; entry < NP_DEPTH; entry++) begin
      rob_meta[1][entry]   = u_cmd.u_rob_np.u_meta.g_registers.mem[entry];
      rob_result[1][entry] = u_cmd.u_rob_np.u_result.g_registers.mem[entry];
    end
    rob_meta_read[0] = u_cmd.u_rob_hp.u_meta.g_registers.rdata_reg;
    rob_result_read[0] = u_cmd.u_rob_hp.u_result.g_registers.rdata_reg;
    rob_meta_read[1] = u_cmd.u_rob_np.u_meta.g_registers.rdata_reg;
    rob_result_read[1] = u_cmd.u_rob_np.u_result.g_registers.rdata_reg;
    head_meta = '0;
    head_result = '0;
    for (int ring = 0; ring < 2; ring++) begin
      for (int entry = 0; entry < depth_of(ring); entry++) begin
        if (head[ring][entry]) begin
          head_meta[ring]   = rob_meta[ring][entry];
          head_result[ring] = rob_result[ring][entry];
        end
      end
    end

    // Admission queue, oldest first
    item_level = LEVEL_W'(u_cmd.u_admit.u_items.level_reg);
    items      = '0;
    items[0]   = u_cmd.u_admit.u_items.g_registers.head_reg;
    for (int item = 1; item < HP_DEPTH; item++) begin
      items[item] =
          u_cmd.u_admit.u_items.g_registers.g_body.body[body_index(read_pointer+LEVEL_W'(item-1))];
    end
    for (int item = 0; item < HP_DEPTH; item++) begin
      item_due[item] = item < int'(item_level);
    end
  end

  // The queue's input is ready from the second cycle after reset
  logic settled;

  always @(posedge clk) settled <= rst_n && !first;

  always @* begin
    items_fifo = item_level <= LEVEL_W'(HP_DEPTH) &&
        u_cmd.u_admit.u_items.empty_reg == (item_level == '0) &&
        u_cmd.u_admit.u_items.full_reg == (item_level == LEVEL_W'(HP_DEPTH)) &&
        read_pointer < LEVEL_W'(BODY_DEPTH) && write_pointer < LEVEL_W'(BODY_DEPTH) &&
        write_pointer == body_index(read_pointer + body_level);
    if (settled) begin
      if (u_cmd.u_admit.u_items.ready_reg != (item_level != LEVEL_W'(HP_DEPTH))) items_fifo = 1'b0;
    end else begin
      if (item_level != '0 || reserved[0] != 16'd0 || records[0] != 16'd0) items_fifo = 1'b0;
    end
  end

  // Entry flags against the model, and per-entry data against the model
  logic [1:0] counts_agree;
  logic [1:0] windows_hold;
  logic [1:0] flags_agree;
  logic [1:0] meta_agree;
  logic [1:0] result_agree;
  logic [1:0] model_in_window;
  logic [1:0] jobs_unique;
  logic       items_agree;
  logic       admit_agree;
  logic       store_agree;
  logic [1:0] outcome_due;
  logic       followers_agree;

  function automatic logic [15:0] span(input logic [15:0] later, input logic [15:0] earlier);
    return later - earlier;
  endfunction

  // Places where a job without a result can be: at the scheduler, in the job
  // register or the normal-ring slot, or offered by the admission
  logic [         1:0][DEPTH_MAX-1:0] in_job_reg;
  logic [         3:0]                slot_entry;
  logic [HP_DEPTH-1:0]                in_offer;
  logic                               offering;
  logic [         3:0]                offer_entry;

  assign offering    = u_cmd.u_admit.admit_state_reg == ADMIT_SEND ||
      u_cmd.u_admit.admit_state_reg == ADMIT_FALLBACK_SEND;
  assign offer_entry = u_cmd.u_admit.send_data_reg[J_ROB_LSB+:ROB_W];
  assign slot_entry  = u_cmd.np_job_data_reg[J_ROB_LSB+:ROB_W];

  always @* begin
    in_job_reg = '0;
    in_offer   = '0;
    if (u_cmd.job_valid_reg && 5'(job_entry) < 5'(depth_of(job_ring)))
      in_job_reg[job_ring][job_entry] = 1'b1;
    if (u_cmd.np_job_valid_reg && 5'(slot_entry) < 5'(depth_of(1))) in_job_reg[1][slot_entry] = 1'b1;
    if (offering && 5'(offer_entry) < 5'(HP_DEPTH)) in_offer[offer_entry] = 1'b1;

    for (int ring = 0; ring < 2; ring++) begin
      counts_agree[ring] = rob_retire_count[ring] == records[ring] &&
          rob_accept_count[ring] == accepted[ring] &&
          rob_reserve_count[ring] == (reserved[ring] & 16'(2 * depth_of(ring) - 1));
      windows_hold[ring] =
          span(dispatched[ring], records[ring]) <= span(accepted[ring], records[ring]) &&
          span(accepted[ring], records[ring]) <= span(reserved[ring], records[ring]) &&
          span(reserved[ring], records[ring]) <= 16'(depth_of(ring));
      flags_agree[ring] = rob_dispatched[ring] == m_disp[ring] &&
          rob_waiting[ring] == m_wait[ring] && rob_aborted[ring] == m_aborted[ring] &&
          rob_local[ring] == m_local[ring];
      model_in_window[ring] = (m_wait[ring] & ~m_disp[ring]) == '0 &&
          (m_aborted[ring] & ~m_disp[ring]) == '0 && (m_local[ring] & ~m_disp[ring]) == '0 &&
          (m_has_result[ring] & ~m_disp[ring]) == '0 && (m_local[ring] & m_wait[ring]) == '0 &&
          (m_local[ring] & m_aborted[ring]) == '0 && (m_local[ring] & m_has_result[ring]) == '0;
      meta_agree[ring] = 1'b1;
      result_agree[ring] = 1'b1;
      jobs_unique[ring]  = (given[ring] & ~m_wait[ring]) == '0 &&
          (in_job_reg[ring] & ~m_wait[ring]) == '0 && (given[ring] & in_job_reg[ring]) == '0;
      for (int entry = 0; entry < depth_of(ring); entry++) begin
        if (m_disp[ring][entry] &&
            rob_meta[ring][entry] != {m_tag[ring][entry], m_status[ring][entry]})
          meta_agree[ring] = 1'b0;
        if (m_has_result[ring][entry] && rob_result[ring][entry] != m_result[ring][entry])
          result_agree[ring] = 1'b0;
      end
    end

    // An entry out of the waiting state has its outcome in, or is a follower
    // that has not read it yet
    outcome_due = '1;
    followers_agree = (m_resolved & ~m_admitted) == '0;
    for (int ring = 0; ring < 2; ring++) begin
      for (int entry = 0; entry < depth_of(ring); entry++) begin
        if (m_disp[ring][entry] && !m_wait[ring][entry] && !m_local[ring][entry] &&
            !m_aborted[ring][entry] && !m_has_result[ring][entry] &&
            !(ring == 0 && (m_resolved[entry] || u_cmd.u_admit.follows_reg[entry])))
          outcome_due[ring] = 1'b0;
      end
    end
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      if (m_disp[0][entry] && !m_admitted[entry] &&
          (m_wait[0][entry] == m_local[0][entry] || m_has_result[0][entry] ||
           u_cmd.u_admit.follows_reg[entry]))
        followers_agree = 1'b0;
      if (u_cmd.u_admit.follows_reg[entry]) begin
        if (!m_admitted[entry] || m_local[0][entry] || m_has_result[0][entry])
          followers_agree = 1'b0;
        if ((m_wait[0][entry] || m_aborted[0][entry]) &&
            !(u_cmd.u_admit.admit_state_reg == ADMIT_FALLBACK_SEND && head[0][entry]))
          followers_agree = 1'b0;
      end
      if (m_resolved[entry] && (!u_cmd.u_admit.follows_reg[entry] || m_wait[0][entry] ||
                                m_aborted[0][entry] || !head[0][entry] ||
                                u_cmd.u_admit.follower_result_reg != m_outcome[entry]))
        followers_agree = 1'b0;
    end

    // Queued items are the dispatched entries not yet admitted, in order
    items_agree = 16'(item_level) == span(dispatched[0], admitted);
    for (int item = 0; item < HP_DEPTH; item++) begin
      automatic logic [HP_ENTRY_W-1:0] entry = HP_ENTRY_W'(admitted + 16'(item));
      if (item_due[item]) begin
        if (items[item][ITEM_W-1-:HP_ENTRY_W] != entry) items_agree = 1'b0;
        if (items[item][ITEM_W-1-HP_ENTRY_W] != !m_local[0][entry]) items_agree = 1'b0;
      end
    end

    // Admission context of each admitted entry, and store words of each
    // dispatched one
    admit_agree = u_cmd.u_admit.admitted_reg == m_admitted &&
        u_cmd.u_admit.resolved_reg == m_resolved;
    store_agree = 1'b1;
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      if (m_admitted[entry]) begin
        if (u_cmd.u_admit.leader_index_reg[entry] != m_leader[entry]) admit_agree = 1'b0;
        if (u_cmd.u_admit.own_rntis_reg[entry] != m_rntis[entry]) admit_agree = 1'b0;
        if (u_cmd.u_admit.own_count_reg[entry] != m_rnti_count[entry]) admit_agree = 1'b0;
      end
      if (m_disp[0][entry]) begin
        if (u_cmd.u_admit.u_store.g_registers.mem[entry][STORE_RNTI_LSB+:UNION_W] != m_rntis[entry])
          store_agree = 1'b0;
        if (u_cmd.u_admit.u_store.g_registers.mem[entry][STORE_COUNT_LSB+:3] != m_rnti_count[entry])
          store_agree = 1'b0;
      end
    end
  end

  // Writer states against the record port
  logic [3:0] cpl_state;
  logic       cpl_ring;
  logic       writing;
  logic       port_agrees;

  assign cpl_state = u_cmd.u_cpl.state_reg;
  assign cpl_ring  = u_cmd.u_cpl.ring_reg;
  assign writing   = cpl_state >= CPL_BODY_REQ && cpl_state <= CPL_PHASE_RSP;

  always @* begin
    case (cpl_state)
      CPL_IDLE, CPL_BUILD, CPL_BODY_REQ:
      port_agrees = !body_open && !phase_open && !phase_due && writes_done == 2'd0;
      CPL_BODY_LOW:
      port_agrees = body_open && !phase_open && !phase_due && beats_left == 2'd2 &&
          writes_done == 2'd0;
      CPL_BODY_HIGH:
      port_agrees = body_open && !phase_open && !phase_due && beats_left == 2'd1 &&
          writes_done == 2'd0;
      CPL_BODY_RSP:
      port_agrees = body_open && !phase_open && !phase_due && beats_left == 2'd0 &&
          writes_done == 2'd1;
      CPL_PHASE_REQ: port_agrees = !body_open && !phase_open && phase_due && writes_done == 2'd0;
      CPL_PHASE_BEAT:
      port_agrees = !body_open && phase_open && !phase_due && beats_left == 2'd1 &&
          writes_done == 2'd0;
      CPL_PHASE_RSP:
      port_agrees = !body_open && phase_open && !phase_due && beats_left == 2'd0 &&
          writes_done == 2'd1;
      CPL_HALT: port_agrees = !body_open && !phase_open && writes_done == 2'd0;
      default: port_agrees = 1'b0;
    endcase
  end

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    always @(posedge clk) begin
      if (rst_n && !first) begin
        s_counts : assert (counts_agree[ring]);
        s_windows : assert (windows_hold[ring]);
        s_flags : assert (flags_agree[ring]);
        s_model_window : assert (model_in_window[ring]);
        s_meta : assert (meta_agree[ring]);
        s_result : assert (result_agree[ring]);
        s_jobs_unique : assert (jobs_unique[ring]);
        s_outcome_due : assert (outcome_due[ring]);
        s_abort_held : assert (m_aborted[ring] == '0 || u_cmd.aborting_reg[ring]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      s_job_range : assert (!u_cmd.job_valid_reg || 5'(job_entry) < 5'(depth_of(job_ring)));
      s_slot :
      assert (!u_cmd.np_job_valid_reg || (u_cmd.np_job_data_reg[J_RING_LSB] &&
                                          5'(slot_entry) < 5'(depth_of(1)) &&
                                          !(u_cmd.job_valid_reg && job_ring && job_entry == slot_entry)));
      s_offer :
      assert (!offering || (m_wait[0][offer_entry] && !given[0][offer_entry] &&
                            !in_job_reg[0][offer_entry] && m_admitted[offer_entry] &&
                            (u_cmd.u_admit.admit_state_reg == ADMIT_SEND ?
                             !u_cmd.u_admit.follows_reg[offer_entry] :
                             (head[0][offer_entry] && u_cmd.u_admit.follows_reg[offer_entry]))));
      s_sent_admitted :
      assert (((given[0][HP_DEPTH-1:0] | in_job_reg[0][HP_DEPTH-1:0]) &
               (~m_admitted | u_cmd.u_admit.follows_reg)) == '0);
      s_offer_range :
      assert (!offering ||
              (5'(offer_entry) < 5'(HP_DEPTH) && !u_cmd.u_admit.send_data_reg[J_RING_LSB]));
      s_admitted : assert (span(admitted, records[0]) <= span(dispatched[0], records[0]));
      s_followers : assert (followers_agree);
      s_follow_state :
      assert (u_cmd.u_admit.follow_state_reg != 2'd3 &&
              read_open == (u_cmd.u_admit.follow_state_reg == FOLLOW_READ) &&
              u_cmd.u_admit.fallback_reg == (u_cmd.u_admit.follow_state_reg == FOLLOW_SEND));
      s_follow_head :
      assert (u_cmd.u_admit.follow_state_reg == FOLLOW_IDLE ||
              (u_cmd.u_admit.follows_reg[u_cmd.u_rob_hp.head_entry] &&
               !u_cmd.u_admit.resolved_reg[u_cmd.u_rob_hp.head_entry]));
      s_fallback_state :
      assert (!(u_cmd.u_admit.admit_state_reg == ADMIT_FALLBACK_READ ||
                u_cmd.u_admit.admit_state_reg == ADMIT_FALLBACK_SEND) ||
              u_cmd.u_admit.fallback_reg);
      s_items : assert (items_agree);
      s_items_fifo : assert (items_fifo);
      s_store_read :
      assert (!(u_cmd.u_admit.admit_state_reg >= ADMIT_LOOKUP &&
                u_cmd.u_admit.admit_state_reg <= ADMIT_DECIDE) ||
              (u_cmd.u_admit.u_store.g_registers.rdata_reg[STORE_RNTI_LSB+:UNION_W] ==
               m_rntis[HP_ENTRY_W'(admitted)] &&
               u_cmd.u_admit.u_store.g_registers.rdata_reg[STORE_COUNT_LSB+:3] ==
               m_rnti_count[HP_ENTRY_W'(admitted)]));
      s_admit_item :
      assert (!(u_cmd.u_admit.admit_state_reg >= ADMIT_SCAN &&
                u_cmd.u_admit.admit_state_reg <= ADMIT_DECIDE) || item_level != '0);
      s_admit : assert (admit_agree);
      s_store : assert (store_agree);
      s_port : assert (port_agrees);
      s_writing :
      assert (!(writing || cpl_state == CPL_BUILD) ||
              (head_done[cpl_ring] && head_fields_known[cpl_ring]));
      s_record_reg : assert (!writing || u_cmd.u_cpl.record_reg == expected[cpl_ring]);
      s_build_read :
      assert (cpl_state != CPL_BUILD || (rob_meta_read[cpl_ring] == head_meta[cpl_ring] &&
                                          rob_result_read[cpl_ring] == head_result[cpl_ring]));
      s_body_ring :
      assert (!(cpl_state >= CPL_BODY_HIGH && cpl_state <= CPL_PHASE_RSP) ||
              (body_ring == cpl_ring && body_low[127:1] == expected[cpl_ring][127:1] &&
               body_low[0] != u_cmd.u_cpl.phase_reg));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Records of each kind at this boundary: a follower that completed from
  // its leader, a job aborted while waiting, a follower given up at an
  // abort, a follower sent as a job of its own, a result filtered against
  // the own RNTI list, and results that came back out of order
  logic [HP_DEPTH-1:0] resent;
  logic [HP_DEPTH-1:0] dropped;
  logic [         1:0] reordered;
  logic                record_follower;
  logic                record_aborted;
  logic [         7:0] record_status;
  logic                hp_head_resent;
  logic                hp_head_dropped;
  logic                hp_head_filtered;

  assign record_follower = body_low[R_FOLLOWER_BIT];
  assign record_status   = body_low[R_STATUS_LSB+:R_STATUS_W];
  assign record_aborted  = record_status == ST_ABORTED;

  always @* begin
    hp_head_resent   = 1'b0;
    hp_head_dropped  = 1'b0;
    hp_head_filtered = 1'b0;
    for (int entry = 0; entry < HP_DEPTH; entry++) begin
      if (head[0][entry]) begin
        hp_head_resent = resent[entry];
        hp_head_dropped = dropped[entry];
        hp_head_filtered = m_has_result[0][entry] && !m_aborted[0][entry] &&
            m_result[0][entry][R_STATUS_W-1:0] == ST_OK && m_result[0][entry][RS_FOUND] &&
            filtered_of(m_result[0][entry], m_rntis[entry], m_rnti_count[entry]) [RS_FOUND] == 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resent    <= '0;
      dropped   <= '0;
      reordered <= '0;
    end else begin
      for (int entry = 0; entry < HP_DEPTH; entry++) begin
        if (retire[0] && head[0][entry]) begin
          resent[entry]  <= 1'b0;
          dropped[entry] <= 1'b0;
        end
        if (u_cmd.resend_valid && u_cmd.resend_entry == HP_ENTRY_W'(entry)) resent[entry] <= 1'b1;
        if (u_cmd.u_admit.fallback_dropped && head[0][entry]) dropped[entry] <= 1'b1;
      end
      for (int ring = 0; ring < 2; ring++) begin
        for (int entry = 0; entry < depth_of(ring); entry++) begin
          if (res_valid && res_ring == ring[0] && res_entry == 4'(entry) && !head[ring][entry] &&
              (m_wait[ring] & head[ring]) != '0)
            reordered[ring] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      c_follower : cover (phase_rsp_ok && !body_ring && record_follower);
      c_aborted_job :
      cover (phase_rsp_ok && record_aborted && (m_aborted[body_ring] & head[body_ring]) != '0);
      c_aborted_follower : cover (phase_rsp_ok && !body_ring && record_aborted && hp_head_dropped);
      c_follower_sent : cover (phase_rsp_ok && !body_ring && hp_head_resent && !record_aborted);
      c_filtered : cover (phase_rsp_ok && !body_ring && hp_head_filtered);
      c_reordered_hp : cover (phase_rsp_ok && !body_ring && reordered[0]);
      c_reordered_np : cover (phase_rsp_ok && body_ring && reordered[1]);
    end
  end

endmodule
