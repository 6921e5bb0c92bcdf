// ---------------------------------------------------------------------------
// bsched_jobs.sv : job and watchdog proof harness of the scheduler
// ---------------------------------------------------------------------------
`default_nettype none

module bsched_jobs #(
    parameter int WDOG_MAX    = 3,
    parameter int ABORT_REPLY = 3,
    parameter int BP_REPLY    = 6,
    parameter int STALL_MAX   = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic        job_valid,
    input logic        job_ring,
    input logic [ 3:0] job_rob,
    input logic        job_bp_en,
    input logic [ 1:0] job_bp_list,
    input logic        job_quant,
    input logic        res_ready,
    input logic        abort_hp,
    input logic        abort_np,
    input logic        rr_start_ready,
    input logic        rr_done_valid,
    input logic [ 2:0] rr_done_index,
    input logic [ 1:0] rr_done_err,
    input logic        rr_done_all_zero,
    input logic [ 3:0] rr_done_q_shift,
    input logic        watch_ring,
    input logic [ 3:0] watch_rob,
    input logic        cc_req_ready,
    input logic        cc_done_pulse,
    input logic [ 1:0] scl_enable,
    input logic [ 1:0] scl_next_free,
    input logic [ 1:0] scl_job_ready,
    input logic [ 1:0] scl_res_valid,
    input logic [ 3:0] scl_res_code,
    input logic [19:0] wdog_scl,
    input logic        bp_next_free,
    input logic        bp_job_ready,
    input logic        bp_res_valid,
    input logic [ 1:0] bp_res_code,
    input logic [ 1:0] bp_res_extra
);

  `include "tmg_defs.vh"

  localparam int AGE_W = 5;
`ifdef PROOF_SLOTS3
  localparam int PROOF_SLOTS = 3;
`else
  localparam int PROOF_SLOTS = 2;
