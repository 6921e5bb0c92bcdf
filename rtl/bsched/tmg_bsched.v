// ---------------------------------------------------------------------------
// tmg_bsched.v : decode job scheduler for slots and the SCL engine
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bsched (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_data,
    res_valid,
    res_ready,
    res_data,
    abort_hp,
    abort_np,
    rr_start_valid,
    rr_start_ready,
    rr_start_slot,
    rr_start_in_addr,
    rr_start_link,
    rr_start_link_addr,
    rr_start_e,
    rr_start_log2n,
    rr_start_k,
    rr_done_valid,
    rr_done_ready,
    rr_done_slot,
    rr_done_err,
    rr_done_all_zero,
    cc_req_valid,
    cc_req_ready,
    cc_req_target,
    cc_req_type,
    cc_req_log2n,
    cc_req_k,
    cc_req_e,
    cc_done_pulse,
    scl_next_free,
    scl_next_discard_pulse,
    scl_job_valid,
    scl_job_ready,
    scl_job_slot,
    scl_job_list_log2,
    scl_job_log2n,
    scl_job_k,
    scl_job_type,
    scl_job_rnti_cnt,
    scl_job_rnti,
    scl_res_valid,
    scl_res_ready,
    scl_res_status,
    scl_res_found,
    scl_res_rnti_idx,
    scl_res_metric,
    scl_res_payload,
    scl_abort_pulse
);

  `include "tmg_defs.vh"

  localparam integer RNTI_CNT_W = 3;
  localparam integer TYPE_W = 4;
  localparam integer STATUS_W = 8;
  localparam integer SKIP_W = 4;
  localparam [SKIP_W-1:0] SKIP_LIMIT = 4'd8;
  localparam [1:0] TARGET_SCL = 2'd0;

  input wire clk;
  input wire rst_n;

  // Jobs and results
  input wire job_valid;
  output wire job_ready;
  input wire [JOB_W-1:0] job_data;
  output wire res_valid;
  input wire res_ready;
  output wire [RESULT_W-1:0] res_data;
  input wire abort_hp;
  input wire abort_np;

  // Rate recovery
  output wire rr_start_valid;
  input wire rr_start_ready;
  output wire [SLOT_W-1:0] rr_start_slot;
  output wire [ADDR_W-1:0] rr_start_in_addr;
  output wire rr_start_link;
  output wire [ADDR_W-1:0] rr_start_link_addr;
  output wire [E_W-1:0] rr_start_e;
  output wire [LOG2N_W-1:0] rr_start_log2n;
  output wire [K_W-1:0] rr_start_k;
  input wire rr_done_valid;
  output wire rr_done_ready;
  input wire [SLOT_W-1:0] rr_done_slot;
  input wire [1:0] rr_done_err;
  input wire rr_done_all_zero;

  // Code construction
  output wire cc_req_valid;
  input wire cc_req_ready;
  output wire [1:0] cc_req_target;
  output wire [TYPE_W-1:0] cc_req_type;
  output wire [LOG2N_W-1:0] cc_req_log2n;
  output wire [K_W-1:0] cc_req_k;
  output wire [E_W-1:0] cc_req_e;
  input wire cc_done_pulse;

  // SCL engine
  input wire scl_next_free;
  output wire scl_next_discard_pulse;
  output wire scl_job_valid;
  input wire scl_job_ready;
  output wire [SLOT_W-1:0] scl_job_slot;
  output wire [LIST_LOG2_W-1:0] scl_job_list_log2;
  output wire [LOG2N_W-1:0] scl_job_log2n;
  output wire [K_W-1:0] scl_job_k;
  output wire [TYPE_W-1:0] scl_job_type;
  output wire [RNTI_CNT_W-1:0] scl_job_rnti_cnt;
  output wire [RNTI_MAX*RNTI_W-1:0] scl_job_rnti;
  input wire scl_res_valid;
  output wire scl_res_ready;
  input wire [STATUS_W-1:0] scl_res_status;
  input wire scl_res_found;
  input wire [1:0] scl_res_rnti_idx;
  input wire [PM_W-1:0] scl_res_metric;
  input wire [PAYLOAD_W-1:0] scl_res_payload;
  output reg scl_abort_pulse;

  integer                       slot;

  // ===========================================================================
  // Job store
  // ===========================================================================
  // One entry per store slot, written when the job is accepted. The slot
  // index is the job's name inside the scheduler.
  reg                           ring_reg           [0:SLOTS-1];
  reg     [          ROB_W-1:0] rob_reg            [0:SLOTS-1];
  reg     [         TYPE_W-1:0] type_reg           [0:SLOTS-1];
  reg     [        LOG2N_W-1:0] log2n_reg          [0:SLOTS-1];
  reg     [            K_W-1:0] k_reg              [0:SLOTS-1];
  reg     [            E_W-1:0] e_reg              [0:SLOTS-1];
  reg     [    LIST_LOG2_W-1:0] list_reg           [0:SLOTS-1];
  reg     [     RNTI_CNT_W-1:0] rnti_cnt_reg       [0:SLOTS-1];
  reg     [RNTI_MAX*RNTI_W-1:0] rnti_reg           [0:SLOTS-1];
  reg     [         ADDR_W-1:0] in_addr_reg        [0:SLOTS-1];
  reg                           link_reg           [0:SLOTS-1];
  reg     [         ADDR_W-1:0] link_addr_reg      [0:SLOTS-1];
  reg     [       STATUS_W-1:0] status_reg         [0:SLOTS-1];
  reg     [          SLOTS-1:0] status_load;
  reg     [       STATUS_W-1:0] status_value       [0:SLOTS-1];

  // ===========================================================================
  // Slot state
  // ===========================================================================
  // busy      allocated to a job
  // dispatch  waiting for rate recovery to start
  // fetch     rate recovery started, done not yet seen
  // filled    slot full after a clean done
  // queued    in its ring's SCL queue, not yet committed
  // ended     result decided, waiting to be sent
  // sent      result sent, slot waits for rate recovery to let go
  // aborted   ring aborted while the job was in the engine or offered to it
  // retried   one store error retry taken
  reg     [          SLOTS-1:0] busy_reg;
  reg     [          SLOTS-1:0] dispatch_reg;
  reg     [          SLOTS-1:0] fetch_reg;
  reg     [          SLOTS-1:0] filled_reg;
  reg     [          SLOTS-1:0] queued_reg;
  reg     [          SLOTS-1:0] ended_reg;
  reg     [          SLOTS-1:0] sent_reg;
  reg     [          SLOTS-1:0] aborted_reg;
  reg     [          SLOTS-1:0] retried_reg;
  reg     [          SLOTS-1:0] hp_mask;
  reg     [          SLOTS-1:0] ring_aborting;
  reg                           dispatch_valid_reg;
  reg     [         SLOT_W-1:0] dispatch_slot_reg;
  reg                           run_valid_reg;
  reg     [         SLOT_W-1:0] run_slot_reg;
  reg     [         SLOT_W-1:0] commit_slot_reg;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hp_mask[slot] = ring_reg[slot] == RING_HP;
      ring_aborting[slot] = hp_mask[slot] ? abort_hp : abort_np;
    end
  end

  // ===========================================================================
  // Age order
  // ===========================================================================
  // older_reg[i][j] is set when slot i was allocated before slot j. The oldest
  // member of a set is the one with no older member, so each ring's SCL queue
  // and the dispatch order are kept without moving entries.
  reg [SLOTS-1:0] older_reg       [0:SLOTS-1];
  reg [SLOTS-1:0] dispatch_oldest;
  reg [SLOTS-1:0] hp_head;
  reg [SLOTS-1:0] np_head;
  reg [SLOTS-1:0] dispatch_ready;
  reg [SLOTS-1:0] hp_ready;
  reg [SLOTS-1:0] np_ready;

  function automatic [SLOTS-1:0] oldest;
    input [SLOTS-1:0] members;
    input [SLOTS*SLOTS-1:0] age_flat;
    integer row;
    integer column;
    reg blocked;
    begin
      for (column = 0; column < SLOTS; column = column + 1) begin
        blocked = 1'b0;
        for (row = 0; row < SLOTS; row = row + 1) begin
          if ((row != column) && members[row] && age_flat[row*SLOTS+column]) begin
            blocked = 1'b1;
          end
        end
        oldest[column] = members[column] && !blocked;
      end
    end
  endfunction

  function automatic [SLOT_W-1:0] encode;
    input [SLOTS-1:0] one_hot;
    integer bit_index;
    begin
      encode = {SLOT_W{1'b0}};
      for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) begin
          encode = encode | bit_index[SLOT_W-1:0];
        end
      end
    end
  endfunction

  function automatic [SLOTS-1:0] decode;
    input [SLOT_W-1:0] index;
    begin
      decode = {{(SLOTS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  reg  [SLOTS*SLOTS-1:0] older_flat;
  wire [      SLOTS-1:0] rr_done_hot;
  wire [      SLOTS-1:0] dispatch_hot;
  wire [      SLOTS-1:0] commit_hot;
  wire [      SLOTS-1:0] run_hot;

  assign rr_done_hot = decode(rr_done_slot);
  assign dispatch_hot = decode(dispatch_slot_reg);
  assign commit_hot = decode(commit_slot_reg);
  assign run_hot = decode(run_slot_reg);

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      older_flat[slot*SLOTS+:SLOTS] = older_reg[slot];
    end
    dispatch_ready = busy_reg & dispatch_reg & ~ended_reg & ~ring_aborting;
    if (dispatch_valid_reg) begin
      dispatch_ready[dispatch_slot_reg] = 1'b0;
    end
    hp_ready = busy_reg & queued_reg & ~ended_reg & ~ring_aborting & hp_mask;
    np_ready = busy_reg & queued_reg & ~ended_reg & ~ring_aborting & ~hp_mask;
    dispatch_oldest = oldest(dispatch_ready, older_flat);
    hp_head = oldest(hp_ready, older_flat);
    np_head = oldest(np_ready, older_flat);
  end

  // ===========================================================================
  // Job intake
  // ===========================================================================
  wire              job_accept;
  reg  [ SLOTS-1:0] free_first;
  wire [SLOT_W-1:0] alloc_slot;
  wire              job_ring;

  always @(*) begin
    free_first = {SLOTS{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!busy_reg[slot]) begin
        free_first = {SLOTS{1'b0}};
        free_first[slot] = 1'b1;
      end
    end
  end

  assign alloc_slot = encode(free_first);
  assign job_ready  = rst_n && !(&busy_reg);
  assign job_accept = job_valid && job_ready;
  assign job_ring   = job_data[J_RING_LSB];

  always @(posedge clk) begin
    if (job_accept) begin
      ring_reg[alloc_slot]      <= job_ring;
      rob_reg[alloc_slot]       <= job_data[J_ROB_LSB+:ROB_W];
      type_reg[alloc_slot]      <= job_data[J_TYPE_LSB+:TYPE_W];
      log2n_reg[alloc_slot]     <= job_data[J_LOG2N_LSB+:LOG2N_W];
      k_reg[alloc_slot]         <= job_data[J_K_LSB+:K_W];
      e_reg[alloc_slot]         <= job_data[J_E_LSB+:E_W];
      list_reg[alloc_slot]      <= job_data[J_LIST_LSB+:LIST_LOG2_W];
      rnti_cnt_reg[alloc_slot]  <= job_data[J_RNTI_CNT_LSB+:RNTI_CNT_W];
      rnti_reg[alloc_slot]      <= job_data[J_RNTI_LSB+:RNTI_MAX*RNTI_W];
      in_addr_reg[alloc_slot]   <= job_data[J_IN_ADDR_LSB+:ADDR_W];
      link_reg[alloc_slot]      <= job_data[J_LINK_LSB];
      link_addr_reg[alloc_slot] <= job_data[J_LINK_ADDR_LSB+:ADDR_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        older_reg[slot] <= {SLOTS{1'b0}};
      end
    end else if (job_accept) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (free_first[slot]) begin
          older_reg[slot] <= {SLOTS{1'b0}};
        end else begin
          older_reg[slot][alloc_slot] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Dispatch to rate recovery
  // ===========================================================================
  // The offer is registered and held until taken, also when the job is
  // aborted meanwhile, and the slot stays busy until the matching done.
  wire dispatch_fire;
  wire dispatch_pick;

  assign dispatch_fire = dispatch_valid_reg && rr_start_ready;
  assign dispatch_pick = (!dispatch_valid_reg || dispatch_fire) && (dispatch_ready != {SLOTS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch_valid_reg <= 1'b0;
    end else if (dispatch_pick) begin
      dispatch_valid_reg <= 1'b1;
    end else if (dispatch_fire) begin
      dispatch_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dispatch_pick) begin
      dispatch_slot_reg <= encode(dispatch_oldest);
    end
  end

  assign rr_start_valid = dispatch_valid_reg;
  assign rr_start_slot = dispatch_slot_reg;
  assign rr_start_in_addr = in_addr_reg[dispatch_slot_reg];
  assign rr_start_link = link_reg[dispatch_slot_reg];
  assign rr_start_link_addr = link_addr_reg[dispatch_slot_reg];
  assign rr_start_e = e_reg[dispatch_slot_reg];
  assign rr_start_log2n = log2n_reg[dispatch_slot_reg];
  assign rr_start_k = k_reg[dispatch_slot_reg];

  assign rr_done_ready = rst_n;

  // ===========================================================================
  // Commit to the SCL next-job buffer
  // ===========================================================================
  // One job at a time owns the engine's next table set, from the table
  // request until the engine takes the job or the job is cancelled. A
  // cancelled job keeps the set until its build is done, so no later job
  // can be offered with a stale table. scl_next_free is ignored in the cycle
  // after a job is taken, while the engine swaps its sets.
  reg               commit_valid_reg;
  reg               cc_sent_reg;
  reg               built_reg;
  reg               swap_guard_reg;
  reg  [SKIP_W-1:0] passes_reg       [0:SLOTS-1];
  wire [SKIP_W-1:0] np_passes;
  reg               offer_reg;
  wire              commit_open;
  wire              commit_fire;
  wire              commit_np;
  wire [ SLOTS-1:0] commit_choice;
  wire              cc_fire;
  wire              scl_fire;
  wire              commit_cancel;
  wire              offer_set;

  assign commit_open = !commit_valid_reg && !swap_guard_reg && scl_next_free;
  assign np_passes = passes_reg[encode(np_head)];
  assign commit_np = (np_head != {SLOTS{1'b0}})
                  && ((hp_head == {SLOTS{1'b0}}) || (np_passes >= SKIP_LIMIT));
  assign commit_choice = commit_np ? np_head : hp_head;
  assign commit_fire = commit_open && (commit_choice != {SLOTS{1'b0}});

  assign cc_req_valid = commit_valid_reg && !cc_sent_reg;
  assign cc_fire = cc_req_valid && cc_req_ready;
  assign cc_req_target = TARGET_SCL;
  assign cc_req_type = type_reg[commit_slot_reg];
  assign cc_req_log2n = log2n_reg[commit_slot_reg];
  assign cc_req_k = k_reg[commit_slot_reg];
  assign cc_req_e = e_reg[commit_slot_reg];

  assign scl_fire = offer_reg && scl_job_ready;
  assign commit_cancel = commit_valid_reg && !offer_reg && ended_reg[commit_slot_reg] && built_reg;
  // A cancelled build leaves its tables in the engine's next set, so the set
  // is discarded and the guard covers the cycle in which next_free recovers.
  assign scl_next_discard_pulse = commit_cancel;
  assign offer_set = commit_valid_reg && !offer_reg && built_reg && !ended_reg[commit_slot_reg]
                  && filled_reg[commit_slot_reg] && !ring_aborting[commit_slot_reg] && !run_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_reg <= 1'b0;
      cc_sent_reg      <= 1'b0;
      built_reg        <= 1'b0;
      swap_guard_reg   <= 1'b0;
      offer_reg        <= 1'b0;
    end else begin
      swap_guard_reg <= scl_fire || commit_cancel;
      if (commit_fire) begin
        commit_valid_reg <= 1'b1;
        cc_sent_reg      <= 1'b0;
        built_reg        <= 1'b0;
      end else if (scl_fire || commit_cancel) begin
        commit_valid_reg <= 1'b0;
      end
      if (cc_fire) begin
        cc_sent_reg <= 1'b1;
      end
      if (cc_done_pulse && commit_valid_reg) begin
        built_reg <= 1'b1;
      end
      if (offer_set) begin
        offer_reg <= 1'b1;
      end else if (scl_fire) begin
        offer_reg <= 1'b0;
      end
    end
  end

  // A normal job counts the high-priority commits that pass it while it is
  // the head of its queue, from the time it enters the queue.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        passes_reg[slot] <= {SKIP_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (dispatch_fire && dispatch_hot[slot]) begin
          passes_reg[slot] <= {SKIP_W{1'b0}};
        end else if (commit_fire && !commit_np && np_head[slot]
                     && (passes_reg[slot] < SKIP_LIMIT)) begin
          passes_reg[slot] <= passes_reg[slot] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (commit_fire) begin
      commit_slot_reg <= encode(commit_choice);
    end
  end

  assign scl_job_valid = offer_reg;
  assign scl_job_slot = commit_slot_reg;
  assign scl_job_list_log2 = list_reg[commit_slot_reg];
  assign scl_job_log2n = log2n_reg[commit_slot_reg];
  assign scl_job_k = k_reg[commit_slot_reg];
  assign scl_job_type = type_reg[commit_slot_reg];
  assign scl_job_rnti_cnt = rnti_cnt_reg[commit_slot_reg];
  assign scl_job_rnti = rnti_reg[commit_slot_reg];

  // ===========================================================================
  // Running SCL job
  // ===========================================================================
  // At most one job is in the engine, so its result belongs to run_slot_reg.
  // The abort pulse goes out once, unless the result is already offered.
  reg  run_abort_sent_reg;
  wire run_first_error;
  wire run_abort_seen;
  wire run_retry;
  wire run_result;
  wire scl_take;
  wire out_open;

  assign run_first_error = (scl_res_status == ST_ERR_ECC) && !retried_reg[run_slot_reg];
  assign run_abort_seen = aborted_reg[run_slot_reg] || ring_aborting[run_slot_reg];
  assign run_retry = scl_res_valid && run_valid_reg && run_first_error && !run_abort_seen;
  assign run_result = scl_res_valid && run_valid_reg && !run_retry;
  assign scl_take = run_result && out_open;
  assign scl_res_ready = rst_n && (run_retry || scl_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg      <= 1'b0;
      run_abort_sent_reg <= 1'b0;
      scl_abort_pulse    <= 1'b0;
    end else begin
      scl_abort_pulse <= 1'b0;
      if (scl_fire) begin
        run_valid_reg      <= 1'b1;
        run_abort_sent_reg <= 1'b0;
      end else if (run_retry || scl_take) begin
        run_valid_reg <= 1'b0;
      end else if (run_valid_reg && !run_abort_sent_reg && !scl_res_valid && run_abort_seen) begin
        scl_abort_pulse    <= 1'b1;
        run_abort_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (scl_fire) begin
      run_slot_reg <= commit_slot_reg;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  // An engine result goes first. Other results leave from the lowest slot
  // whose job has ended and whose table build, if any, has finished.
  // A job in rate recovery, or whose start is still offered, holds its result
  // until the done, so no LLR read of a reported job is left in flight. An
  // offer is never withdrawn, so an aborted job still reads its buffer.
  reg                        res_valid_reg;
  reg  [       RESULT_W-1:0] res_data_reg;
  reg  [          SLOTS-1:0] ended_ready;
  reg  [          SLOTS-1:0] ended_first;
  wire [         SLOT_W-1:0] ended_slot;
  wire                       ended_take;
  wire                       scl_aborted;
  wire [       STATUS_W-1:0] scl_status;
  wire                       scl_found;
  reg  [       RESULT_W-1:0] scl_word;
  reg  [       RESULT_W-1:0] ended_word;
  wire [RNTI_MAX*RNTI_W-1:0] scl_rnti_list;
  wire [         RNTI_W-1:0] scl_rnti;
  wire                       scl_dci;

  always @(*) begin
    ended_ready = busy_reg & ended_reg & ~sent_reg & ~fetch_reg;
    if (commit_valid_reg) begin
      ended_ready[commit_slot_reg] = 1'b0;
    end
    if (dispatch_valid_reg) begin
      ended_ready[dispatch_slot_reg] = 1'b0;
    end
    ended_first = {SLOTS{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (ended_ready[slot]) begin
        ended_first = {SLOTS{1'b0}};
        ended_first[slot] = 1'b1;
      end
    end
  end

  assign out_open = !res_valid_reg || res_ready;
  assign ended_slot = encode(ended_first);
  assign ended_take = out_open && !scl_take && (ended_ready != {SLOTS{1'b0}});

  // A result that comes back after the ring was aborted reports the abort,
  // and so does a first store error, which would otherwise be retried
  assign scl_aborted = aborted_reg[run_slot_reg] || (run_first_error && ring_aborting[run_slot_reg]);
  assign scl_status = scl_aborted ? ST_ABORTED : scl_res_status;
  assign scl_found = scl_res_found && (scl_status == ST_OK);
  assign scl_rnti_list = rnti_reg[run_slot_reg];
  assign scl_rnti = scl_rnti_list[scl_res_rnti_idx*RNTI_W+:RNTI_W];
  assign scl_dci = scl_found && (type_reg[run_slot_reg] == JOB_DCI);

  always @(*) begin
    scl_word = {RESULT_W{1'b0}};
    scl_word[Q_RING_LSB] = ring_reg[run_slot_reg];
    scl_word[Q_ROB_LSB+:ROB_W] = rob_reg[run_slot_reg];
    scl_word[Q_STATUS_LSB+:STATUS_W] = scl_status;
    scl_word[Q_FOUND_LSB] = scl_found;
    scl_word[Q_RNTI_IDX_LSB+:2] = scl_dci ? scl_res_rnti_idx : 2'd0;
    scl_word[Q_RNTI_LSB+:RNTI_W] = scl_dci ? scl_rnti : {RNTI_W{1'b0}};
    scl_word[Q_ENGINE_LSB+:2] = ENG_SCL;
    scl_word[Q_BP_CLASS_LSB+:BP_CLASS_W] = BPC_NOT_RUN;
    scl_word[Q_RETRIED_LSB] = retried_reg[run_slot_reg];
    scl_word[Q_METRIC_LSB+:PM_W] = scl_found ? scl_res_metric : {PM_W{1'b0}};
    scl_word[Q_PAYLOAD_LSB+:PAYLOAD_W] = scl_found ? scl_res_payload : {PAYLOAD_W{1'b0}};

    ended_word = {RESULT_W{1'b0}};
    ended_word[Q_RING_LSB] = ring_reg[ended_slot];
    ended_word[Q_ROB_LSB+:ROB_W] = rob_reg[ended_slot];
    ended_word[Q_STATUS_LSB+:STATUS_W] = status_reg[ended_slot];
    ended_word[Q_ENGINE_LSB+:2] = ENG_NONE;
    ended_word[Q_BP_CLASS_LSB+:BP_CLASS_W] = BPC_NOT_RUN;
    ended_word[Q_RETRIED_LSB] = retried_reg[ended_slot];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else if (out_open) begin
      res_valid_reg <= scl_take || ended_take;
    end
  end

  always @(posedge clk) begin
    if (scl_take) begin
      res_data_reg <= scl_word;
    end else if (ended_take) begin
      res_data_reg <= ended_word;
    end
  end

  assign res_valid = res_valid_reg;
  assign res_data  = res_data_reg;

  // ===========================================================================
  // Slot state update
  // ===========================================================================
  // Events of one cycle meet here in a fixed order: intake, dispatch, done,
  // commit, engine, abort, result and release. A done or an engine result
  // that arrives in the cycle the abort is first seen wins, so the job keeps
  // its own outcome.
  wire             rr_fire;
  wire             rr_error;
  reg  [SLOTS-1:0] release_mask;

  assign rr_fire  = rr_done_valid && rr_done_ready;
  assign rr_error = rr_done_err[1];

  // Status of a job that ends outside the engine
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      status_load[slot]  = 1'b0;
      status_value[slot] = ST_ABORTED;
      if (busy_reg[slot] && ring_aborting[slot] && !sent_reg[slot] && !ended_reg[slot]) begin
        status_load[slot] = 1'b1;
      end
      if (rr_fire && rr_done_hot[slot] && !ended_reg[slot] && (rr_error || rr_done_all_zero)) begin
        status_load[slot] = 1'b1;
        if (!rr_error) begin
          status_value[slot] = ST_NOT_FOUND;
        end else if (rr_done_err == AXI_RESP_SLVERR) begin
          status_value[slot] = ST_ERR_RD_SLVERR;
        end else begin
          status_value[slot] = ST_ERR_RD_DECERR;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (status_load[slot]) begin
        status_reg[slot] <= status_value[slot];
      end
    end
  end

  always @(*) begin
    release_mask = busy_reg & sent_reg & ~fetch_reg;
    if (dispatch_valid_reg) begin
      release_mask[dispatch_slot_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= {SLOTS{1'b0}};
      dispatch_reg <= {SLOTS{1'b0}};
      fetch_reg    <= {SLOTS{1'b0}};
      filled_reg   <= {SLOTS{1'b0}};
      queued_reg   <= {SLOTS{1'b0}};
      ended_reg    <= {SLOTS{1'b0}};
      sent_reg     <= {SLOTS{1'b0}};
      aborted_reg  <= {SLOTS{1'b0}};
      retried_reg  <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin

        // Abort of jobs outside the engine
        if (busy_reg[slot] && ring_aborting[slot] && !sent_reg[slot]) begin
          if ((run_valid_reg && run_hot[slot]) || (offer_reg && commit_hot[slot])) begin
            aborted_reg[slot] <= 1'b1;
          end else if (!ended_reg[slot]) begin
            ended_reg[slot]    <= 1'b1;
            dispatch_reg[slot] <= 1'b0;
            queued_reg[slot]   <= 1'b0;
          end
        end

        // Intake
        if (job_accept && free_first[slot]) begin
          busy_reg[slot]     <= 1'b1;
          dispatch_reg[slot] <= 1'b1;
          fetch_reg[slot]    <= 1'b0;
          filled_reg[slot]   <= 1'b0;
          queued_reg[slot]   <= 1'b0;
          ended_reg[slot]    <= 1'b0;
          sent_reg[slot]     <= 1'b0;
          aborted_reg[slot]  <= 1'b0;
          retried_reg[slot]  <= 1'b0;
        end

        // Rate recovery start
        if (dispatch_fire && dispatch_hot[slot]) begin
          dispatch_reg[slot] <= 1'b0;
          fetch_reg[slot]    <= 1'b1;
          filled_reg[slot]   <= 1'b0;
          queued_reg[slot]   <= !ended_reg[slot] && !ring_aborting[slot];
        end

        // Rate recovery done: a read error or an all-zero slot ends the job
        if (rr_fire && rr_done_hot[slot]) begin
          fetch_reg[slot] <= 1'b0;
          if (!ended_reg[slot]) begin
            if (rr_error || rr_done_all_zero) begin
              ended_reg[slot]  <= 1'b1;
              queued_reg[slot] <= 1'b0;
            end else begin
              filled_reg[slot] <= 1'b1;
            end
          end
        end

        // Commit
        if (commit_fire && commit_choice[slot]) begin
          queued_reg[slot] <= 1'b0;
        end

        // Engine result: one retry through rate recovery after a store error
        if (run_retry && run_hot[slot]) begin
          retried_reg[slot]  <= 1'b1;
          filled_reg[slot]   <= 1'b0;
          dispatch_reg[slot] <= 1'b1;
        end
        if (scl_take && run_hot[slot]) begin
          ended_reg[slot] <= 1'b1;
          sent_reg[slot]  <= 1'b1;
        end

        // Result sent
        if (ended_take && ended_first[slot]) begin
          sent_reg[slot] <= 1'b1;
        end

        // Release
        if (release_mask[slot]) begin
          busy_reg[slot] <= 1'b0;
        end
      end
    end
  end

endmodule

`default_nettype wire
