// ---------------------------------------------------------------------------
// tmg_bsched.v : decode scheduler for slots, BP and two SCL engines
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
    rr_start_quant,
    rr_done_valid,
    rr_done_ready,
    rr_done_slot,
    rr_done_err,
    rr_done_all_zero,
    rr_done_q_shift,
    cc_req_valid,
    cc_req_ready,
    cc_req_target,
    cc_req_type,
    cc_req_log2n,
    cc_req_k,
    cc_req_e,
    cc_done_pulse,
    scl_enable,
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
    scl_abort_pulse,
    wdog_scl,
    scl_wdog_pulse,
    bp_next_free,
    bp_next_discard_pulse,
    bp_job_valid,
    bp_job_ready,
    bp_job_slot,
    bp_job_log2n,
    bp_job_k,
    bp_job_type,
    bp_job_rnti_cnt,
    bp_job_rnti,
    bp_job_term,
    bp_job_iter_cap,
    bp_job_scale,
    bp_job_e,
    bp_job_list,
    bp_job_attempt,
    bp_res_valid,
    bp_res_ready,
    bp_res_status,
    bp_res_found,
    bp_res_rnti_idx,
    bp_res_iters,
    bp_res_class,
    bp_res_payload,
    bp_res_extra,
    bp_abort_pulse
);

  `include "tmg_defs.vh"

  localparam integer RNTI_CNT_W = 3;
  localparam integer TYPE_W = 4;
  localparam integer STATUS_W = 8;
  localparam integer ENGINES = SCL_ENGINES;

  // Output lanes
  localparam [1:0] LANE_SCL0 = 2'd0;
  localparam [1:0] LANE_SCL1 = 2'd1;
  localparam [1:0] LANE_BP = 2'd2;

  // Commit kinds of scl_commit_kind
  localparam [1:0] COMMIT_ONLY = 2'd0;
  localparam [1:0] COMMIT_IDLE = 2'd1;
  localparam [1:0] COMMIT_EARLIER = 2'd2;
  localparam [1:0] COMMIT_TIE = 2'd3;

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
  output wire rr_start_quant;
  input wire rr_done_valid;
  output wire rr_done_ready;
  input wire [SLOT_W-1:0] rr_done_slot;
  input wire [1:0] rr_done_err;
  input wire rr_done_all_zero;
  input wire [Q_SHIFT_W-1:0] rr_done_q_shift;

  // Code construction
  output wire cc_req_valid;
  input wire cc_req_ready;
  output wire [1:0] cc_req_target;
  output wire [TYPE_W-1:0] cc_req_type;
  output wire [LOG2N_W-1:0] cc_req_log2n;
  output wire [K_W-1:0] cc_req_k;
  output wire [E_W-1:0] cc_req_e;
  input wire cc_done_pulse;

  // SCL engines, lane e for engine e
  input wire [ENGINES-1:0] scl_enable;
  input wire [ENGINES-1:0] scl_next_free;
  output wire [ENGINES-1:0] scl_next_discard_pulse;
  output wire [ENGINES-1:0] scl_job_valid;
  input wire [ENGINES-1:0] scl_job_ready;
  output wire [ENGINES*SLOT_W-1:0] scl_job_slot;
  output wire [ENGINES*LIST_LOG2_W-1:0] scl_job_list_log2;
  output wire [ENGINES*LOG2N_W-1:0] scl_job_log2n;
  output wire [ENGINES*K_W-1:0] scl_job_k;
  output wire [ENGINES*TYPE_W-1:0] scl_job_type;
  output wire [ENGINES*RNTI_CNT_W-1:0] scl_job_rnti_cnt;
  output wire [ENGINES*RNTI_MAX*RNTI_W-1:0] scl_job_rnti;
  input wire [ENGINES-1:0] scl_res_valid;
  output wire [ENGINES-1:0] scl_res_ready;
  input wire [ENGINES*STATUS_W-1:0] scl_res_status;
  input wire [ENGINES-1:0] scl_res_found;
  input wire [ENGINES*2-1:0] scl_res_rnti_idx;
  input wire [ENGINES*PM_W-1:0] scl_res_metric;
  input wire [ENGINES*PAYLOAD_W-1:0] scl_res_payload;
  output wire [ENGINES-1:0] scl_abort_pulse;
  input wire [WDOG_W-1:0] wdog_scl;
  output wire [ENGINES-1:0] scl_wdog_pulse;

  // BP engine
  input wire bp_next_free;
  output wire bp_next_discard_pulse;
  output wire bp_job_valid;
  input wire bp_job_ready;
  output wire [SLOT_W-1:0] bp_job_slot;
  output wire [LOG2N_W-1:0] bp_job_log2n;
  output wire [K_W-1:0] bp_job_k;
  output wire [TYPE_W-1:0] bp_job_type;
  output wire [RNTI_CNT_W-1:0] bp_job_rnti_cnt;
  output wire [RNTI_MAX*RNTI_W-1:0] bp_job_rnti;
  output wire [1:0] bp_job_term;
  output wire [BP_ITER_W-1:0] bp_job_iter_cap;
  output wire [BP_SCALE_W-1:0] bp_job_scale;
  output wire [E_W-1:0] bp_job_e;
  output wire [BP_LIST_W-1:0] bp_job_list;
  output wire [BP_LIST_W-1:0] bp_job_attempt;
  input wire bp_res_valid;
  output wire bp_res_ready;
  input wire [STATUS_W-1:0] bp_res_status;
  input wire bp_res_found;
  input wire [1:0] bp_res_rnti_idx;
  input wire [BP_ITER_W-1:0] bp_res_iters;
  input wire [BP_CLASS_W-1:0] bp_res_class;
  input wire [PAYLOAD_W-1:0] bp_res_payload;
  input wire [BP_LIST_W-1:0] bp_res_extra;
  output wire bp_abort_pulse;

  integer                       slot;
  integer                       lane;

  // ===========================================================================
  // Job store
  // ===========================================================================
  // One entry per store slot, written when the job is accepted. The slot
  // index is the job's name inside the scheduler.
  reg                           ring_reg            [0:SLOTS-1];
  reg     [          ROB_W-1:0] rob_reg             [0:SLOTS-1];
  reg     [         TYPE_W-1:0] type_reg            [0:SLOTS-1];
  reg     [        LOG2N_W-1:0] log2n_reg           [0:SLOTS-1];
  reg     [            K_W-1:0] k_reg               [0:SLOTS-1];
  reg     [            E_W-1:0] e_reg               [0:SLOTS-1];
  reg     [    LIST_LOG2_W-1:0] list_reg            [0:SLOTS-1];
  reg     [     RNTI_CNT_W-1:0] rnti_cnt_reg        [0:SLOTS-1];
  reg     [RNTI_MAX*RNTI_W-1:0] rnti_reg            [0:SLOTS-1];
  reg     [         ADDR_W-1:0] in_addr_reg         [0:SLOTS-1];
  reg                           link_reg            [0:SLOTS-1];
  reg     [         ADDR_W-1:0] link_addr_reg       [0:SLOTS-1];
  reg     [                1:0] term_reg            [0:SLOTS-1];
  reg     [      BP_ITER_W-1:0] iter_cap_reg        [0:SLOTS-1];
  reg     [     BP_SCALE_W-1:0] scale_reg           [0:SLOTS-1];
  reg     [      BP_LIST_W-1:0] bp_list_reg         [0:SLOTS-1];
  reg                           quant_reg           [0:SLOTS-1];
  reg     [      Q_SHIFT_W-1:0] q_shift_reg         [0:SLOTS-1];
  reg     [      BP_LIST_W-1:0] attempt_reg         [0:SLOTS-1];
  reg     [      BP_LIST_W-1:0] bp_extra_reg        [0:SLOTS-1];
  reg     [       STATUS_W-1:0] status_reg          [0:SLOTS-1];
  reg     [          SLOTS-1:0] status_load;
  reg     [       STATUS_W-1:0] status_value        [0:SLOTS-1];
  reg     [      BP_ITER_W-1:0] bp_iters_reg        [0:SLOTS-1];
  reg     [     BP_CLASS_W-1:0] bp_class_reg        [0:SLOTS-1];

  // ===========================================================================
  // Slot state
  // ===========================================================================
  // busy      allocated to a job
  // dispatch  waiting for rate recovery to start
  // fetch     rate recovery started, done not yet seen
  // filled    slot full after a clean done
  // queued    in its ring's queue of one engine, not yet committed
  // to_bp     the queue is BP's; cleared by a BP miss
  // ended     result decided, waiting to be sent
  // sent      result sent, slot waits for rate recovery to let go
  // aborted   ring aborted while the job was in an engine or offered to it
  // retried   the one retry from memory taken
  reg     [          SLOTS-1:0] busy_reg;
  reg     [          SLOTS-1:0] dispatch_reg;
  reg     [          SLOTS-1:0] fetch_reg;
  reg     [          SLOTS-1:0] filled_reg;
  reg     [          SLOTS-1:0] queued_reg;
  reg     [          SLOTS-1:0] to_bp_reg;
  reg     [          SLOTS-1:0] ended_reg;
  reg     [          SLOTS-1:0] sent_reg;
  reg     [          SLOTS-1:0] aborted_reg;
  reg     [          SLOTS-1:0] retried_reg;
  reg     [          SLOTS-1:0] hp_mask;
  reg     [          SLOTS-1:0] ring_aborting;
  reg                           dispatch_valid_reg;
  reg     [         SLOT_W-1:0] dispatch_slot_reg;
  wire    [        ENGINES-1:0] scl_run_valid;
  wire    [        ENGINES-1:0] scl_commit_valid;
  wire    [ ENGINES*SLOT_W-1:0] scl_commit_slot;
  reg     [        ENGINES-1:0] scl_committed_ready;
  wire                          bp_run_valid_reg;
  wire    [         SLOT_W-1:0] bp_run_slot_reg;
  wire                          bp_commit_valid_reg;
  wire    [         SLOT_W-1:0] bp_commit_slot_reg;
  reg                           bp_committed_ready;

  // Abort of the ring of one slot: the slot picks the ring, then the ring's
  // abort input is taken
  function slot_aborting;
    input [SLOT_W-1:0] pick;
    begin
      slot_aborting = (ring_reg[pick] == RING_HP) ? abort_hp : abort_np;
    end
  endfunction

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hp_mask[slot] = ring_reg[slot] == RING_HP;
      ring_aborting[slot] = hp_mask[slot] ? abort_hp : abort_np;
    end
    // The abort inputs come late, so a slot's ring is selected first and
    // the abort of that ring enters last (slot_aborting)
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin
      scl_committed_ready[lane] = !ended_reg[scl_commit_slot[lane*SLOT_W+:SLOT_W]]
                               && filled_reg[scl_commit_slot[lane*SLOT_W+:SLOT_W]]
                               && !slot_aborting(scl_commit_slot[lane*SLOT_W+:SLOT_W]);
    end
    bp_committed_ready = !ended_reg[bp_commit_slot_reg] && filled_reg[bp_commit_slot_reg]
                      && !slot_aborting(bp_commit_slot_reg);
  end

  // ===========================================================================
  // Queues
  // ===========================================================================
  // A job waits in one queue at a time: dispatch to rate recovery, then the
  // queue of its ring for BP or for SCL. Both SCL engines take from the
  // same two SCL queues. The queues leave the abort inputs out, to keep them
  // off the commit and priority paths. A job can then be committed in the
  // first cycle of an abort, which the commit's cancel handles like any
  // abort after a commit, and from the next cycle the job has ended.
  reg  [SLOTS-1:0] queue_ready;
  reg  [SLOTS-1:0] dispatch_ready;
  wire [SLOTS-1:0] dispatch_oldest;
  reg  [SLOTS-1:0] hp_ready;
  reg  [SLOTS-1:0] np_ready;
  reg  [SLOTS-1:0] bp_hp_ready;
  reg  [SLOTS-1:0] bp_np_ready;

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

  wire [SLOTS-1:0] rr_done_hot;
  wire [SLOTS-1:0] dispatch_hot;
  wire [SLOTS-1:0] bp_commit_hot;
  wire [SLOTS-1:0] bp_run_hot;

  assign rr_done_hot = decode(rr_done_slot);
  assign dispatch_hot = decode(dispatch_slot_reg);
  assign bp_commit_hot = decode(bp_commit_slot_reg);
  assign bp_run_hot = decode(bp_run_slot_reg);

  always @(*) begin
    dispatch_ready = busy_reg & dispatch_reg & ~ended_reg & ~ring_aborting;
    if (dispatch_valid_reg) begin
      dispatch_ready[dispatch_slot_reg] = 1'b0;
    end
    queue_ready = busy_reg & queued_reg & ~ended_reg;
    hp_ready = queue_ready & ~to_bp_reg & hp_mask;
    np_ready = queue_ready & ~to_bp_reg & ~hp_mask;
    bp_hp_ready = queue_ready & to_bp_reg & hp_mask;
    bp_np_ready = queue_ready & to_bp_reg & ~hp_mask;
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
  // The port is held low in reset, but the state logic uses the ungated
  // term, because every register it feeds is reset anyway.
  assign job_ready  = rst_n && !(&busy_reg);
  assign job_accept = job_valid && !(&busy_reg);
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
      term_reg[alloc_slot]      <= job_data[J_TERM_LSB+:2];
      iter_cap_reg[alloc_slot]  <= job_data[J_BP_ITER_LSB+:BP_ITER_W];
      scale_reg[alloc_slot]     <= job_data[J_BP_SCALE_LSB+:BP_SCALE_W];
      bp_list_reg[alloc_slot]   <= job_data[J_BP_LIST_LSB+:BP_LIST_W];
      quant_reg[alloc_slot]     <= job_data[J_QUANT_LSB];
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
  assign rr_start_quant = quant_reg[dispatch_slot_reg];

  assign rr_done_ready = rst_n;

  // ===========================================================================
  // Commit to the next-job buffers
  // ===========================================================================
  wire [      SLOTS-1:0] commit_choice;
  wire                   commit_fire;
  wire [SLOTS*SLOTS-1:0] age_order;
  wire [      SLOTS-1:0] bp_commit_choice;
  wire                   bp_commit_fire;
  wire                   bp_commit_open;
  wire                   bp_offer_reg;
  wire                   bp_miss;
  reg  [      SLOTS-1:0] enter_one_hot;

  always @(*) begin
    enter_one_hot = {SLOTS{1'b0}};
    if (dispatch_fire) begin
      enter_one_hot = enter_one_hot | dispatch_hot;
    end
    if (bp_miss) begin
      enter_one_hot = enter_one_hot | bp_run_hot;
    end
  end

  tmg_bsched_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_pulse     (job_accept),
      .alloc_one_hot   (free_first),
      .dispatch_ready  (dispatch_ready),
      .dispatch_oldest (dispatch_oldest),
      .enter_one_hot   (enter_one_hot),
      .age_order       (age_order),
      .hp_ready        (hp_ready),
      .np_ready        (np_ready),
      .commit_choice   (commit_choice),
      .commit_fire     (commit_fire),
      .bp_hp_ready     (bp_hp_ready),
      .bp_np_ready     (bp_np_ready),
      .bp_commit_choice(bp_commit_choice),
      .bp_commit_fire  (bp_commit_fire)
  );

  assign bp_commit_fire = bp_commit_open && (bp_commit_choice != {SLOTS{1'b0}});

  // ===========================================================================
  // SCL engine choice
  // ===========================================================================
  // The job at the head of the SCL queues goes to an enabled engine whose
  // next set is open: an idle engine first, then the engine whose running
  // job started earlier, SCL0 on a tie. An enable of 2'b00 never comes from
  // the register, and is taken as SCL0 alone so that no job is stranded.
  wire [ENGINES-1:0] scl_open;
  wire [ENGINES-1:0] scl_enable_used;
  wire [ENGINES-1:0] scl_able;
  wire [ENGINES-1:0] scl_job_fire;
  reg  [ENGINES-1:0] scl_pick;
  reg  [        1:0] scl_pick_kind;
  reg                start_tie_reg;
  reg                scl1_first_reg;
  wire [ENGINES-1:0] scl_commit_pulse;
  // Read by the top-level cover points only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] scl_commit_kind;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scl_enable_used = (scl_enable == {ENGINES{1'b0}}) ? 2'b01 : scl_enable;
  assign scl_able = scl_enable_used & scl_open;
  assign scl_job_fire = scl_job_valid & scl_job_ready;

  always @(*) begin
    scl_pick = 2'b00;
    scl_pick_kind = COMMIT_ONLY;
    case (scl_able)
      2'b01:   scl_pick = 2'b01;
      2'b10:   scl_pick = 2'b10;
      2'b11: begin
        if (scl_run_valid[0] != scl_run_valid[1]) begin
          scl_pick = scl_run_valid[0] ? 2'b10 : 2'b01;
          scl_pick_kind = COMMIT_IDLE;
        end else if (!scl_run_valid[0] || start_tie_reg) begin
          scl_pick = 2'b01;
          scl_pick_kind = COMMIT_TIE;
        end else begin
          scl_pick = scl1_first_reg ? 2'b10 : 2'b01;
          scl_pick_kind = COMMIT_EARLIER;
        end
      end
      default: scl_pick = 2'b00;
    endcase
  end

  assign scl_commit_pulse = (commit_choice != {SLOTS{1'b0}}) ? scl_pick : 2'b00;
  assign scl_commit_kind = scl_pick_kind;
  assign commit_fire = scl_commit_pulse != 2'b00;

  // Start order of the running jobs, read only while both engines run
  always @(posedge clk) begin
    if (!rst_n) begin
      start_tie_reg  <= 1'b0;
      scl1_first_reg <= 1'b0;
    end else if (scl_job_fire != 2'b00) begin
      start_tie_reg  <= scl_job_fire == 2'b11;
      scl1_first_reg <= scl_job_fire == 2'b01;
    end
  end

  // ===========================================================================
  // Code construction
  // ===========================================================================
  // One build at a time. SCL builds go first, the engine that has waited
  // longer first and the older job on a tie, and BP builds next. The request
  // register picks again every cycle until code construction takes it, so
  // an SCL request replaces a BP request that is still waiting, and the next
  // request is ready in the cycle the build in progress ends.
  reg                cc_valid_reg;
  reg  [        1:0] cc_owner_reg;
  reg                build_busy_reg;
  reg  [        1:0] build_owner_reg;
  reg  [ENGINES-1:0] scl_first_reg;
  reg  [ENGINES-1:0] scl_first_next;
  wire [ENGINES-1:0] scl_cc_want;
  wire               bp_cc_want;
  wire [ENGINES-1:0] scl_cc_left;
  wire               bp_cc_left;
  wire [ENGINES-1:0] scl_cc_grant;
  wire               bp_cc_grant;
  wire [ SLOT_W-1:0] scl0_cc_slot;
  wire [ SLOT_W-1:0] scl1_cc_slot;
  wire               scl0_over_scl1;
  wire               scl0_first;
  wire               pick_scl0;
  wire               pick_scl1;
  wire               pick_bp;
  wire               cc_fire;
  wire               cc_done;
  reg  [ SLOT_W-1:0] cc_slot;

  function automatic older;
    input [SLOT_W-1:0] first;
    input [SLOT_W-1:0] second;
    input [SLOTS*SLOTS-1:0] ages;
    reg [SLOTS-1:0] row;
    begin
      row   = ages[first*SLOTS+:SLOTS];
      older = row[second];
    end
  endfunction

  assign cc_fire = cc_valid_reg && cc_req_ready;
  assign cc_done = cc_done_pulse && build_busy_reg;
  assign scl_cc_grant[0] = cc_fire && (cc_owner_reg == CC_TARGET_SCL);
  assign scl_cc_grant[1] = cc_fire && (cc_owner_reg == CC_TARGET_SCL1);
  assign bp_cc_grant = cc_fire && (cc_owner_reg == CC_TARGET_BP);

  // Requests still open after this cycle's grant
  assign scl_cc_left = scl_cc_want & ~scl_cc_grant;
  assign bp_cc_left = bp_cc_want && !bp_cc_grant;

  // Which SCL engine has waited longer; 2'b00 on a tie
  always @(*) begin
    case (scl_cc_want)
      2'b01:   scl_first_next = 2'b01;
      2'b10:   scl_first_next = 2'b10;
      2'b11:   scl_first_next = scl_first_reg;
      default: scl_first_next = 2'b00;
    endcase
  end

  assign scl0_cc_slot = scl_commit_slot[0+:SLOT_W];
  assign scl1_cc_slot = scl_commit_slot[SLOT_W+:SLOT_W];
  assign scl0_over_scl1 = older(scl0_cc_slot, scl1_cc_slot, age_order);
  assign scl0_first = scl_first_reg[0] || ((scl_first_reg == 2'b00) && scl0_over_scl1);
  assign pick_scl0 = scl_cc_left[0] && (!scl_cc_left[1] || scl0_first);
  assign pick_scl1 = scl_cc_left[1] && !pick_scl0;
  assign pick_bp = bp_cc_left && (scl_cc_left == 2'b00);

  always @(posedge clk) begin
    if (!rst_n) begin
      cc_valid_reg    <= 1'b0;
      cc_owner_reg    <= CC_TARGET_SCL;
      build_busy_reg  <= 1'b0;
      build_owner_reg <= CC_TARGET_SCL;
      scl_first_reg   <= 2'b00;
    end else begin
      scl_first_reg <= scl_first_next;
      cc_valid_reg  <= pick_scl0 || pick_scl1 || pick_bp;
      cc_owner_reg  <= pick_scl0 ? CC_TARGET_SCL : pick_scl1 ? CC_TARGET_SCL1 : CC_TARGET_BP;
      if (cc_done) begin
        build_busy_reg <= 1'b0;
      end
      if (cc_fire) begin
        build_busy_reg  <= 1'b1;
        build_owner_reg <= cc_owner_reg;
      end
    end
  end

  always @(*) begin
    case (cc_owner_reg)
      CC_TARGET_BP:   cc_slot = bp_commit_slot_reg;
      CC_TARGET_SCL1: cc_slot = scl1_cc_slot;
      default:        cc_slot = scl0_cc_slot;
    endcase
  end

  assign cc_req_valid = cc_valid_reg;
  assign cc_req_target = cc_owner_reg;
  assign cc_req_type = type_reg[cc_slot];
  assign cc_req_log2n = log2n_reg[cc_slot];
  assign cc_req_k = k_reg[cc_slot];
  assign cc_req_e = e_reg[cc_slot];

  // ===========================================================================
  // Shift of the adaptive mode
  // ===========================================================================
  // Every done of a slot writes the shift, the done of a retry included, and
  // intake clears it. Only an OK or NOT_FOUND record reports it.
  function automatic [Q_SHIFT_W-1:0] reported_shift;
    input [STATUS_W-1:0] status;
    input [Q_SHIFT_W-1:0] shift;
    begin
      reported_shift = ((status == ST_OK) || (status == ST_NOT_FOUND)) ? shift
                                                                        : {Q_SHIFT_W{1'b0}};
    end
  endfunction

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (job_accept && free_first[slot]) begin
        q_shift_reg[slot] <= {Q_SHIFT_W{1'b0}};
      end else if (rr_done_valid && rr_done_hot[slot]) begin
        q_shift_reg[slot] <= rr_done_q_shift;
      end
    end
  end

  // ===========================================================================
  // SCL engines
  // ===========================================================================
  // An SCL store error or expiry is retried once from memory and goes back to
  // the SCL queue, so the retry can run on either engine.
  wire                        out_open;
  wire [         ENGINES-1:0] scl_offer;
  wire [         ENGINES-1:0] scl_expired;
  wire [         ENGINES-1:0] scl_first_event;
  wire [         ENGINES-1:0] scl_abort_seen;
  wire [         ENGINES-1:0] scl_retry;
  wire [         ENGINES-1:0] scl_claim;
  wire [         ENGINES-1:0] scl_result;
  wire [         ENGINES-1:0] scl_take;
  wire [   ENGINES*SLOTS-1:0] scl_commit_hot;
  wire [   ENGINES*SLOTS-1:0] scl_run_hot;
  wire [ENGINES*RESULT_W-1:0] scl_word;
  reg  [                 2:0] out_pick;

  assign scl_take = scl_result & out_pick[ENGINES-1:0] & {ENGINES{out_open}};

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_scl
      localparam [1:0] ENGINE_CODE = (engine == 0) ? ENG_SCL : ENG_SCL1;
      localparam [1:0] CC_TARGET = (engine == 0) ? CC_TARGET_SCL : CC_TARGET_SCL1;

      wire [         SLOT_W-1:0] commit_slot;
      wire [         SLOT_W-1:0] run_slot;
      wire [       STATUS_W-1:0] status_in;
      wire                       aborted;
      wire [       STATUS_W-1:0] status;
      wire                       found;
      wire [RNTI_MAX*RNTI_W-1:0] rnti_list;
      wire [                1:0] rnti_idx;
      wire [         RNTI_W-1:0] rnti;
      wire                       dci;
      reg  [       RESULT_W-1:0] word;

      tmg_bsched_engine #(
          .WATCHDOG(1)
      ) u_engine (
          .clk            (clk),
          .rst_n          (rst_n),
          .next_free      (scl_next_free[engine]),
          .commit_open    (scl_open[engine]),
          .choice         (commit_choice),
          .commit_fire    (scl_commit_pulse[engine]),
          .commit_valid   (scl_commit_valid[engine]),
          .commit_slot    (commit_slot),
          .committed_ended(ended_reg[commit_slot]),
          .committed_ready(scl_committed_ready[engine]),
          .cc_want        (scl_cc_want[engine]),
          .cc_grant       (scl_cc_grant[engine]),
          .cc_done        (cc_done && (build_owner_reg == CC_TARGET)),
          .job_valid      (scl_offer[engine]),
          .job_ready      (scl_job_ready[engine]),
          .discard_pulse  (scl_next_discard_pulse[engine]),
          .run_valid      (scl_run_valid[engine]),
          .run_slot       (run_slot),
          .res_valid      (scl_res_valid[engine]),
          .run_done       (scl_retry[engine] || scl_take[engine]),
          .abort_seen     (scl_abort_seen[engine]),
          .abort_pulse    (scl_abort_pulse[engine]),
          .wdog_limit     (wdog_scl),
          .wdog_pulse     (scl_wdog_pulse[engine]),
          .expired        (scl_expired[engine])
      );

      assign scl_commit_slot[engine*SLOT_W+:SLOT_W] = commit_slot;
      assign scl_commit_hot[engine*SLOTS+:SLOTS] = decode(commit_slot);
      assign scl_run_hot[engine*SLOTS+:SLOTS] = decode(run_slot);

      // Job offer
      assign scl_job_valid[engine] = scl_offer[engine];
      assign scl_job_slot[engine*SLOT_W+:SLOT_W] = commit_slot;
      assign scl_job_list_log2[engine*LIST_LOG2_W+:LIST_LOG2_W] = list_reg[commit_slot];
      assign scl_job_log2n[engine*LOG2N_W+:LOG2N_W] = log2n_reg[commit_slot];
      assign scl_job_k[engine*K_W+:K_W] = k_reg[commit_slot];
      assign scl_job_type[engine*TYPE_W+:TYPE_W] = type_reg[commit_slot];
      assign scl_job_rnti_cnt[engine*RNTI_CNT_W+:RNTI_CNT_W] = rnti_cnt_reg[commit_slot];
      assign scl_job_rnti[engine*RNTI_MAX*RNTI_W+:RNTI_MAX*RNTI_W] = rnti_reg[commit_slot];

      // Result
      assign status_in = scl_res_status[engine*STATUS_W+:STATUS_W];
      assign scl_first_event[engine] = ((status_in == ST_ERR_ECC) || scl_expired[engine])
                                    && !retried_reg[run_slot];
      assign scl_abort_seen[engine] = aborted_reg[run_slot] || slot_aborting(run_slot);
      assign scl_claim[engine] = scl_res_valid[engine] && scl_run_valid[engine];
      assign scl_retry[engine] = scl_claim[engine] && scl_first_event[engine]
                              && !scl_abort_seen[engine];
      assign scl_result[engine] = scl_claim[engine] && !scl_retry[engine];
      assign scl_res_ready[engine] = rst_n && (scl_retry[engine] || scl_take[engine]);

      // A result that comes back after the ring was aborted reports the
      // abort, and so does a first store error or expiry, which would
      // otherwise be retried
      assign aborted = aborted_reg[run_slot]
                    || (scl_first_event[engine] && slot_aborting(run_slot));
      assign status = aborted ? ST_ABORTED : scl_expired[engine] ? ST_ERR_WATCHDOG : status_in;
      assign found = scl_res_found[engine] && (status_in == ST_OK) && !scl_expired[engine]
                  && !aborted_reg[run_slot];
      assign rnti_list = rnti_reg[run_slot];
      assign rnti_idx = scl_res_rnti_idx[engine*2+:2];
      assign rnti = rnti_list[rnti_idx*RNTI_W+:RNTI_W];
      assign dci = found && (type_reg[run_slot] == JOB_DCI);

      always @(*) begin
        word = {RESULT_W{1'b0}};
        word[Q_RING_LSB] = ring_reg[run_slot];
        word[Q_ROB_LSB+:ROB_W] = rob_reg[run_slot];
        word[Q_STATUS_LSB+:STATUS_W] = status;
        word[Q_FOUND_LSB] = found;
        word[Q_RNTI_IDX_LSB+:2] = dci ? rnti_idx : 2'd0;
        word[Q_RNTI_LSB+:RNTI_W] = dci ? rnti : {RNTI_W{1'b0}};
        word[Q_ENGINE_LSB+:2] = ENGINE_CODE;
        word[Q_BP_ITERS_LSB+:BP_ITER_W] = bp_iters_reg[run_slot];
        word[Q_BP_CLASS_LSB+:BP_CLASS_W] = bp_class_reg[run_slot];
        word[Q_BP_EXTRA_LSB+:BP_LIST_W] = (status == ST_ABORTED) ? {BP_LIST_W{1'b0}}
                                                                 : bp_extra_reg[run_slot];
        word[Q_RETRIED_LSB] = retried_reg[run_slot];
        word[Q_Q_SHIFT_LSB+:Q_SHIFT_W] = reported_shift(status, q_shift_reg[run_slot]);
        word[Q_METRIC_LSB+:PM_W] = found ? scl_res_metric[engine*PM_W+:PM_W] : {PM_W{1'b0}};
        word[Q_PAYLOAD_LSB+:PAYLOAD_W] = found ? scl_res_payload[engine*PAYLOAD_W+:PAYLOAD_W]
                                               : {PAYLOAD_W{1'b0}};
      end

      assign scl_word[engine*RESULT_W+:RESULT_W] = word;
    end
  endgenerate

  // ===========================================================================
  // BP engine
  // ===========================================================================
  // A BP store error is retried the same way and comes back to BP, and a BP
  // miss moves the job to the SCL queue of its ring with its slot full.
  wire bp_first_error;
  wire bp_abort_seen;
  wire bp_retry;
  wire bp_result;
  wire bp_claim;
  wire bp_take;

  assign bp_first_error = (bp_res_status == ST_ERR_ECC) && !retried_reg[bp_run_slot_reg];
  assign bp_abort_seen = aborted_reg[bp_run_slot_reg] || slot_aborting(bp_run_slot_reg);
  assign bp_retry = bp_res_valid && bp_run_valid_reg && bp_first_error && !bp_abort_seen;
  assign bp_miss = bp_res_valid && bp_run_valid_reg && (bp_res_status == ST_NOT_FOUND)
                && !bp_abort_seen;
  assign bp_claim = bp_res_valid && bp_run_valid_reg;
  assign bp_result = bp_claim && !bp_retry && !bp_miss;
  assign bp_take = bp_result && out_open && out_pick[LANE_BP];
  assign bp_res_ready = rst_n && (bp_retry || bp_miss || bp_take);

  tmg_bsched_engine #(
      .WATCHDOG(0)
  ) u_bp (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_free      (bp_next_free),
      .commit_open    (bp_commit_open),
      .choice         (bp_commit_choice),
      .commit_fire    (bp_commit_fire),
      .commit_valid   (bp_commit_valid_reg),
      .commit_slot    (bp_commit_slot_reg),
      .committed_ended(ended_reg[bp_commit_slot_reg]),
      .committed_ready(bp_committed_ready),
      .cc_want        (bp_cc_want),
      .cc_grant       (bp_cc_grant),
      .cc_done        (cc_done && (build_owner_reg == CC_TARGET_BP)),
      .job_valid      (bp_offer_reg),
      .job_ready      (bp_job_ready),
      .discard_pulse  (bp_next_discard_pulse),
      .run_valid      (bp_run_valid_reg),
      .run_slot       (bp_run_slot_reg),
      .res_valid      (bp_res_valid),
      .run_done       (bp_retry || bp_miss || bp_take),
      .abort_seen     (bp_abort_seen),
      .abort_pulse    (bp_abort_pulse),
      .wdog_limit     ({WDOG_W{1'b0}}),
      .wdog_pulse     (),
      .expired        ()
  );

  assign bp_job_valid = bp_offer_reg;
  assign bp_job_slot = bp_commit_slot_reg;
  assign bp_job_log2n = log2n_reg[bp_commit_slot_reg];
  assign bp_job_k = k_reg[bp_commit_slot_reg];
  assign bp_job_type = type_reg[bp_commit_slot_reg];
  assign bp_job_rnti_cnt = rnti_cnt_reg[bp_commit_slot_reg];
  assign bp_job_rnti = rnti_reg[bp_commit_slot_reg];
  assign bp_job_term = term_reg[bp_commit_slot_reg];
  assign bp_job_iter_cap = iter_cap_reg[bp_commit_slot_reg];
  assign bp_job_scale = scale_reg[bp_commit_slot_reg];
  assign bp_job_e = e_reg[bp_commit_slot_reg];
  assign bp_job_list = bp_list_reg[bp_commit_slot_reg];
  assign bp_job_attempt = attempt_reg[bp_commit_slot_reg];

  // ===========================================================================
  // Output turn
  // ===========================================================================
  // The engines that offer a result take the output in turn, from the lane
  // after the last one served, so a result waits behind at most one result of
  // each other engine. A claim holds its turn also when it is a retry or a
  // miss, so the abort inputs never reach the output select.
  reg  [1:0] out_turn_reg;
  wire [2:0] out_claim;

  assign out_claim = {bp_claim, scl_claim};

  always @(*) begin
    case (out_turn_reg)
      LANE_SCL1: begin
        out_pick = out_claim[1] ? 3'b010 : out_claim[2] ? 3'b100 : out_claim[0] ? 3'b001 : 3'b000;
      end
      LANE_BP: begin
        out_pick = out_claim[2] ? 3'b100 : out_claim[0] ? 3'b001 : out_claim[1] ? 3'b010 : 3'b000;
      end
      default: begin
        out_pick = out_claim[0] ? 3'b001 : out_claim[1] ? 3'b010 : out_claim[2] ? 3'b100 : 3'b000;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_turn_reg <= LANE_SCL0;
    end else if (out_pick[LANE_SCL0] && scl_res_ready[0]) begin
      out_turn_reg <= LANE_SCL1;
    end else if (out_pick[LANE_SCL1] && scl_res_ready[1]) begin
      out_turn_reg <= LANE_BP;
    end else if (out_pick[LANE_BP] && bp_res_ready) begin
      out_turn_reg <= LANE_SCL0;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  // Engine results leave in their turn. Other results leave from the lowest
  // slot whose job has ended and whose table build, if any, has finished. A
  // job in rate recovery, or whose start is still offered, holds its result
  // until the done, so no LLR read of a reported job is left in flight. An
  // offer is never withdrawn, so an aborted job still reads its buffer.
  // BP_ITERS, BP_CLASS and BP_EXTRA report the job's finished BP pass, if
  // any, and an aborted record has BP_EXTRA 0.
  reg                        res_valid_reg;
  reg  [       RESULT_W-1:0] res_data_reg;
  reg  [       RESULT_W-1:0] res_data_next;
  reg  [          SLOTS-1:0] ended_ready;
  reg  [          SLOTS-1:0] ended_first;
  wire [         SLOT_W-1:0] ended_slot;
  wire                       ended_take;
  reg  [       RESULT_W-1:0] bp_word;
  reg  [       RESULT_W-1:0] ended_word;
  wire                       bp_aborted;
  wire [       STATUS_W-1:0] bp_status;
  wire                       bp_found;
  wire [RNTI_MAX*RNTI_W-1:0] bp_rnti_list;
  wire [         RNTI_W-1:0] bp_rnti;
  wire                       bp_dci;

  always @(*) begin
    ended_ready = busy_reg & ended_reg & ~sent_reg & ~fetch_reg;
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin
      if (scl_commit_valid[lane]) begin
        ended_ready = ended_ready & ~scl_commit_hot[lane*SLOTS+:SLOTS];
      end
    end
    if (bp_commit_valid_reg) begin
      ended_ready[bp_commit_slot_reg] = 1'b0;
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
  assign ended_take = out_open && (out_claim == 3'b000) && (ended_ready != {SLOTS{1'b0}});

  // A BP result after the abort reports it, and so does a first store error,
  // which would otherwise be retried, and a miss, which would go on to SCL
  assign bp_aborted = aborted_reg[bp_run_slot_reg]
                   || ((bp_first_error || (bp_res_status == ST_NOT_FOUND))
                       && slot_aborting(bp_run_slot_reg));
  assign bp_status = bp_aborted ? ST_ABORTED : bp_res_status;
  assign bp_found = bp_res_found && (bp_res_status == ST_OK) && !aborted_reg[bp_run_slot_reg];
  assign bp_rnti_list = rnti_reg[bp_run_slot_reg];
  assign bp_rnti = bp_rnti_list[bp_res_rnti_idx*RNTI_W+:RNTI_W];
  assign bp_dci = bp_found && (type_reg[bp_run_slot_reg] == JOB_DCI);

  always @(*) begin
    bp_word = {RESULT_W{1'b0}};
    bp_word[Q_RING_LSB] = ring_reg[bp_run_slot_reg];
    bp_word[Q_ROB_LSB+:ROB_W] = rob_reg[bp_run_slot_reg];
    bp_word[Q_STATUS_LSB+:STATUS_W] = bp_status;
    bp_word[Q_FOUND_LSB] = bp_found;
    bp_word[Q_RNTI_IDX_LSB+:2] = bp_dci ? bp_res_rnti_idx : 2'd0;
    bp_word[Q_RNTI_LSB+:RNTI_W] = bp_dci ? bp_rnti : {RNTI_W{1'b0}};
    bp_word[Q_ENGINE_LSB+:2] = ENG_BP;
    bp_word[Q_BP_ITERS_LSB+:BP_ITER_W] = bp_found ? bp_res_iters : bp_iters_reg[bp_run_slot_reg];
    bp_word[Q_BP_CLASS_LSB+:BP_CLASS_W] = bp_found ? bp_res_class : bp_class_reg[bp_run_slot_reg];
    bp_word[Q_BP_EXTRA_LSB+:BP_LIST_W] = bp_found ? bp_res_extra : {BP_LIST_W{1'b0}};
    bp_word[Q_RETRIED_LSB] = retried_reg[bp_run_slot_reg];
    bp_word[Q_Q_SHIFT_LSB+:Q_SHIFT_W] = reported_shift(bp_status, q_shift_reg[bp_run_slot_reg]);
    bp_word[Q_PAYLOAD_LSB+:PAYLOAD_W] = bp_found ? bp_res_payload : {PAYLOAD_W{1'b0}};

    ended_word = {RESULT_W{1'b0}};
    ended_word[Q_RING_LSB] = ring_reg[ended_slot];
    ended_word[Q_ROB_LSB+:ROB_W] = rob_reg[ended_slot];
    ended_word[Q_STATUS_LSB+:STATUS_W] = status_reg[ended_slot];
    ended_word[Q_ENGINE_LSB+:2] = ENG_NONE;
    ended_word[Q_BP_ITERS_LSB+:BP_ITER_W] = bp_iters_reg[ended_slot];
    ended_word[Q_BP_CLASS_LSB+:BP_CLASS_W] = bp_class_reg[ended_slot];
    ended_word[Q_BP_EXTRA_LSB+:BP_LIST_W] = (status_reg[ended_slot] == ST_ABORTED)
        ? {BP_LIST_W{1'b0}} : bp_extra_reg[ended_slot];
    ended_word[Q_RETRIED_LSB] = retried_reg[ended_slot];
    ended_word[Q_Q_SHIFT_LSB+:Q_SHIFT_W] = reported_shift(status_reg[ended_slot],
                                                          q_shift_reg[ended_slot]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else if (out_open) begin
      res_valid_reg <= (scl_take != {ENGINES{1'b0}}) || bp_take || ended_take;
    end
  end

  // The pick is one-hot, so the word is an AND-OR of the four sources
  always @(*) begin
    res_data_next = ({RESULT_W{out_pick[LANE_SCL0]}} & scl_word[0+:RESULT_W])
                  | ({RESULT_W{out_pick[LANE_SCL1]}} & scl_word[RESULT_W+:RESULT_W])
                  | ({RESULT_W{out_pick[LANE_BP]}} & bp_word)
                  | ({RESULT_W{out_claim == 3'b000}} & ended_word);
  end

  always @(posedge clk) begin
    if (out_open) begin
      res_data_reg <= res_data_next;
    end
  end

  assign res_valid = res_valid_reg;
  assign res_data  = res_data_reg;

  // ===========================================================================
  // Slot state update
  // ===========================================================================
  // Events of one cycle meet here in a fixed order: intake, dispatch, done,
  // commit, engines, abort, result and release. A done or an engine result
  // that arrives in the cycle the abort is first seen wins, so the job keeps
  // its own outcome.
  wire             rr_fire;
  wire             rr_error;
  reg  [SLOTS-1:0] release_mask;
  reg  [SLOTS-1:0] in_engine;
  reg  [SLOTS-1:0] scl_retry_hot;
  reg  [SLOTS-1:0] scl_take_hot;

  assign rr_fire  = rr_done_valid;
  assign rr_error = rr_done_err[1];

  // Status of a job that ends outside the engines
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

  // BP pass fields, cleared at intake and set by a miss. A BP store error
  // keeps the attempt whose reload failed, and the retry resumes there.
  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (status_load[slot]) begin
        status_reg[slot] <= status_value[slot];
      end
      if (job_accept && free_first[slot]) begin
        bp_iters_reg[slot] <= {BP_ITER_W{1'b0}};
        bp_class_reg[slot] <= BPC_NOT_RUN;
        bp_extra_reg[slot] <= {BP_LIST_W{1'b0}};
        attempt_reg[slot]  <= {BP_LIST_W{1'b0}};
      end else if (bp_miss && bp_run_hot[slot]) begin
        bp_iters_reg[slot] <= bp_res_iters;
        bp_class_reg[slot] <= bp_res_class;
        bp_extra_reg[slot] <= bp_res_extra;
      end else if (bp_retry && bp_run_hot[slot]) begin
        attempt_reg[slot] <= bp_res_extra;
      end
    end
  end

  always @(*) begin
    release_mask = busy_reg & sent_reg & ~fetch_reg;
    if (dispatch_valid_reg) begin
      release_mask[dispatch_slot_reg] = 1'b0;
    end
    in_engine = {SLOTS{1'b0}};
    scl_retry_hot = {SLOTS{1'b0}};
    scl_take_hot = {SLOTS{1'b0}};
    for (lane = 0; lane < ENGINES; lane = lane + 1) begin
      if (scl_run_valid[lane]) begin
        in_engine = in_engine | scl_run_hot[lane*SLOTS+:SLOTS];
      end
      if (scl_offer[lane]) begin
        in_engine = in_engine | scl_commit_hot[lane*SLOTS+:SLOTS];
      end
      if (scl_retry[lane]) begin
        scl_retry_hot = scl_retry_hot | scl_run_hot[lane*SLOTS+:SLOTS];
      end
      if (scl_take[lane]) begin
        scl_take_hot = scl_take_hot | scl_run_hot[lane*SLOTS+:SLOTS];
      end
    end
    if (bp_run_valid_reg) begin
      in_engine = in_engine | bp_run_hot;
    end
    if (bp_offer_reg) begin
      in_engine = in_engine | bp_commit_hot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= {SLOTS{1'b0}};
      dispatch_reg <= {SLOTS{1'b0}};
      fetch_reg    <= {SLOTS{1'b0}};
      filled_reg   <= {SLOTS{1'b0}};
      queued_reg   <= {SLOTS{1'b0}};
      to_bp_reg    <= {SLOTS{1'b0}};
      ended_reg    <= {SLOTS{1'b0}};
      sent_reg     <= {SLOTS{1'b0}};
      aborted_reg  <= {SLOTS{1'b0}};
      retried_reg  <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin

        // Abort of jobs outside the engines
        if (busy_reg[slot] && ring_aborting[slot] && !sent_reg[slot]) begin
          if (in_engine[slot]) begin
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
          to_bp_reg[slot]    <= job_data[J_BP_EN_LSB];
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

        // Commits
        if ((commit_fire && commit_choice[slot]) || (bp_commit_fire && bp_commit_choice[slot])) begin
          queued_reg[slot] <= 1'b0;
        end

        // SCL results: one retry through rate recovery after a store error
        // or an expiry
        if (scl_retry_hot[slot]) begin
          retried_reg[slot]  <= 1'b1;
          filled_reg[slot]   <= 1'b0;
          dispatch_reg[slot] <= 1'b1;
        end
        if (scl_take_hot[slot]) begin
          ended_reg[slot] <= 1'b1;
          sent_reg[slot]  <= 1'b1;
        end

        // BP result: retry as for SCL, a miss goes on to SCL
        if (bp_retry && bp_run_hot[slot]) begin
          retried_reg[slot]  <= 1'b1;
          filled_reg[slot]   <= 1'b0;
          dispatch_reg[slot] <= 1'b1;
        end
        if (bp_miss && bp_run_hot[slot]) begin
          queued_reg[slot] <= 1'b1;
          to_bp_reg[slot]  <= 1'b0;
        end
        if (bp_take && bp_run_hot[slot]) begin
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