`endif
  localparam int LANES = 2;
  // Cycles that an offered result can wait: three turns of the output, each
  // after at most STALL_MAX stalled cycles
  localparam int OUT_WAIT = 3 * (STALL_MAX + 1) + 1;

  // The job runs on shared definitions built with the slot count of its task
  if (SLOTS != PROOF_SLOTS) begin : g_slots_not_reduced
    bsched_jobs_slot_count_differs u_unsupported ();
  end

  logic [SLOT_W-1:0] rr_done_slot;

  assign rr_done_slot = rr_done_index[SLOT_W-1:0];

  logic                    job_ready;
  logic [       JOB_W-1:0] job_data;
  logic                    res_valid;
  logic [    RESULT_W-1:0] res_data;
  logic                    rr_start_valid;
  logic [      SLOT_W-1:0] rr_start_slot;
  logic                    rr_start_quant;
  logic                    rr_done_ready;
  logic                    cc_req_valid;
  logic [             1:0] cc_req_target;
  logic [       LANES-1:0] scl_next_discard_pulse;
  logic [       LANES-1:0] scl_job_valid;
  logic [LANES*SLOT_W-1:0] scl_job_slot;
  logic [       LANES-1:0] scl_res_ready;
  logic [     LANES*8-1:0] scl_res_status;
  logic [       LANES-1:0] scl_abort_pulse;
  logic [       LANES-1:0] scl_wdog_pulse;
  logic                    bp_next_discard_pulse;
  logic                    bp_job_valid;
  logic [      SLOT_W-1:0] bp_job_slot;
  logic                    bp_res_ready;
  logic [             7:0] bp_res_status;
  logic                    bp_abort_pulse;
  logic [   BP_LIST_W-1:0] bp_job_list;
  logic [   BP_LIST_W-1:0] bp_job_attempt;

  // Engine status codes that the engines return
  function automatic logic [7:0] status_of(logic [1:0] code);
    case (code)
      2'd0:    return ST_OK;
      2'd1:    return ST_NOT_FOUND;
      2'd2:    return ST_ERR_ECC;
      default: return ST_ABORTED;
    endcase
  endfunction

  assign scl_res_status = {status_of(scl_res_code[3:2]), status_of(scl_res_code[1:0])};
  assign bp_res_status  = status_of(bp_res_code);

  always_comb begin
    job_data                       = '0;
    job_data[J_RING_LSB]           = job_ring;
    job_data[J_ROB_LSB+:ROB_W]     = job_rob;
    job_data[J_TYPE_LSB+:4]        = JOB_DCI;
    job_data[J_LOG2N_LSB+:LOG2N_W] = 4'd9;
    job_data[J_BP_EN_LSB]          = job_bp_en;
    job_data[J_BP_LIST_LSB+:BP_LIST_W] = job_bp_list;
    job_data[J_QUANT_LSB]          = job_quant;
    // A list of 4, the smallest that the list mode allows
    job_data[J_LIST_LSB+:LIST_LOG2_W] = LIST_LOG2_W'(BP_LIST_L_MIN);
  end

  tmg_bsched dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (job_valid),
      .job_ready             (job_ready),
      .job_data              (job_data),
      .res_valid             (res_valid),
      .res_ready             (res_ready),
      .res_data              (res_data),
      .abort_hp              (abort_hp),
      .abort_np              (abort_np),
      .rr_start_valid        (rr_start_valid),
      .rr_start_ready        (rr_start_ready),
      .rr_start_slot         (rr_start_slot),
      .rr_start_in_addr      (),
      .rr_start_link         (),
      .rr_start_link_addr    (),
      .rr_start_e            (),
      .rr_start_log2n        (),
      .rr_start_k            (),
      .rr_start_quant        (rr_start_quant),
      .rr_done_valid         (rr_done_valid),
      .rr_done_ready         (rr_done_ready),
      .rr_done_slot          (rr_done_slot),
      .rr_done_err           (rr_done_err),
      .rr_done_all_zero      (rr_done_all_zero),
      .rr_done_q_shift       (rr_done_q_shift),
      .cc_req_valid          (cc_req_valid),
      .cc_req_ready          (cc_req_ready),
      .cc_req_target         (cc_req_target),
      .cc_req_type           (),
      .cc_req_log2n          (),
      .cc_req_k              (),
      .cc_req_e              (),
      .cc_done_pulse         (cc_done_pulse),
      .scl_enable            (scl_enable),
      .scl_next_free         (scl_next_free),
      .scl_next_discard_pulse(scl_next_discard_pulse),
      .scl_job_valid         (scl_job_valid),
      .scl_job_ready         (scl_job_ready),
      .scl_job_slot          (scl_job_slot),
      .scl_job_list_log2     (),
      .scl_job_log2n         (),
      .scl_job_k             (),
      .scl_job_type          (),
      .scl_job_rnti_cnt      (),
      .scl_job_rnti          (),
      .scl_res_valid         (scl_res_valid),
      .scl_res_ready         (scl_res_ready),
      .scl_res_status        (scl_res_status),
      .scl_res_found         (2'b11),
      .scl_res_rnti_idx      ('0),
      .scl_res_metric        ('0),
      .scl_res_payload       ('0),
      .scl_abort_pulse       (scl_abort_pulse),
      .wdog_scl              (wdog_scl),
      .scl_wdog_pulse        (scl_wdog_pulse),
      .bp_next_free          (bp_next_free),
      .bp_next_discard_pulse (bp_next_discard_pulse),
      .bp_job_valid          (bp_job_valid),
      .bp_job_ready          (bp_job_ready),
      .bp_job_slot           (bp_job_slot),
      .bp_job_log2n          (),
      .bp_job_k              (),
      .bp_job_type           (),
      .bp_job_rnti_cnt       (),
      .bp_job_rnti           (),
      .bp_job_term           (),
      .bp_job_iter_cap       (),
      .bp_job_scale          (),
      .bp_job_e              (),
      .bp_job_list           (bp_job_list),
      .bp_job_attempt        (bp_job_attempt),
      .bp_res_valid          (bp_res_valid),
      .bp_res_ready          (bp_res_ready),
      .bp_res_status         (bp_res_status),
      .bp_res_found          (1'b1),
      .bp_res_rnti_idx       (2'd0),
      .bp_res_iters          (6'd1),
      .bp_res_class          (BPC_RESOLVED),
      .bp_res_payload        ('0),
      .bp_res_extra          (bp_res_extra),
      .bp_abort_pulse        (bp_abort_pulse)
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

  // ===========================================================================
  // Handshake shadows
  // ===========================================================================
  logic                   job_fire;
  logic                   res_fire;
  logic                   rr_start_fire;
  logic                   cc_fire;
  logic [LANES-1:0]       scl_job_fire;
  logic [LANES-1:0]       scl_res_fire;
  logic                   bp_job_fire;
  logic                   bp_res_fire;
  logic                   res_ring;
  logic [ROB_W-1:0]       res_rob;
  logic [      1:0]       res_engine;
  logic [      7:0]       res_status;
  logic [BP_LIST_W-1:0]   res_extra;
  logic [      1:0][15:0] outstanding;
  logic [SLOTS-1:0]       fetching;
  logic                   cc_open;
  logic [LANES-1:0]       scl_busy;
  logic                   bp_busy;
  logic [AGE_W-1:0]       scl_age        [LANES];
  logic [AGE_W-1:0]       bp_age;
  logic [LANES-1:0]       scl_offered;
  logic [LANES-1:0]       scl_abort_sent;
  logic [AGE_W-1:0]       scl_abort_age  [LANES];
  logic [AGE_W-1:0]       scl_limit_top  [LANES];
  logic [     19:0]       wdog_scl_last;
  logic [AGE_W-1:0]       stall;
  logic                   job_valid_last;
  logic                   job_ready_last;
  logic [      8:0]       job_last;
  logic [LANES-1:0]       scl_hold;
  logic [      3:0]       scl_code_last;
  logic                   bp_hold;
  logic [      1:0]       bp_code_last;
  logic [      1:0]       bp_extra_last;
  logic [ SLOT_W-1:0]     bp_slot;

  assign job_fire      = job_valid && job_ready;
  assign res_fire      = res_valid && res_ready;
  assign rr_start_fire = rr_start_valid && rr_start_ready;
  assign cc_fire       = cc_req_valid && cc_req_ready;
  assign scl_job_fire  = scl_job_valid & scl_job_ready;
  assign scl_res_fire  = scl_res_valid & scl_res_ready;
  assign bp_job_fire   = bp_job_valid && bp_job_ready;
  assign bp_res_fire   = bp_res_valid && bp_res_ready;
  assign res_ring      = res_data[Q_RING_LSB];
  assign res_rob       = res_data[Q_ROB_LSB+:ROB_W];
  assign res_engine    = res_data[Q_ENGINE_LSB+:2];
  assign res_status    = res_data[Q_STATUS_LSB+:8];
  assign res_extra     = res_data[Q_BP_EXTRA_LSB+:BP_LIST_W];

  // Limit of the cycle before, which a watchdog pulse answers
  always @(posedge clk) wdog_scl_last <= wdog_scl;

  always @(posedge clk) begin
    job_valid_last <= job_valid && !first;
    job_ready_last <= job_ready;
    job_last       <= {job_quant, job_bp_list, job_bp_en, job_rob, job_ring};
    scl_hold       <= scl_res_valid & ~scl_res_ready & {LANES{!first}};
    scl_code_last  <= scl_res_code;
    bp_hold        <= bp_res_valid && !bp_res_ready && !first;
    bp_code_last   <= bp_res_code;
    bp_extra_last  <= bp_res_extra;
    if (bp_job_fire) bp_slot <= bp_job_slot;
    if (!rst_n) begin
      outstanding    <= '0;
      fetching       <= '0;
      cc_open        <= 1'b0;
      scl_busy       <= '0;
      bp_busy        <= 1'b0;
      bp_age         <= '0;
      scl_offered    <= '0;
      scl_abort_sent <= '0;
      stall          <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        scl_age[lane]       <= '0;
        scl_abort_age[lane] <= '0;
        scl_limit_top[lane] <= '0;
      end
    end else begin
      if (res_fire) outstanding[res_ring][res_rob] <= 1'b0;
      if (job_fire) outstanding[job_ring][job_rob] <= 1'b1;
      if (rr_start_fire) fetching[rr_start_slot] <= 1'b1;
      if (rr_done_valid) fetching[rr_done_slot] <= 1'b0;
      if (cc_done_pulse) cc_open <= 1'b0;
      if (cc_fire) cc_open <= 1'b1;
      stall <= (res_valid && !res_ready) ? stall + 1'b1 : '0;

      // SCL runs: age counts from the cycle after the engine takes the job
      for (int lane = 0; lane < LANES; lane++) begin
        if (scl_job_fire[lane]) begin
          scl_busy[lane]       <= 1'b1;
          scl_age[lane]        <= '0;
          scl_offered[lane]    <= 1'b0;
          scl_abort_sent[lane] <= 1'b0;
        end else if (scl_res_fire[lane]) begin
          scl_busy[lane] <= 1'b0;
        end else if (scl_busy[lane]) begin
          if (scl_age[lane] != '1) scl_age[lane] <= scl_age[lane] + 1'b1;
          if (scl_res_valid[lane]) scl_offered[lane] <= 1'b1;
          if (scl_abort_pulse[lane]) scl_abort_sent[lane] <= 1'b1;
        end
        if (scl_abort_pulse[lane]) scl_abort_age[lane] <= '0;
        else if (scl_abort_age[lane] != '1) scl_abort_age[lane] <= scl_abort_age[lane] + 1'b1;

        // Largest limit that the engine has compared with since the start
        if (scl_job_fire[lane]) scl_limit_top[lane] <= '0;
        else if (AGE_W'(wdog_scl) > scl_limit_top[lane]) scl_limit_top[lane] <= AGE_W'(wdog_scl);
      end

      if (bp_job_fire) begin
        bp_busy <= 1'b1;
        bp_age  <= '0;
      end else if (bp_res_fire) begin
        bp_busy <= 1'b0;
      end else if (bp_busy && bp_age != '1) begin
        bp_age <= bp_age + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The command processor holds a job until it is taken and never reuses an
  // entry with a result outstanding. Rate recovery and the table builder
  // answer only what they were given. An engine answers only a job that it
  // took, holds its result until taken, answers within ABORT_REPLY cycles of
  // an abort pulse, and BP within BP_REPLY cycles of the start (its own
  // watchdog). The output is stalled for at most STALL_MAX cycles in a row.
  // The SCL enables are free in every cycle, two zeros included. BP_LIST is
  // free, and BP's extra count at most its job's BP_LIST (below). QUANT and
  // the shift of each done are free.
  always @* begin
    if (!first && rst_n) begin
      if (job_valid_last && !job_ready_last) begin
        assume (job_valid);
        assume ({job_quant, job_bp_list, job_bp_en, job_rob, job_ring} == job_last);
      end
      if (job_valid) begin
        assume (!outstanding[job_ring][job_rob] ||
                (res_fire && res_ring == job_ring && res_rob == job_rob));
      end
      assume (rr_done_index == 3'(rr_done_slot) && rr_done_index < 3'(SLOTS));
      if (rr_done_valid) assume (fetching[rr_done_slot]);
      if (cc_done_pulse) assume (cc_open);
      if (cc_req_ready) assume (!cc_open || cc_done_pulse);
      for (int lane = 0; lane < LANES; lane++) begin
        if (scl_res_valid[lane]) assume (scl_busy[lane] && !scl_job_fire[lane]);
        if (scl_hold[lane])
          assume (scl_res_valid[lane] && scl_res_code[2*lane+:2] == scl_code_last[2*lane+:2]);
        if (scl_busy[lane] && scl_abort_sent[lane] && scl_abort_age[lane] >= AGE_W'(ABORT_REPLY))
          assume (scl_res_valid[lane]);
      end
      if (bp_res_valid) assume (bp_busy && !bp_job_fire);
      if (bp_hold)
        assume (bp_res_valid && bp_res_code == bp_code_last && bp_res_extra == bp_extra_last);
      if (bp_busy && bp_age >= AGE_W'(BP_REPLY)) assume (bp_res_valid);
      if (stall >= AGE_W'(STALL_MAX)) assume (res_ready);
    end
  end

  // WDOG_SCL is free in every cycle up to WDOG_MAX, the first included, so
  // its registered copy is in range too
  always @* assume (wdog_scl <= 20'(WDOG_MAX));

  always @(posedge clk) begin
    if (!first) assume (watch_ring == $past(watch_ring) && watch_rob == $past(watch_rob));
  end

`ifdef COVER_ENV
  // The cover traces are searched with every ready high, which shortens the
  // search and leaves each trace valid in the full environment
  always @* begin
    if (!first) begin
      assume (res_ready && rr_start_ready && cc_req_ready);
      assume (bp_next_free && bp_job_ready);
      assume (scl_next_free == 2'b11 && scl_job_ready == 2'b11);
    end
  end
