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
    input logic        res_ready,
    input logic        abort_hp,
    input logic        abort_np,
    input logic        rr_start_ready,
    input logic        rr_done_valid,
    input logic [ 2:0] rr_done_index,
    input logic [ 1:0] rr_done_err,
    input logic        rr_done_all_zero,
    input logic        cc_req_ready,
    input logic        cc_done_pulse,
    input logic        scl_next_free,
    input logic        scl_job_ready,
    input logic        scl_res_valid,
    input logic [ 1:0] scl_res_code,
    input logic [19:0] wdog_scl,
    input logic        bp_next_free,
    input logic        bp_job_ready,
    input logic        bp_res_valid,
    input logic [ 1:0] bp_res_code
);

  `include "tmg_defs.vh"

  localparam int AGE_W = 5;
  localparam int PROOF_SLOTS = 2;

  // The job runs on shared definitions built with two slots
  if (SLOTS != PROOF_SLOTS) begin : g_slots_not_reduced
    bsched_jobs_needs_two_slots u_unsupported ();
  end

  logic [SLOT_W-1:0] rr_done_slot;

  assign rr_done_slot = rr_done_index[SLOT_W-1:0];

  logic                job_ready;
  logic [   JOB_W-1:0] job_data;
  logic                res_valid;
  logic [RESULT_W-1:0] res_data;
  logic                rr_start_valid;
  logic [  SLOT_W-1:0] rr_start_slot;
  logic                rr_done_ready;
  logic                cc_req_valid;
  logic [         1:0] cc_req_target;
  logic                scl_next_discard_pulse;
  logic                scl_job_valid;
  logic [  SLOT_W-1:0] scl_job_slot;
  logic                scl_res_ready;
  logic [         7:0] scl_res_status;
  logic                scl_abort_pulse;
  logic                scl_wdog_pulse;
  logic                bp_next_discard_pulse;
  logic                bp_job_valid;
  logic [  SLOT_W-1:0] bp_job_slot;
  logic                bp_res_ready;
  logic [         7:0] bp_res_status;
  logic                bp_abort_pulse;

  // Engine status codes that the engines return
  function automatic logic [7:0] status_of(logic [1:0] code);
    case (code)
      2'd0:    return ST_OK;
      2'd1:    return ST_NOT_FOUND;
      2'd2:    return ST_ERR_ECC;
      default: return ST_ABORTED;
    endcase
  endfunction

  assign scl_res_status = status_of(scl_res_code);
  assign bp_res_status  = status_of(bp_res_code);

  always_comb begin
    job_data                       = '0;
    job_data[J_RING_LSB]           = job_ring;
    job_data[J_ROB_LSB+:ROB_W]     = job_rob;
    job_data[J_TYPE_LSB+:4]        = JOB_DCI;
    job_data[J_LOG2N_LSB+:LOG2N_W] = 4'd9;
    job_data[J_BP_EN_LSB]          = job_bp_en;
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
      .rr_done_valid         (rr_done_valid),
      .rr_done_ready         (rr_done_ready),
      .rr_done_slot          (rr_done_slot),
      .rr_done_err           (rr_done_err),
      .rr_done_all_zero      (rr_done_all_zero),
      .cc_req_valid          (cc_req_valid),
      .cc_req_ready          (cc_req_ready),
      .cc_req_target         (cc_req_target),
      .cc_req_type           (),
      .cc_req_log2n          (),
      .cc_req_k              (),
      .cc_req_e              (),
      .cc_done_pulse         (cc_done_pulse),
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
      .scl_res_found         (1'b1),
      .scl_res_rnti_idx      (2'd0),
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
      .bp_res_valid          (bp_res_valid),
      .bp_res_ready          (bp_res_ready),
      .bp_res_status         (bp_res_status),
      .bp_res_found          (1'b1),
      .bp_res_rnti_idx       (2'd0),
      .bp_res_iters          (6'd1),
      .bp_res_class          (BPC_RESOLVED),
      .bp_res_payload        ('0),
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
  logic                   scl_job_fire;
  logic                   scl_res_fire;
  logic                   bp_job_fire;
  logic                   bp_res_fire;
  logic                   res_ring;
  logic [ROB_W-1:0]       res_rob;
  logic [      1:0][15:0] outstanding;
  logic [SLOTS-1:0]       fetching;
  logic                   cc_open;
  logic                   scl_busy;
  logic                   bp_busy;
  logic [AGE_W-1:0]       scl_age;
  logic [AGE_W-1:0]       bp_age;
  logic                   scl_offered;
  logic                   scl_abort_sent;
  logic [AGE_W-1:0]       scl_abort_age;
  logic [AGE_W-1:0]       stall;
  logic                   job_valid_last;
  logic                   job_ready_last;
  logic [      5:0]       job_last;
  logic                   scl_hold;
  logic [      1:0]       scl_code_last;
  logic                   bp_hold;
  logic [      1:0]       bp_code_last;

  assign job_fire      = job_valid && job_ready;
  assign res_fire      = res_valid && res_ready;
  assign rr_start_fire = rr_start_valid && rr_start_ready;
  assign cc_fire       = cc_req_valid && cc_req_ready;
  assign scl_job_fire  = scl_job_valid && scl_job_ready;
  assign scl_res_fire  = scl_res_valid && scl_res_ready;
  assign bp_job_fire   = bp_job_valid && bp_job_ready;
  assign bp_res_fire   = bp_res_valid && bp_res_ready;
  assign res_ring      = res_data[Q_RING_LSB];
  assign res_rob       = res_data[Q_ROB_LSB+:ROB_W];

  always @(posedge clk) begin
    job_valid_last <= job_valid && !first;
    job_ready_last <= job_ready;
    job_last       <= {job_bp_en, job_rob, job_ring};
    scl_hold       <= scl_res_valid && !scl_res_ready && !first;
    scl_code_last  <= scl_res_code;
    bp_hold        <= bp_res_valid && !bp_res_ready && !first;
    bp_code_last   <= bp_res_code;
    if (!rst_n) begin
      outstanding    <= '0;
      fetching       <= '0;
      cc_open        <= 1'b0;
      scl_busy       <= 1'b0;
      bp_busy        <= 1'b0;
      scl_age        <= '0;
      bp_age         <= '0;
      scl_offered    <= 1'b0;
      scl_abort_sent <= 1'b0;
      scl_abort_age  <= '0;
      stall          <= '0;
    end else begin
      if (res_fire) outstanding[res_ring][res_rob] <= 1'b0;
      if (job_fire) outstanding[job_ring][job_rob] <= 1'b1;
      if (rr_start_fire) fetching[rr_start_slot] <= 1'b1;
      if (rr_done_valid) fetching[rr_done_slot] <= 1'b0;
      if (cc_fire) cc_open <= 1'b1;
      if (cc_done_pulse) cc_open <= 1'b0;
      stall <= (res_valid && !res_ready) ? stall + 1'b1 : '0;

      // SCL run: age counts from the cycle after the engine takes the job
      if (scl_job_fire) begin
        scl_busy       <= 1'b1;
        scl_age        <= '0;
        scl_offered    <= 1'b0;
        scl_abort_sent <= 1'b0;
      end else if (scl_res_fire) begin
        scl_busy <= 1'b0;
      end else if (scl_busy) begin
        if (scl_age != '1) scl_age <= scl_age + 1'b1;
        if (scl_res_valid) scl_offered <= 1'b1;
        if (scl_abort_pulse) scl_abort_sent <= 1'b1;
      end
      if (scl_abort_pulse) scl_abort_age <= '0;
      else if (scl_abort_age != '1) scl_abort_age <= scl_abort_age + 1'b1;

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
  always @* begin
    if (!first && rst_n) begin
      if (job_valid_last && !job_ready_last) begin
        assume (job_valid);
        assume ({job_bp_en, job_rob, job_ring} == job_last);
      end
      if (job_valid) begin
        assume (!outstanding[job_ring][job_rob] ||
                (res_fire && res_ring == job_ring && res_rob == job_rob));
      end
      assume (rr_done_index == 3'(rr_done_slot));
      if (rr_done_valid) assume (fetching[rr_done_slot]);
      if (cc_done_pulse) assume (cc_open);
      assume (wdog_scl <= 20'(WDOG_MAX));
      if (scl_res_valid) assume (scl_busy && !scl_job_fire);
      if (scl_hold) assume (scl_res_valid && scl_res_code == scl_code_last);
      if (scl_busy && scl_abort_sent && scl_abort_age >= AGE_W'(ABORT_REPLY))
        assume (scl_res_valid);
      if (bp_res_valid) assume (bp_busy && !bp_job_fire);
      if (bp_hold) assume (bp_res_valid && bp_res_code == bp_code_last);
      if (bp_busy && bp_age >= AGE_W'(BP_REPLY)) assume (bp_res_valid);
      if (stall >= AGE_W'(STALL_MAX)) assume (res_ready);
    end
  end

  always @(posedge clk) begin
    if (!first) assume (wdog_scl == $past(wdog_scl));
  end

`ifdef COVER_ENV
  // The cover traces are searched with every ready high, which shortens the
  // search and leaves each trace valid in the full environment
  always @* begin
    if (!first) begin
      assume (res_ready && rr_start_ready && cc_req_ready);
      assume (scl_next_free && bp_next_free && scl_job_ready && bp_job_ready);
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

      // SCL watchdog: the abort by a + WDOG_SCL + 2, and never before
      a_scl_wdog_due :
      assert (!(scl_busy && scl_age == AGE_W'(wdog_scl) + 1 && !scl_offered &&
                                 !scl_abort_sent) || scl_abort_pulse);
      a_scl_wdog_late :
      assert (!scl_wdog_pulse || (scl_age == AGE_W'(wdog_scl) + 1 && !scl_offered));

      // An offered engine result waits only for the output
      a_scl_res_taken : assert (!(scl_res_valid && (!res_valid || res_ready)) || scl_res_ready);
      a_bp_res_taken :
      assert (!(bp_res_valid && !scl_res_valid && (!res_valid || res_ready)) || bp_res_ready);

      // Each engine is released within its watchdog bound
      a_scl_released :
      assert (!scl_busy || scl_age <= AGE_W'(wdog_scl) + AGE_W'(ABORT_REPLY + STALL_MAX + 2));
      a_bp_released : assert (!bp_busy || bp_age <= AGE_W'(BP_REPLY + STALL_MAX + 2));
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
      automatic
      logic
      at_scl_commit = dut.u_scl.commit_valid && dut.commit_slot_reg == SLOT_W'(slot);
      automatic
      logic
      at_bp_commit = dut.u_bp.commit_valid && dut.bp_commit_slot_reg == SLOT_W'(slot);
      automatic logic at_scl_run = dut.run_valid_reg && dut.run_slot_reg == SLOT_W'(slot);
      automatic logic at_bp_run = dut.bp_run_valid_reg && dut.bp_run_slot_reg == SLOT_W'(slot);
      automatic logic at_queue = owned[slot] && dut.queued_reg[slot];
      if (3'(at_dispatch) + 3'(at_scl_commit) + 3'(at_bp_commit) + 3'(at_scl_run) + 3'(at_bp_run) +
          3'(at_queue) > 3'd1)
        places_apart = 1'b0;
      if ((at_dispatch || at_scl_commit || at_bp_commit || at_scl_run || at_bp_run) &&
          (!owned[slot] || dut.sent_reg[slot]))
        places_owned = 1'b0;
      if (at_dispatch && (dut.fetch_reg[slot] || !(dut.dispatch_reg[slot] || dut.ended_reg[slot])))
        places_owned = 1'b0;
      if (owned[slot] && dut.queued_reg[slot] && dut.dispatch_reg[slot]) places_owned = 1'b0;
      if ((at_scl_commit || at_bp_commit || at_scl_run || at_bp_run) && dut.dispatch_reg[slot])
        places_owned = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      s_scl_offer_built :
      assert (!dut.u_scl.job_valid ||
                                  (dut.u_scl.commit_valid && dut.u_scl.built_reg && dut.u_scl.cc_sent_reg));
      s_bp_offer_built :
      assert (!dut.u_bp.job_valid ||
                                 (dut.u_bp.commit_valid && dut.u_bp.built_reg && dut.u_bp.cc_sent_reg));
      s_scl_built_sent : assert (!dut.u_scl.built_reg || dut.u_scl.cc_sent_reg);
      s_bp_built_sent : assert (!dut.u_bp.built_reg || dut.u_bp.cc_sent_reg);
      s_cc_open : assert (!cc_open || (dut.cc_busy_reg && !dut.cc_valid_reg));
      s_cc_valid : assert (!dut.cc_valid_reg || (dut.cc_busy_reg && !cc_open));
      s_cc_owner :
      assert (dut.cc_busy_reg == (dut.cc_owner_bp_reg ?
          (dut.u_bp.commit_valid && dut.u_bp.cc_sent_reg && !dut.u_bp.built_reg) :
          (dut.u_scl.commit_valid && dut.u_scl.cc_sent_reg && !dut.u_scl.built_reg)));
      s_cc_scl_waits :
      assert (!(dut.u_scl.commit_valid && dut.u_scl.cc_sent_reg && !dut.u_scl.built_reg) ||
                               (dut.cc_busy_reg && !dut.cc_owner_bp_reg));
      s_cc_bp_waits :
      assert (!(dut.u_bp.commit_valid && dut.u_bp.cc_sent_reg && !dut.u_bp.built_reg) ||
                              (dut.cc_busy_reg && dut.cc_owner_bp_reg));
      s_cc_one :
      assert (!(dut.u_bp.commit_valid && dut.u_bp.cc_sent_reg && !dut.u_bp.built_reg &&
                           dut.u_scl.commit_valid && dut.u_scl.cc_sent_reg && !dut.u_scl.built_reg));
      s_places_apart : assert (places_apart);
      s_places_owned : assert (places_owned);
      s_owned : assert (owned == dut.busy_reg);
      s_unsent_unique : assert (unsent_unique);
      s_unsent_outstanding : assert (unsent_outstanding);
      s_sent_at_output : assert (sent_at_output);
      s_output_outstanding : assert (!res_valid || outstanding[res_ring][res_rob]);
      s_scl_run : assert (scl_busy == dut.run_valid_reg);
      s_bp_run : assert (bp_busy == dut.bp_run_valid_reg);
      s_scl_run_slot :
      assert (!scl_busy || (owned[dut.run_slot_reg] && !dut.sent_reg[dut.run_slot_reg] &&
                                             !dut.ended_reg[dut.run_slot_reg]));
      s_bp_run_slot :
      assert (!bp_busy || (owned[dut.bp_run_slot_reg] &&
                                           !dut.sent_reg[dut.bp_run_slot_reg] &&
                                           !dut.ended_reg[dut.bp_run_slot_reg]));
      s_runs_apart : assert (!(scl_busy && bp_busy && dut.run_slot_reg == dut.bp_run_slot_reg));
      s_fetching :
      assert (fetching == dut.fetch_reg && (fetching & ~owned) == '0 &&
                           (fetching & dut.filled_reg) == '0 && (fetching & dut.dispatch_reg) == '0);
      s_scl_offer :
      assert (!dut.offer_reg || (owned[dut.commit_slot_reg] &&
                                               !dut.sent_reg[dut.commit_slot_reg] &&
                                               !dut.ended_reg[dut.commit_slot_reg] &&
                                               !dut.fetch_reg[dut.commit_slot_reg]));
      s_bp_offer :
      assert (!dut.bp_offer_reg || (owned[dut.bp_commit_slot_reg] &&
                                                 !dut.sent_reg[dut.bp_commit_slot_reg] &&
                                                 !dut.ended_reg[dut.bp_commit_slot_reg] &&
                                                 !dut.fetch_reg[dut.bp_commit_slot_reg]));
      s_scl_run_idle : assert (!scl_busy || !dut.fetch_reg[dut.run_slot_reg]);
      s_bp_run_idle : assert (!bp_busy || !dut.fetch_reg[dut.bp_run_slot_reg]);
      s_engines_apart :
      assert (!(dut.offer_reg && bp_busy && dut.commit_slot_reg == dut.bp_run_slot_reg) &&
                                !(dut.bp_offer_reg && scl_busy && dut.bp_commit_slot_reg == dut.run_slot_reg) &&
                                !(dut.offer_reg && dut.bp_offer_reg &&
                                  dut.commit_slot_reg == dut.bp_commit_slot_reg));
      s_scl_age : assert (!scl_busy || (dut.u_scl.cycles_reg == 20'(scl_age) && scl_age != '1));
      s_scl_abort_sent :
      assert (!scl_busy || dut.u_scl.abort_sent_reg == (scl_abort_sent || scl_abort_pulse));
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n && !first && owned[slot]) begin
        s_slot_id :
        assert (dut.ring_reg[slot] == slot_ring[slot] && dut.rob_reg[slot] == slot_rob[slot]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  logic [1:0] res_engine;
  logic [7:0] res_status;

  assign res_engine = res_data[Q_ENGINE_LSB+:2];
  assign res_status = res_data[Q_STATUS_LSB+:8];

  always @(posedge clk) begin
    if (rst_n && !first) begin
      c_bp_result : cover (res_fire && res_engine == ENG_BP && res_status == ST_OK);
      c_scl_after_miss :
      cover (res_fire && res_engine == ENG_SCL && res_data[Q_BP_CLASS_LSB+:3] == BPC_RESOLVED);
      c_retry : cover (res_fire && res_data[Q_RETRIED_LSB] && res_status == ST_OK);
      c_abort_engine : cover (res_fire && res_engine != ENG_NONE && res_status == ST_ABORTED);
      c_abort_queued : cover (res_fire && res_engine == ENG_NONE && res_status == ST_ABORTED);
      c_watchdog : cover (res_fire && res_status == ST_ERR_WATCHDOG);
      c_full : cover (!job_ready && outstanding[0] != '0 && outstanding[1] != '0);
    end
  end

endmodule

`default_nettype wire
