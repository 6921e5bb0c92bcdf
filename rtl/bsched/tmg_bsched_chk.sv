// ---------------------------------------------------------------------------
// tmg_bsched_chk.sv : scheduler handshakes, slots, results and fairness
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bsched_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         job_valid,
    input wire         job_ready,
    input wire [274:0] job_data,
    input wire         res_valid,
    input wire         res_ready,
    input wire [214:0] res_data,
    input wire         rr_start_valid,
    input wire         rr_start_ready,
    input wire [  2:0] rr_start_slot,
    input wire [ 39:0] rr_start_in_addr,
    input wire         rr_start_link,
    input wire [ 39:0] rr_start_link_addr,
    input wire [ 13:0] rr_start_e,
    input wire [  3:0] rr_start_log2n,
    input wire [ 10:0] rr_start_k,
    input wire         rr_start_quant,
    input wire         rr_done_valid,
    input wire         rr_done_ready,
    input wire [  2:0] rr_done_slot,
    input wire [  1:0] rr_done_err,
    input wire         rr_done_all_zero,
    input wire [  3:0] rr_done_q_shift,
    input wire         cc_req_valid,
    input wire         cc_req_ready,
    input wire [ 34:0] cc_req_payload,
    input wire         cc_done_pulse,
    input wire [  1:0] scl_enable,
    input wire [  1:0] scl_next_free,
    input wire [  1:0] scl_job_valid,
    input wire [  1:0] scl_job_ready,
    input wire [  5:0] scl_job_slot,
    input wire [175:0] scl_job_payload,
    input wire [  1:0] scl_res_valid,
    input wire [  1:0] scl_res_ready,
    input wire [329:0] scl_res_payload,
    input wire [  1:0] scl_abort_pulse,
    input wire [  1:0] scl_wdog_pulse,
    input wire [ 19:0] wdog_scl,
    input wire         bp_job_valid,
    input wire         bp_job_ready,
    input wire [  2:0] bp_job_slot,
    input wire [116:0] bp_job_payload,
    input wire         bp_res_valid,
    input wire         bp_res_ready,
    input wire [  7:0] bp_res_status,
    input wire [157:0] bp_res_payload,
    input wire         bp_abort_pulse,
    input wire         bp_next_discard_pulse,
    input wire [  1:0] scl_next_discard_pulse,
    input wire [  7:0] alloc_one_hot,
    input wire [  7:0] release_mask,
    input wire         commit_fire,
    input wire [  7:0] commit_choice,
    input wire [  1:0] scl_commit_pulse,
    input wire [  1:0] scl_commit_kind,
    input wire [  7:0] hp_mask,
    input wire [  7:0] np_head,
    input wire [  7:0] hp_ready,
    input wire         bp_commit_fire,
    input wire [  7:0] bp_commit_choice,
    input wire [  7:0] bp_np_head,
    input wire [  7:0] bp_hp_ready,
    input wire         bp_miss,
    input wire [  2:0] bp_run_slot
);

  `include "tmg_defs.vh"
  `include "tmg_chk.svh"

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam int PASS_LIMIT = 8;
  localparam int STARTS_MAX = 2;
  localparam int AGE_W = 21;
  localparam int STAMP_W = 32;
  localparam int LANES = 2;
  localparam int JOB_PAYLOAD_W = 88;
  localparam int RES_PAYLOAD_W = 165;

  // Engine indices of the table shadow: SCL0, SCL1, BP
  localparam int TABLE_BP = 2;
  localparam int TABLES = 3;

  // Commit kinds
  localparam logic [1:0] KIND_ONLY = 2'd0;
  localparam logic [1:0] KIND_IDLE = 2'd1;
  localparam logic [1:0] KIND_EARLIER = 2'd2;
  localparam logic [1:0] KIND_TIE = 2'd3;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  logic               job_fire;
  logic               res_fire;
  logic               rr_start_fire;
  logic               rr_done_fire;
  logic               cc_fire;
  logic [  LANES-1:0] scl_job_fire;
  logic [  LANES-1:0] scl_res_fire;
  logic               bp_job_fire;
  logic               bp_res_fire;
  logic [        7:0] owned;
  logic [        7:0] fetching;
  logic [        7:0] filled;
  logic [        1:0] starts           [       0:7];
  logic [       15:0] outstanding      [       0:1];
  logic               cc_open;
  logic [        1:0] cc_target;
  logic [        1:0] cc_table;
  logic [        2:0] cc_slot;
  logic [ TABLES-1:0] committed;
  logic [        2:0] committed_slot   [0:TABLES-1];
  logic [ TABLES-1:0] requested;
  logic [ TABLES-1:0] tables;
  logic [        2:0] table_slot       [0:TABLES-1];
  logic [ TABLES-1:0] wanting;
  logic [ TABLES-1:0] cc_granted;
  logic [ TABLES-1:0] waiting_last;
  logic [STAMP_W-1:0] cycle;
  logic [STAMP_W-1:0] wait_since       [0:TABLES-1];
  logic               cc_scl_first;
  logic [  LANES-1:0] scl_busy;
  logic [        2:0] scl_slot         [ 0:LANES-1];
  logic [  LANES-1:0] scl_expired;
  logic [  LANES-1:0] scl_guard;
  logic [  AGE_W-1:0] scl_age          [ 0:LANES-1];
  logic [       19:0] wdog_scl_last;
  logic [  LANES-1:0] scl_offered;
  logic [  LANES-1:0] scl_abort_sent;
  logic               bp_busy;
  logic [        2:0] bp_slot;
  logic [        3:0] passes           [       0:7];
  logic [STAMP_W-1:0] stamp;
  logic [STAMP_W-1:0] slot_stamp       [       0:7];
  logic               job_ring;
  logic [        3:0] job_rob;
  logic               res_ring;
  logic [        3:0] res_rob;
  logic [        1:0] res_engine;
  logic [        2:0] res_class;
  logic [        7:0] res_status;
  logic               commit_hp;
  logic               bp_commit_hp;
  logic [        2:0] head_slot;
  logic [        2:0] bp_head_slot;
  logic [        3:0] passes_now;
  logic [        3:0] bp_passes_now;
  logic               slot_ring        [       0:7];
  logic [        3:0] slot_rob         [       0:7];
  logic [        7:0] res_match;
  logic [        7:0] offered;
  logic [       15:0] held             [       0:1];
  logic               held_lost;
  logic               released_early;
  logic [  LANES-1:0] enable_used;
  logic [  LANES-1:0] scl_open;
  logic [  LANES-1:0] scl_able;
  logic [  LANES-1:0] pick_expected;
  logic [        1:0] kind_expected;
  logic [        2:0] engine_res_valid;
  logic [        2:0] engine_res_ready;
  logic [        1:0] passed_by        [       0:2];
  logic [        1:0] slot_list        [       0:7];
  logic [        1:0] slot_attempt     [       0:7];
  logic [        1:0] extra_expected   [0:1][0:15];
  logic [        1:0] job_list;
  logic [        1:0] res_extra;
  logic [        1:0] bp_job_list;
  logic [        1:0] bp_job_attempt;
  logic               bp_res_found;
  logic [        1:0] bp_res_extra;
  logic               slot_quant       [       0:7];
  logic [        3:0] shift_expected   [0:1][0:15];
  logic [        3:0] res_shift;

  function automatic logic [2:0] index_of(input logic [7:0] one_hot);
    index_of = 3'd0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (one_hot[bit_index]) index_of = index_of | 3'(bit_index);
    end
  endfunction

  function automatic int table_of(input logic [1:0] target);
    case (target)
      CC_TARGET_SCL1: table_of = 1;
      CC_TARGET_BP:   table_of = TABLE_BP;
      default:        table_of = 0;
    endcase
  endfunction

  assign job_fire = job_valid && job_ready;
  assign res_fire = res_valid && res_ready;
  assign rr_start_fire = rr_start_valid && rr_start_ready;
  assign rr_done_fire = rr_done_valid && rr_done_ready;
  assign cc_fire = cc_req_valid && cc_req_ready;
  assign scl_job_fire = scl_job_valid & scl_job_ready;
  assign scl_res_fire = scl_res_valid & scl_res_ready;
  assign bp_job_fire = bp_job_valid && bp_job_ready;
  assign bp_res_fire = bp_res_valid && bp_res_ready;
  assign job_ring = job_data[J_RING_LSB];
  assign job_rob = job_data[J_ROB_LSB+:4];
  assign res_ring = res_data[Q_RING_LSB];
  assign res_rob = res_data[Q_ROB_LSB+:4];
  assign res_engine = res_data[Q_ENGINE_LSB+:2];
  assign res_class = res_data[Q_BP_CLASS_LSB+:3];
  assign res_status = res_data[Q_STATUS_LSB+:8];
  assign res_extra = res_data[Q_BP_EXTRA_LSB+:BP_LIST_W];
  assign res_shift = res_data[Q_Q_SHIFT_LSB+:Q_SHIFT_W];
  assign job_list = job_data[J_BP_LIST_LSB+:BP_LIST_W];
  assign bp_job_attempt = bp_job_payload[0+:BP_LIST_W];
  assign bp_job_list = bp_job_payload[BP_LIST_W+:BP_LIST_W];
  assign bp_res_extra = bp_res_payload[PAYLOAD_W+:BP_LIST_W];
  assign bp_res_found = bp_res_payload[PAYLOAD_W+BP_LIST_W+BP_CLASS_W+BP_ITER_W+2];
  assign commit_hp = (commit_choice & hp_mask) != 8'd0;
  assign bp_commit_hp = (bp_commit_choice & hp_mask) != 8'd0;
  assign head_slot = index_of(np_head);
  assign bp_head_slot = index_of(bp_np_head);
  assign passes_now = passes[head_slot];
  assign bp_passes_now = passes[bp_head_slot];
  assign offered = rr_start_valid ? (8'd1 << rr_start_slot) : 8'd0;
  assign cc_target = cc_req_payload[34:33];
  assign wanting = committed & ~requested;
  assign cc_granted = cc_fire ? (TABLES'(1) << table_of(cc_target)) : '0;
  assign engine_res_valid = {bp_res_valid, scl_res_valid};
  assign engine_res_ready = {bp_res_ready, scl_res_ready};

  // Results of other engines taken while an engine result waits with the
  // output open
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 3; lane++) begin
      if (!rst_n || !engine_res_valid[lane] || engine_res_ready[lane]) begin
        passed_by[lane] <= '0;
      end else if ((!res_valid || res_ready) && (passed_by[lane] != 2'd3)) begin
        passed_by[lane] <= passed_by[lane] + 2'd1;
      end
    end
  end

  // Slot of each job, read while the slot is owned
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 8; slot++) begin
      if (job_fire && alloc_one_hot[slot]) begin
        slot_ring[slot]  <= job_ring;
        slot_rob[slot]   <= job_rob;
        slot_stamp[slot] <= stamp;
        slot_list[slot]  <= job_list;
        slot_quant[slot] <= job_data[J_QUANT_LSB];
      end
    end
  end

  // Adaptive mode: a job's shift is the one of its last done from rate
  // recovery, and 0 until the first
  always_ff @(posedge clk) begin
    if (job_fire) shift_expected[job_ring][job_rob] <= '0;
    if (rr_done_fire)
      shift_expected[slot_ring[rr_done_slot]][slot_rob[rr_done_slot]] <= rr_done_q_shift;
  end

  // List mode: a job's BP_EXTRA is 0 until BP resolves the job or misses, and
  // then the count of that result. A slot's BP attempt is 0 until a BP store
  // error, and then the attempt whose reload failed.
  always_ff @(posedge clk) begin
    if (job_fire) extra_expected[job_ring][job_rob] <= '0;
    if (bp_res_fire && (((bp_res_status == ST_OK) && bp_res_found)
                        || (bp_res_status == ST_NOT_FOUND)))
      extra_expected[slot_ring[bp_slot]][slot_rob[bp_slot]] <= bp_res_extra;
    for (int slot = 0; slot < 8; slot++) begin
      if (job_fire && alloc_one_hot[slot]) begin
        slot_attempt[slot] <= '0;
      end else if (bp_res_fire && (bp_res_status == ST_ERR_ECC) && (bp_slot == 3'(slot))) begin
        slot_attempt[slot] <= bp_res_extra;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < 8; slot++) begin
      res_match[slot] = owned[slot] && (slot_ring[slot] == res_ring) && (slot_rob[slot] == res_rob);
    end
  end

  // Jobs held in a slot or in the output register
  always_comb begin
    held[0] = '0;
    held[1] = '0;
    for (int slot = 0; slot < 8; slot++) begin
      if (owned[slot]) held[slot_ring[slot]][slot_rob[slot]] = 1'b1;
    end
    if (res_valid) held[res_ring][res_rob] = 1'b1;
    held_lost = ((outstanding[0] & ~held[0]) != '0) || ((outstanding[1] & ~held[1]) != '0);
    released_early = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      if (release_mask[slot] && outstanding[slot_ring[slot]][slot_rob[slot]]
          && !(res_valid && (res_ring == slot_ring[slot]) && (res_rob == slot_rob[slot])))
        released_early = 1'b1;
    end
  end

  // SCL engine choice as the rule states it. A running job's age counts from
  // the cycle after its start, so the larger age started earlier.
  always_comb begin
    enable_used = (scl_enable == 2'b00) ? 2'b01 : scl_enable;
    for (int lane = 0; lane < LANES; lane++) begin
      scl_open[lane] = scl_next_free[lane] && !committed[lane] && !scl_guard[lane];
    end
    scl_able = enable_used & scl_open;
    pick_expected = 2'b00;
    kind_expected = KIND_ONLY;
    if (scl_able == 2'b01) begin
      pick_expected = 2'b01;
    end else if (scl_able == 2'b10) begin
      pick_expected = 2'b10;
    end else if (scl_able == 2'b11) begin
      if (scl_busy[0] != scl_busy[1]) begin
        pick_expected = scl_busy[0] ? 2'b10 : 2'b01;
        kind_expected = KIND_IDLE;
      end else if (!scl_busy[0] || (scl_age[0] == scl_age[1])) begin
        pick_expected = 2'b01;
        kind_expected = KIND_TIE;
      end else begin
        pick_expected = (scl_age[1] > scl_age[0]) ? 2'b10 : 2'b01;
        kind_expected = KIND_EARLIER;
      end
    end
  end

  // An SCL request names the engine that has waited longer, the older job on
  // a tie. The request register reads the waits of the cycle before.
  always_comb begin
    int own;
    int other;
    own = table_of(cc_target);
    other = 1 - own;
    cc_scl_first = 1'b1;
    if ((own < LANES) && waiting_last[other]) begin
      if (wait_since[other] < wait_since[own]) cc_scl_first = 1'b0;
      if ((wait_since[other] == wait_since[own])
          && (slot_stamp[committed_slot[other]] < slot_stamp[committed_slot[own]]))
        cc_scl_first = 1'b0;
    end
  end

  // SCL limit of the cycle before. The engines compare WDOG_SCL as it stands
  // and register the expiry, so a pulse answers the limit of the cycle before.
  always_ff @(posedge clk) wdog_scl_last <= wdog_scl;

  // SCL run ages, counted from the cycle after the engine takes the job
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        scl_age[lane]        <= '0;
        scl_offered[lane]    <= 1'b0;
        scl_abort_sent[lane] <= 1'b0;
      end else if (scl_job_fire[lane]) begin
        scl_age[lane]        <= '0;
        scl_offered[lane]    <= 1'b0;
        scl_abort_sent[lane] <= 1'b0;
      end else if (scl_busy[lane] && !scl_res_fire[lane]) begin
        if (scl_age[lane] != '1) scl_age[lane] <= scl_age[lane] + 1'b1;
        if (scl_res_valid[lane]) scl_offered[lane] <= 1'b1;
        if (scl_abort_pulse[lane]) scl_abort_sent[lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    waiting_last <= wanting & ~cc_granted;
    cycle <= cycle + 1'b1;
    for (int engine = 0; engine < TABLES; engine++) begin
      if (!wanting[engine]) wait_since[engine] <= cycle + 1'b1;
    end
    if (!rst_n) begin
      owned          <= '0;
      fetching       <= '0;
      filled         <= '0;
      outstanding[0] <= '0;
      outstanding[1] <= '0;
      cc_open        <= 1'b0;
      committed      <= '0;
      requested      <= '0;
      tables         <= '0;
      scl_busy       <= '0;
      scl_expired    <= '0;
      scl_guard      <= '0;
      bp_busy        <= 1'b0;
      stamp          <= '0;
      waiting_last   <= '0;
      cycle          <= '0;
      for (int slot = 0; slot < 8; slot++) begin
        passes[slot] <= '0;
        starts[slot] <= '0;
      end
    end else begin
      owned <= (owned | (job_fire ? alloc_one_hot : 8'd0)) & ~release_mask;
      if (job_fire) stamp <= stamp + 1'b1;
      if (rr_start_fire) begin
        fetching[rr_start_slot] <= 1'b1;
        filled[rr_start_slot]   <= 1'b0;
      end
      if (rr_done_fire) begin
        fetching[rr_done_slot] <= 1'b0;
        filled[rr_done_slot]   <= !rr_done_err[1] && !rr_done_all_zero;
      end
      if (job_fire) begin
        outstanding[job_ring][job_rob] <= 1'b1;
      end
      if (res_fire) begin
        outstanding[res_ring][res_rob] <= 1'b0;
      end

      // Commits to the next-job buffers
      for (int lane = 0; lane < LANES; lane++) begin
        if (scl_commit_pulse[lane]) begin
          committed[lane]      <= 1'b1;
          requested[lane]      <= 1'b0;
          committed_slot[lane] <= index_of(commit_choice);
        end
      end
      if (bp_commit_fire) begin
        committed[TABLE_BP]      <= 1'b1;
        requested[TABLE_BP]      <= 1'b0;
        committed_slot[TABLE_BP] <= index_of(bp_commit_choice);
      end
      if (cc_fire) begin
        requested[table_of(cc_target)] <= 1'b1;
      end

      // Tables: the next build can be taken in the cycle the last one ends
      if (cc_done_pulse) begin
        cc_open              <= 1'b0;
        tables[cc_table]     <= 1'b1;
        table_slot[cc_table] <= cc_slot;
      end
      if (cc_fire) begin
        cc_open                     <= 1'b1;
        cc_table                    <= 2'(table_of(cc_target));
        cc_slot                     <= committed_slot[table_of(cc_target)];
        tables[table_of(cc_target)] <= 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        scl_guard[lane] <= scl_job_fire[lane] || scl_next_discard_pulse[lane];
        if (scl_job_fire[lane] || scl_next_discard_pulse[lane]) begin
          tables[lane]    <= 1'b0;
          committed[lane] <= 1'b0;
        end
      end
      if (bp_job_fire || bp_next_discard_pulse) begin
        tables[TABLE_BP]    <= 1'b0;
        committed[TABLE_BP] <= 1'b0;
      end

      // Engines
      for (int lane = 0; lane < LANES; lane++) begin
        if (scl_job_fire[lane]) begin
          scl_busy[lane]    <= 1'b1;
          scl_slot[lane]    <= scl_job_slot[3*lane+:3];
          scl_expired[lane] <= 1'b0;
        end
        if (scl_wdog_pulse[lane]) begin
          scl_expired[lane] <= 1'b1;
        end
        if (scl_res_fire[lane]) begin
          scl_busy[lane] <= 1'b0;
        end
      end
      if (bp_job_fire) begin
        bp_busy <= 1'b1;
        bp_slot <= bp_job_slot;
      end
      if (bp_res_fire) begin
        bp_busy <= 1'b0;
      end

      // Starts and passes of each job
      for (int slot = 0; slot < 8; slot++) begin
        if (job_fire && alloc_one_hot[slot]) begin
          starts[slot] <= '0;
        end else if (rr_start_fire && (rr_start_slot == 3'(slot)) && (starts[slot] != 2'd3)) begin
          starts[slot] <= starts[slot] + 2'd1;
        end
        if ((rr_start_fire && (rr_start_slot == 3'(slot)))
            || (bp_miss && (bp_run_slot == 3'(slot)))) begin
          passes[slot] <= '0;
        end else if ((commit_fire && commit_hp && np_head[slot])
                     || (bp_commit_fire && bp_commit_hp && bp_np_head[slot])) begin
          passes[slot] <= passes[slot] + 4'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_no_transfer_in_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen)
      !rst_n |-> !job_ready && !rr_done_ready && (scl_res_ready == 2'b00) && !bp_res_ready);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_held :
  assert property (@(posedge clk) job_valid && !job_ready |=> job_valid && $stable(job_data));

  a_res_held :
  assert property (@(posedge clk) res_valid && !res_ready |=> res_valid && $stable(res_data));

  a_rr_start_held :
  assert property (@(posedge clk) rr_start_valid && !rr_start_ready |=> rr_start_valid && $stable(
      {rr_start_slot, rr_start_in_addr, rr_start_link, rr_start_link_addr,
                  rr_start_e, rr_start_log2n, rr_start_k, rr_start_quant}
  ));

  a_rr_done_held :
  assert property (@(posedge clk) rr_done_valid && !rr_done_ready |=> rr_done_valid && $stable(
      {rr_done_slot, rr_done_err, rr_done_all_zero, rr_done_q_shift}
  ));

  // A waiting BP request can be replaced by an SCL request
  a_cc_req_held :
  assert property (@(posedge clk)
      cc_req_valid && !cc_req_ready && (cc_target != CC_TARGET_BP)
      |=> cc_req_valid && $stable(cc_req_payload));

  a_cc_req_bp_held :
  assert property (@(posedge clk)
      cc_req_valid && !cc_req_ready && (cc_target == CC_TARGET_BP)
      |=> cc_req_valid && ($stable(cc_req_payload) || (cc_target != CC_TARGET_BP)));

  a_bp_job_held :
  assert property (@(posedge clk) bp_job_valid && !bp_job_ready |=> bp_job_valid && $stable(
      {bp_job_slot, bp_job_payload}
  ));

  a_bp_res_held :
  assert property (@(posedge clk) bp_res_valid && !bp_res_ready |=> bp_res_valid && $stable(
      {bp_res_status, bp_res_payload}
  ));

  // ===========================================================================
  // Slot ownership
  // ===========================================================================
  a_alloc_free_slot :
  assert property (@(posedge clk) job_fire |-> ($countones(
      alloc_one_hot
  ) == 1) && ((alloc_one_hot & owned) == 8'd0));

  a_release_owned :
  assert property (@(posedge clk) (release_mask & ~owned) == 8'd0);

  a_rr_start_owned :
  assert property (@(posedge clk) rr_start_fire |-> owned[rr_start_slot] && !fetching[rr_start_slot]);

  a_rr_done_expected :
  assert property (@(posedge clk) rr_done_fire |-> fetching[rr_done_slot]);

  a_release_idle :
  assert property (@(posedge clk) (release_mask & fetching) == 8'd0);

  // A job is read from memory at most twice: once, and once more after a
  // store error or an SCL expiry
  a_retry_once :
  assert property (@(posedge clk) rr_start_fire |-> starts[rr_start_slot] < 2'(STARTS_MAX));

  // ===========================================================================
  // Results
  // ===========================================================================
  a_job_new :
  assert property (@(posedge clk) job_fire |-> !outstanding[job_ring][job_rob]);

  a_result_expected :
  assert property (@(posedge clk) res_fire |-> outstanding[res_ring][res_rob]);

  // Nothing lost: a job without a result is in a slot or at the output, and a
  // slot is released only once its result has been sent
  a_job_not_lost :
  assert property (@(posedge clk) !held_lost);

  a_release_reported :
  assert property (@(posedge clk) !released_early);

  // A job reports only when no LLR read of it can follow, so a drained ring
  // has no read left in flight
  a_result_after_fetch :
  assert property (@(posedge clk) res_fire |-> (res_match & (fetching | offered)) == 8'd0);

  a_rr_start_unreported :
  assert property (@(posedge clk)
      rr_start_fire |-> outstanding[slot_ring[rr_start_slot]][slot_rob[rr_start_slot]]);

  a_result_fields :
  assert property (@(posedge clk)
      res_valid |-> (res_class <= BPC_WATCHDOG)
      && (!res_data[Q_FOUND_LSB] || (res_status == ST_OK))
      && !res_data[Q_FOLLOWER_LSB]);

  // A BP record is resolved, or names no finished pass
  a_result_bp_fields :
  assert property (@(posedge clk)
      res_valid && (res_engine == ENG_BP) |-> (res_data[Q_METRIC_LSB+:10] == 10'd0)
      && ((res_status == ST_OK) ? (res_class == BPC_RESOLVED) : (res_class == BPC_NOT_RUN)));

  // BP_EXTRA names extra attempts of a finished BP pass only
  a_result_bp_extra :
  assert property (@(posedge clk)
      res_valid && ((res_status == ST_ABORTED) || ((res_engine == ENG_BP) && (res_status != ST_OK)))
      |-> (res_data[Q_BP_EXTRA_LSB+:BP_LIST_W] == '0));

  // BP_EXTRA carries the count of the job's own BP result, and 0 when aborted
  a_result_bp_extra_kept :
  assert property (@(posedge clk)
      res_valid |-> (res_extra == ((res_status == ST_ABORTED) ? 2'd0
                                                               : extra_expected[res_ring][res_rob])));

  // QUANT goes to rate recovery with its job, and the shift that comes back is
  // in range, 0 in mode 0 and after a read error
  a_rr_start_quant :
  assert property (@(posedge clk) rr_start_valid |-> rr_start_quant == slot_quant[rr_start_slot]);

  a_rr_done_shift :
  assert property (@(posedge clk)
      rr_done_valid |-> ($signed(rr_done_q_shift) >= Q_SHIFT_MIN)
      && ($signed(rr_done_q_shift) <= Q_SHIFT_MAX)
      && ((slot_quant[rr_done_slot] && !rr_done_err[1]) || (rr_done_q_shift == '0)));

  // Q_SHIFT is the shift of the job's last done in an OK or NOT_FOUND record,
  // and 0 in every other
  a_result_q_shift :
  assert property (@(posedge clk)
      res_valid |-> (res_shift == (((res_status == ST_OK) || (res_status == ST_NOT_FOUND))
                                   ? shift_expected[res_ring][res_rob] : 4'd0)));

  a_result_watchdog_scl :
  assert property (@(posedge clk)
      res_valid && (res_status == ST_ERR_WATCHDOG)
      |-> ((res_engine == ENG_SCL) || (res_engine == ENG_SCL1)) && res_data[Q_RETRIED_LSB]);

  a_result_ecc_retried :
  assert property (@(posedge clk) res_valid && (res_status == ST_ERR_ECC) |-> res_data[Q_RETRIED_LSB]);

  // ===========================================================================
  // Code construction and engines
  // ===========================================================================
  a_cc_one_open :
  assert property (@(posedge clk) cc_fire |-> !cc_open || cc_done_pulse);

  a_cc_done_expected :
  assert property (@(posedge clk) cc_done_pulse |-> cc_open);

  a_cc_target :
  assert property (@(posedge clk)
      cc_req_valid |-> (cc_target == CC_TARGET_SCL) || (cc_target == CC_TARGET_SCL1)
      || (cc_target == CC_TARGET_BP));

  // Tables are requested only for a committed job that waits for them, a
  // request is offered whenever one waits, SCL builds go before BP builds,
  // and the SCL engine that has waited longer goes first
  a_cc_committed :
  assert property (@(posedge clk) cc_req_valid |-> waiting_last[table_of(cc_target)]);

  a_cc_no_idle :
  assert property (@(posedge clk) (waiting_last != '0) |-> cc_req_valid);

  a_cc_scl_before_bp :
  assert property (@(posedge clk)
      cc_req_valid && (cc_target == CC_TARGET_BP) |-> (waiting_last[LANES-1:0] == '0));

  a_cc_scl_order :
  assert property (@(posedge clk) cc_req_valid |-> cc_scl_first);

  a_bp_job_tables :
  assert property (@(posedge clk)
      bp_job_fire |-> tables[TABLE_BP] && (bp_job_slot == table_slot[TABLE_BP])
      && filled[bp_job_slot] && owned[bp_job_slot] && !bp_busy);

  // A BP pass read from memory once starts at the first attempt
  a_bp_first_attempt :
  assert property (@(posedge clk)
      bp_job_fire && (starts[bp_job_slot] == 2'd1) |-> (bp_job_payload[BP_LIST_W-1:0] == '0));

  // BP gets its job's BP_LIST, and resumes a retried pass at the attempt
  // whose reload failed
  a_bp_job_list :
  assert property (@(posedge clk) bp_job_valid |-> (bp_job_list == slot_list[bp_job_slot]));

  a_bp_attempt_resumed :
  assert property (@(posedge clk) bp_job_valid |-> (bp_job_attempt == slot_attempt[bp_job_slot]));

  a_bp_discard_full :
  assert property (@(posedge clk) bp_next_discard_pulse |-> tables[TABLE_BP] && !bp_job_valid);

  a_bp_res_expected :
  assert property (@(posedge clk) bp_res_valid |-> bp_busy);

  a_bp_abort_running :
  assert property (@(posedge clk) bp_abort_pulse |-> bp_busy);

  // No slot in two engines, offered or running, and no slot committed twice
  a_scl_apart :
  assert property (@(posedge clk) !(scl_busy[0] && scl_busy[1] && (scl_slot[0] == scl_slot[1])));

  a_commits_apart :
  assert property (@(posedge clk)
      !(committed[0] && committed[1] && (committed_slot[0] == committed_slot[1]))
      && !(committed[0] && committed[TABLE_BP] && (committed_slot[0] == committed_slot[TABLE_BP]))
      && !(committed[1] && committed[TABLE_BP] && (committed_slot[1] == committed_slot[TABLE_BP])));

  a_bp_start_not_in_scl :
  assert property (@(posedge clk)
      bp_job_fire |-> !(scl_busy[0] && (scl_slot[0] == bp_job_slot))
      && !(scl_busy[1] && (scl_slot[1] == bp_job_slot)));

  // The held offers and results are compared with per-lane copies and not
  // with $stable, because the coverage simulator keeps one $stable copy for
  // both lanes of this loop and compares lane 1 with lane 0's last value.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [JOB_PAYLOAD_W-1:0] job_payload;
    logic [RES_PAYLOAD_W-1:0] result_payload;
    logic [              2:0] job_slot;
    logic                     job_waited;
    logic [JOB_PAYLOAD_W+2:0] job_last;
    logic                     result_waited;
    logic [RES_PAYLOAD_W-1:0] result_last;

    assign job_payload = scl_job_payload[JOB_PAYLOAD_W*lane+:JOB_PAYLOAD_W];
    assign result_payload = scl_res_payload[RES_PAYLOAD_W*lane+:RES_PAYLOAD_W];
    assign job_slot = scl_job_slot[3*lane+:3];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_waited    <= 1'b0;
        result_waited <= 1'b0;
      end else begin
        job_waited    <= scl_job_valid[lane] && !scl_job_ready[lane];
        result_waited <= scl_res_valid[lane] && !scl_res_ready[lane];
      end
      job_last    <= {job_slot, job_payload};
      result_last <= result_payload;
    end

    a_scl_job_held :
    assert property (@(posedge clk)
        job_waited |-> scl_job_valid[lane] && ({job_slot, job_payload} == job_last));

    a_scl_res_held :
    assert property (@(posedge clk)
        result_waited |-> scl_res_valid[lane] && (result_payload == result_last));

    // An engine starts only the job committed to it, on the tables built for
    // that very job
    a_scl_job_tables :
    assert property (@(posedge clk)
        scl_job_fire[lane] |-> tables[lane] && (job_slot == table_slot[lane])
        && committed[lane] && (job_slot == committed_slot[lane])
        && filled[job_slot] && owned[job_slot] && !scl_busy[lane]);

    a_scl_discard_full :
    assert property (@(posedge clk)
        scl_next_discard_pulse[lane] |-> tables[lane] && !scl_job_valid[lane]);

    a_scl_res_expected :
    assert property (@(posedge clk) scl_res_valid[lane] |-> scl_busy[lane]);

    a_scl_abort_running :
    assert property (@(posedge clk) scl_abort_pulse[lane] |-> scl_busy[lane]);

    a_scl_start_not_in_bp :
    assert property (@(posedge clk) scl_job_fire[lane] |-> !(bp_busy && (bp_slot == job_slot)));

    a_scl_start_not_in_other :
    assert property (@(posedge clk)
        scl_job_fire[lane] |-> !(scl_busy[1-lane] && (scl_slot[1-lane] == job_slot)));

    // A commit goes only to an enabled engine whose next set is free
    a_commit_enabled_free :
    assert property (@(posedge clk)
        scl_commit_pulse[lane] |-> enable_used[lane] && scl_next_free[lane] && !committed[lane]
        && !scl_guard[lane]);

    // SCL watchdog: the abort comes in the first cycle whose age has
    // reached the limit of the cycle before plus one, never earlier. With a
    // constant limit that is cycle a + WDOG_SCL + 2 for a job taken in a.
    a_scl_wdog_due :
    assert property (@(posedge clk)
        scl_busy[lane] && (scl_age[lane] >= AGE_W'(wdog_scl_last) + 1'b1) && !scl_offered[lane]
        && !scl_abort_sent[lane] |-> scl_abort_pulse[lane]);

    a_scl_wdog_late :
    assert property (@(posedge clk)
        scl_wdog_pulse[lane] |-> (scl_age[lane] >= AGE_W'(wdog_scl_last) + 1'b1)
        && !scl_offered[lane] && !scl_abort_sent[lane]);

    // One watchdog expiry per SCL job, always with the abort pulse
    a_wdog_once :
    assert property (@(posedge clk)
        scl_wdog_pulse[lane] |-> scl_busy[lane] && !scl_expired[lane] && scl_abort_pulse[lane]);
  end

  // Engine results take the output in turn: a result offered alone is taken
  // when the output is open, and one that waits sees at most one result of
  // each other engine taken in its place
  for (genvar lane = 0; lane < 3; lane++) begin : g_out
    a_res_taken_alone :
    assert property (@(posedge clk)
        engine_res_valid[lane] && ((engine_res_valid & ~(3'b001 << lane)) == 3'b000)
        && (!res_valid || res_ready) |-> engine_res_ready[lane]);

    a_res_turn :
    assert property (@(posedge clk) !engine_res_valid[lane] || (passed_by[lane] <= 2'd2));
  end

  // ===========================================================================
  // SCL engine choice
  // ===========================================================================
  // The register never holds two zeros. The scheduler takes 2'b00 as SCL0
  // alone, so the commit properties below hold either way.
  a_enable_not_zero :
  assert property (@(posedge clk) scl_enable != 2'b00);

  a_commit_one_engine :
  assert property (@(posedge clk) $onehot0(
      scl_commit_pulse
  ) && (commit_fire == (scl_commit_pulse != 2'b00)));

  a_commit_rule :
  assert property (@(posedge clk)
      commit_fire |-> (scl_commit_pulse == pick_expected) && (scl_commit_kind == kind_expected));

  a_commit_when_able :
  assert property (@(posedge clk) (commit_choice != 8'd0) && (scl_able != 2'b00) |-> commit_fire);

  // ===========================================================================
  // Priority
  // ===========================================================================
  // SCL commits of both engines count together
  a_normal_passed_at_most_8 :
  assert property (@(posedge clk)
      commit_fire && commit_hp && (np_head != 8'd0) |-> passes_now < 4'(PASS_LIMIT));

  a_high_first :
  assert property (@(posedge clk)
      commit_fire && !commit_hp && (passes_now < 4'(PASS_LIMIT)) |-> (hp_ready == 8'd0));

  a_commit_one :
  assert property (@(posedge clk) commit_fire |-> $countones(commit_choice) == 1);

  a_bp_normal_passed_at_most_8 :
  assert property (@(posedge clk)
      bp_commit_fire && bp_commit_hp && (bp_np_head != 8'd0) |-> bp_passes_now < 4'(PASS_LIMIT));

  a_bp_high_first :
  assert property (@(posedge clk)
      bp_commit_fire && !bp_commit_hp && (bp_passes_now < 4'(PASS_LIMIT))
      |-> (bp_hp_ready == 8'd0));

  a_bp_commit_one :
  assert property (@(posedge clk) bp_commit_fire |-> $countones(bp_commit_choice) == 1);

endmodule

`default_nettype wire