`endif

  // ===========================================================================
  // Ownership shadow
  // ===========================================================================
  // Each slot keeps the ring and entry of the job allocated to it until the
  // slot is released
  logic [SLOTS-1:0]            owned;
  logic [SLOTS-1:0]            slot_ring;
  logic [SLOTS-1:0][ROB_W-1:0] slot_rob;
  logic [SLOTS-1:0][BP_LIST_W-1:0] slot_list;
  logic [SLOTS-1:0]            slot_quant;
  logic [SLOTS-1:0]            alloc_one_hot;
  logic [SLOTS-1:0]            release_mask;

  assign alloc_one_hot = dut.free_first;
  assign release_mask  = dut.release_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      owned <= (owned | (job_fire ? alloc_one_hot : '0)) & ~release_mask;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job_fire && alloc_one_hot[slot]) begin
        slot_ring[slot] <= job_ring;
        slot_rob[slot]  <= job_rob;
        slot_list[slot] <= job_bp_list;
        slot_quant[slot] <= job_quant;
      end
    end
  end

  // BP reports at most the extra attempts that its job allows. The count is
  // otherwise free, also below the attempt that the pass started at.
  always @* begin
    if (!first && rst_n && bp_res_valid) assume (bp_res_extra <= slot_list[bp_slot]);
  end

  // ===========================================================================
  // Commit shadow
  // ===========================================================================
  // An SCL engine holds a commit from its commit pulse until it takes the job
  // or discards the tables, and its next set stays closed for the cycle after
  // either
  logic [LANES-1:0] committed;
  logic [LANES-1:0] guard;
  logic [LANES-1:0] enable_used;
  logic [LANES-1:0] able;
  logic [LANES-1:0] pick_expected;
  logic [      1:0] kind_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
      guard     <= '0;
    end else begin
      guard     <= scl_job_fire | scl_next_discard_pulse;
      committed <= (committed | dut.scl_commit_pulse) & ~(scl_job_fire | scl_next_discard_pulse);
    end
  end

  always_comb begin
    enable_used   = (scl_enable == 2'b00) ? 2'b01 : scl_enable;
    able          = enable_used & scl_next_free & ~committed & ~guard;
    pick_expected = 2'b00;
    kind_expected = 2'd0;
    if (able == 2'b01 || able == 2'b10) begin
      pick_expected = able;
    end else if (able == 2'b11) begin
      if (scl_busy[0] != scl_busy[1]) begin
        pick_expected = scl_busy[0] ? 2'b10 : 2'b01;
        kind_expected = 2'd1;
      end else if (!scl_busy[0] || scl_age[0] == scl_age[1]) begin
        pick_expected = 2'b01;
        kind_expected = 2'd3;
      end else begin
        pick_expected = (scl_age[1] > scl_age[0]) ? 2'b10 : 2'b01;
        kind_expected = 2'd2;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [1:0][15:0] held;
  logic             job_lost;
  logic             released_early;

  always_comb begin
    held = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (owned[slot]) held[slot_ring[slot]][slot_rob[slot]] = 1'b1;
    end
    if (res_valid) held[res_ring][res_rob] = 1'b1;
    job_lost = (outstanding & ~held) != '0;
    released_early = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (release_mask[slot] && outstanding[slot_ring[slot]][slot_rob[slot]] &&
          !(res_valid && res_ring == slot_ring[slot] && res_rob == slot_rob[slot]))
        released_early = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      // One result per accepted job
      a_result_expected : assert (!res_fire || outstanding[res_ring][res_rob]);
      a_job_not_lost : assert (!job_lost);
      a_release_reported : assert (!released_early);


      // A commit goes to an enabled engine whose next set is free, by the
      // choice rule, and an engine that can take the head job takes it
      a_commit_enabled_free : assert ((dut.scl_commit_pulse & ~able) == 2'b00);
      a_commit_rule :
      assert (dut.scl_commit_pulse == 2'b00 ||
              (dut.scl_commit_pulse == pick_expected && dut.scl_commit_kind == kind_expected));
      a_commit_when_able :
      assert (dut.commit_choice == '0 || able == 2'b00 || dut.scl_commit_pulse != 2'b00);

      // BP is released within its watchdog bound, behind at most one result
      // of each SCL engine
      a_bp_released : assert (!bp_busy || bp_age <= AGE_W'(BP_REPLY + OUT_WAIT));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always @(posedge clk) begin
      if (rst_n && !first) begin
        // SCL watchdog: the abort in the first cycle whose age has reached
        // the limit of the cycle before plus one, and never before
        a_scl_wdog_due :
        assert (!(scl_busy[lane] && scl_age[lane] >= AGE_W'(wdog_scl_last) + 1 &&
                  !scl_offered[lane] && !scl_abort_sent[lane]) || scl_abort_pulse[lane]);
        a_scl_wdog_late :
        assert (!scl_wdog_pulse[lane] ||
                (scl_age[lane] >= AGE_W'(wdog_scl_last) + 1 && !scl_offered[lane] &&
                 !scl_abort_sent[lane]));

        // Each SCL engine is released within its watchdog bound, behind at
        // most one result of each other engine
        a_scl_released :
        assert (!scl_busy[lane] ||
                scl_age[lane] <= scl_limit_top[lane] + AGE_W'(ABORT_REPLY + OUT_WAIT));
      end
    end
  end

  // Engine results take the output in turn: a result offered alone is taken
  // when the output is open, and one that waits sees at most one result of
  // each other engine taken in its place
  logic [2:0]      engine_res_valid;
  logic [2:0]      engine_res_ready;
  logic [2:0][1:0] passed_by;

  assign engine_res_valid = {bp_res_valid, scl_res_valid};
  assign engine_res_ready = {bp_res_ready, scl_res_ready};

  always @(posedge clk) begin
    for (int lane = 0; lane < 3; lane++) begin
      if (!rst_n || !engine_res_valid[lane] || engine_res_ready[lane]) passed_by[lane] <= '0;
      else if ((!res_valid || res_ready) && passed_by[lane] != 2'd3)
        passed_by[lane] <= passed_by[lane] + 2'd1;
    end
  end

  for (genvar lane = 0; lane < 3; lane++) begin : g_out
    always @(posedge clk) begin
      if (rst_n && !first) begin
        a_res_taken_alone :
        assert (!(engine_res_valid[lane] && (engine_res_valid & ~(3'b001 << lane)) == 3'b000 &&
                  (!res_valid || res_ready)) || engine_res_ready[lane]);
        a_res_turn : assert (!engine_res_valid[lane] || passed_by[lane] <= 2'd2);
      end
    end
  end

  // ===========================================================================
  // List mode
  // ===========================================================================
  // A job's BP_EXTRA is 0 until BP resolves the job or misses, and then the
  // count of that result. A slot's BP attempt is 0 until a BP store error,
  // and then the attempt whose reload failed. A store error that ends the
  // job changes it too, but the job is not offered again.
  logic [1:0][15:0][BP_LIST_W-1:0] extra_expected;
  logic [   SLOTS-1:0][BP_LIST_W-1:0] slot_attempt;

  always @(posedge clk) begin
    if (job_fire) extra_expected[job_ring][job_rob] <= '0;
    if (bp_res_fire && (bp_res_status == ST_OK || bp_res_status == ST_NOT_FOUND))
      extra_expected[slot_ring[bp_slot]][slot_rob[bp_slot]] <= bp_res_extra;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (job_fire && alloc_one_hot[slot]) slot_attempt[slot] <= '0;
      else if (bp_res_fire && bp_res_status == ST_ERR_ECC && bp_slot == SLOT_W'(slot))
        slot_attempt[slot] <= bp_res_extra;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      // BP_EXTRA carries the count of the job's own BP result, and 0 when
      // aborted
      a_result_bp_extra_kept :
      assert (!res_valid ||
              res_extra == ((res_status == ST_ABORTED) ? '0 : extra_expected[res_ring][res_rob]));

      // BP gets its job's BP_LIST, and resumes a retried pass at the attempt
      // whose reload failed
      a_bp_job_list : assert (!bp_job_valid || bp_job_list == slot_list[bp_job_slot]);
      a_bp_attempt_resumed : assert (!bp_job_valid || bp_job_attempt == slot_attempt[bp_job_slot]);
    end
  end

  // ===========================================================================
  // Adaptive quantization
  // ===========================================================================
  // The shift is followed for one job entry, named by two free inputs held
  // constant, so the proof holds for every entry without a shadow of each.
  // The entry's shift is the one of its last done from rate recovery, and 0
  // until the first. A retry's done replaces it.
  logic [Q_SHIFT_W-1:0]            watch_shift;
  logic [Q_SHIFT_W-1:0]            res_shift;
  logic                            res_reported;
  logic                            res_watched;

  assign res_shift    = res_data[Q_Q_SHIFT_LSB+:Q_SHIFT_W];
  assign res_reported = res_status == ST_OK || res_status == ST_NOT_FOUND;
  assign res_watched  = res_ring == watch_ring && res_rob == watch_rob;

  always @(posedge clk) begin
    if (job_fire && job_ring == watch_ring && job_rob == watch_rob) watch_shift <= '0;
    if (rst_n && rr_done_valid && slot_ring[rr_done_slot] == watch_ring &&
        slot_rob[rr_done_slot] == watch_rob)
      watch_shift <= rr_done_q_shift;
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      // Rate recovery gets the job's QUANT, and a record its job's shift
      // when it is OK or NOT_FOUND, 0 otherwise
      a_rr_start_quant : assert (!rr_start_valid || rr_start_quant == slot_quant[rr_start_slot]);
      a_result_q_shift :
      assert (!res_valid || !res_watched || res_shift == (res_reported ? watch_shift : '0));
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // The shadow agrees with the slot table, a sent slot is released in the
  // next cycle with its result at the output, a job without a result is
  // held by one slot only, and a running job is neither sent nor ended.
  logic unsent_unique;
  logic unsent_outstanding;
  logic sent_at_output;

  always_comb begin
    unsent_unique      = 1'b1;
    unsent_outstanding = 1'b1;
    sent_at_output     = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (owned[slot] && !dut.sent_reg[slot]) begin
        if (!outstanding[slot_ring[slot]][slot_rob[slot]]) unsent_outstanding = 1'b0;
        if (res_valid && res_ring == slot_ring[slot] && res_rob == slot_rob[slot])
          unsent_unique = 1'b0;
        for (int other = 0; other < SLOTS; other++) begin
          if (other != slot && owned[other] && !dut.sent_reg[other] &&
              slot_ring[other] == slot_ring[slot] && slot_rob[other] == slot_rob[slot])
            unsent_unique = 1'b0;
        end
      end
      if (owned[slot] && dut.sent_reg[slot]) begin
        if (!res_valid || res_ring != slot_ring[slot] || res_rob != slot_rob[slot] ||
            dut.fetch_reg[slot] || (dut.dispatch_valid_reg && dut.dispatch_slot_reg == SLOT_W'(slot)))
          sent_at_output = 1'b0;
      end
    end
  end

  // Engine state by name: SCL0, SCL1 and BP
  logic [2:0]             commit_valid_of;
  logic [2:0]             job_valid_of;
  logic [2:0]             built_of;
  logic [2:0]             cc_sent_of;
  logic [2:0]             run_valid_of;
  logic [2:0][SLOT_W-1:0] commit_slot_of;
  logic [2:0][SLOT_W-1:0] run_slot_of;
  logic [2:0][       1:0] target_of;
  logic [2:0]             building;

  always_comb begin
    commit_valid_of = {
      dut.u_bp.commit_valid, dut.g_scl[1].u_engine.commit_valid, dut.g_scl[0].u_engine.commit_valid
    };
    job_valid_of = {
      dut.u_bp.job_valid, dut.g_scl[1].u_engine.job_valid, dut.g_scl[0].u_engine.job_valid
    };
    built_of = {
      dut.u_bp.built_reg, dut.g_scl[1].u_engine.built_reg, dut.g_scl[0].u_engine.built_reg
    };
    cc_sent_of = {
      dut.u_bp.cc_sent_reg, dut.g_scl[1].u_engine.cc_sent_reg, dut.g_scl[0].u_engine.cc_sent_reg
    };
    run_valid_of = {
      dut.u_bp.run_valid, dut.g_scl[1].u_engine.run_valid, dut.g_scl[0].u_engine.run_valid
    };
    commit_slot_of = {
      dut.u_bp.commit_slot, dut.g_scl[1].u_engine.commit_slot, dut.g_scl[0].u_engine.commit_slot
    };
    run_slot_of = {
      dut.u_bp.run_slot, dut.g_scl[1].u_engine.run_slot, dut.g_scl[0].u_engine.run_slot
    };
    target_of = {CC_TARGET_BP, CC_TARGET_SCL1, CC_TARGET_SCL};
    building = commit_valid_of & cc_sent_of & ~built_of;
  end

  // The table request names an engine whose committed job waits for tables
  logic cc_offer_waiting;

  always_comb begin
    cc_offer_waiting = !dut.cc_valid_reg;
    for (int engine = 0; engine < 3; engine++) begin
      if (dut.cc_valid_reg && dut.cc_owner_reg == target_of[engine]
          && commit_valid_of[engine] && !cc_sent_of[engine])
        cc_offer_waiting = 1'b1;
    end
  end

  // Every slot index held with its valid names a slot of the build
  logic slots_in_range;

  always_comb begin
    slots_in_range = !dut.dispatch_valid_reg || dut.dispatch_slot_reg <= SLOT_W'(SLOTS - 1);
    for (int engine = 0; engine < 3; engine++) begin
      if (commit_valid_of[engine] && commit_slot_of[engine] > SLOT_W'(SLOTS - 1))
        slots_in_range = 1'b0;
      if (run_valid_of[engine] && run_slot_of[engine] > SLOT_W'(SLOTS - 1)) slots_in_range = 1'b0;
    end
  end

  // The age order of the busy slots is their allocation order, a strict
  // total order
  logic age_order;

  always_comb begin
    age_order = 1'b1;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = 0; second < SLOTS; second++) begin
        if (first != second && owned[first] && owned[second]) begin
          if (dut.u_queue.older_reg[first][second] == dut.u_queue.older_reg[second][first])
            age_order = 1'b0;
          for (int third = 0; third < SLOTS; third++) begin
            if (third != first && third != second && owned[third] &&
                dut.u_queue.older_reg[first][second] && dut.u_queue.older_reg[second][third] &&
                !dut.u_queue.older_reg[first][third])
              age_order = 1'b0;
          end
        end
      end
    end
  end

  // Each slot is in at most one place: the rate recovery offer, its queue,
  // one engine's commit, or one engine's run
  logic places_apart;
  logic places_owned;

  always_comb begin
    places_apart = 1'b1;
    places_owned = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      automatic
      logic
      at_dispatch = dut.dispatch_valid_reg && dut.dispatch_slot_reg == SLOT_W'(slot);
      automatic logic at_queue = owned[slot] && dut.queued_reg[slot];
      automatic logic [2:0] at_commit;
      automatic logic [2:0] at_run;
      for (int engine = 0; engine < 3; engine++) begin
        at_commit[engine] = commit_valid_of[engine] && commit_slot_of[engine] == SLOT_W'(slot);
        at_run[engine]    = run_valid_of[engine] && run_slot_of[engine] == SLOT_W'(slot);
      end
      if (3'(at_dispatch) + 3'(at_queue) + 3'($countones(
              at_commit
          )) + 3'($countones(
              at_run
          )) > 3'd1)
        places_apart = 1'b0;
      if ((at_dispatch || at_commit != '0 || at_run != '0) && (!owned[slot] || dut.sent_reg[slot]))
        places_owned = 1'b0;
      if (at_dispatch && (dut.fetch_reg[slot] || !(dut.dispatch_reg[slot] || dut.ended_reg[slot])))
        places_owned = 1'b0;
      if (owned[slot] && dut.queued_reg[slot] && dut.dispatch_reg[slot]) places_owned = 1'b0;
      if ((at_commit != '0 || at_run != '0) && dut.dispatch_reg[slot]) places_owned = 1'b0;
      if ((at_run != '0 || (job_valid_of & at_commit) != '0) && dut.fetch_reg[slot])
        places_owned = 1'b0;
      if ((at_run != '0 || (job_valid_of & at_commit) != '0) && dut.ended_reg[slot])
        places_owned = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      s_slots_in_range : assert (slots_in_range);
      s_age_order : assert (age_order);
      s_offer_built : assert ((job_valid_of & ~(commit_valid_of & built_of & cc_sent_of)) == '0);
      s_built_sent : assert ((built_of & ~cc_sent_of) == '0);
      s_cc_open : assert (cc_open == dut.build_busy_reg);
      s_cc_valid : assert (cc_offer_waiting);
      s_cc_building : assert ($countones(building) <= 1);
      s_cc_busy : assert (dut.build_busy_reg == (building != '0));
      s_places_apart : assert (places_apart);
      s_places_owned : assert (places_owned);
      s_owned : assert (owned == dut.busy_reg);
      s_unsent_unique : assert (unsent_unique);
      s_unsent_outstanding : assert (unsent_outstanding);
      s_sent_at_output : assert (sent_at_output);
      s_output_outstanding : assert (!res_valid || outstanding[res_ring][res_rob]);
      s_scl_run : assert (scl_busy == run_valid_of[1:0]);
      s_bp_run : assert (bp_busy == run_valid_of[2]);
      s_bp_slot : assert (!bp_busy || bp_slot == run_slot_of[2]);
      s_bp_to_bp :
      assert ((!commit_valid_of[2] || dut.to_bp_reg[commit_slot_of[2]]) &&
              (!run_valid_of[2] || dut.to_bp_reg[run_slot_of[2]]));
      s_committed : assert (committed == commit_valid_of[1:0]);
      s_guard :
      assert (guard == {dut.g_scl[1].u_engine.swap_guard_reg, dut.g_scl[0].u_engine.swap_guard_reg});
      s_fetching :
      assert (fetching == dut.fetch_reg && (fetching & ~owned) == '0 &&
              (fetching & dut.filled_reg) == '0 && (fetching & dut.dispatch_reg) == '0);
      s_start_order :
      assert (!(scl_busy == 2'b11) ||
              (dut.start_tie_reg == (scl_age[0] == scl_age[1]) &&
               dut.scl1_first_reg == (scl_age[1] > scl_age[0])));
    end
  end

  for (genvar engine = 0; engine < 3; engine++) begin : g_engine
    always @(posedge clk) begin
      if (rst_n && !first) begin
        s_cc_owner : assert (!building[engine] || dut.build_owner_reg == target_of[engine]);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_scl_lane
    always @(posedge clk) begin
      if (rst_n && !first) begin
        s_scl_age :
        assert (!scl_busy[lane] ||
                (dut.g_scl[lane].u_engine.cycles_reg == 20'(scl_age[lane]) && scl_age[lane] != '1));
        s_scl_abort_sent :
        assert (!scl_busy[lane] || dut.g_scl[lane].u_engine.abort_sent_reg ==
                (scl_abort_sent[lane] || scl_abort_pulse[lane]));
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n && !first && owned[slot]) begin
        s_slot_id :
        assert (dut.ring_reg[slot] == slot_ring[slot] && dut.rob_reg[slot] == slot_rob[slot]);
        s_slot_list : assert (dut.bp_list_reg[slot] == slot_list[slot]);
        s_slot_quant : assert (dut.quant_reg[slot] == slot_quant[slot]);
      end
      if (rst_n && !first && owned[slot] && !dut.sent_reg[slot]) begin
        s_slot_attempt : assert (dut.attempt_reg[slot] == slot_attempt[slot]);
        s_slot_extra :
        assert (dut.bp_extra_reg[slot] == extra_expected[slot_ring[slot]][slot_rob[slot]]);
        s_slot_shift :
        assert (slot_ring[slot] != watch_ring || slot_rob[slot] != watch_rob ||
                dut.q_shift_reg[slot] == watch_shift);
        s_slot_extra_before_miss :
        assert (!dut.to_bp_reg[slot] || extra_expected[slot_ring[slot]][slot_rob[slot]] == '0);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && !first) begin
      c_bp_result : cover (res_fire && res_engine == ENG_BP && res_status == ST_OK);
      c_scl_after_miss :
      cover (res_fire && res_engine == ENG_SCL && res_data[Q_BP_CLASS_LSB+:3] == BPC_RESOLVED);
      c_scl1_result : cover (res_fire && res_engine == ENG_SCL1 && res_status == ST_OK);
      c_both_scl_busy : cover (scl_busy == 2'b11);
      c_retry : cover (res_fire && res_data[Q_RETRIED_LSB] && res_status == ST_OK);
      c_abort_engine : cover (res_fire && res_engine != ENG_NONE && res_status == ST_ABORTED);
      c_abort_queued : cover (res_fire && res_engine == ENG_NONE && res_status == ST_ABORTED);
      c_watchdog : cover (res_fire && res_status == ST_ERR_WATCHDOG);
      c_watchdog_lowered :
      cover (scl_wdog_pulse[0] && scl_age[0] > AGE_W'(wdog_scl_last) + 1);
      c_full : cover (!job_ready && outstanding[0] != '0 && outstanding[1] != '0);
      c_bp_extra : cover (res_fire && res_engine == ENG_BP && res_status == ST_OK && res_extra != '0);
      c_scl_extra :
      cover (res_fire && res_engine != ENG_BP && res_status == ST_OK && res_extra != '0);
      c_bp_resumed : cover (bp_job_fire && bp_job_attempt != '0);
      c_q_shift_retried :
      cover (res_fire && res_data[Q_RETRIED_LSB] && res_status == ST_OK && res_shift != '0);
      c_q_shift_watched : cover (res_fire && res_watched && res_reported && res_shift != '0);
      c_q_shift_empty :
      cover (res_fire && res_engine == ENG_NONE && res_status == ST_NOT_FOUND && res_shift != '0);
    end
  end

endmodule

`default_nettype wire
