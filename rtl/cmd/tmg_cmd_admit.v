// ---------------------------------------------------------------------------
// tmg_cmd_admit.v : high-priority admission, roles and follower completion
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_admit (
    clk,
    rst_n,
    size,
    aborting,
    cancel,
    dispatch,
    dispatch_entry,
    dispatch_job,
    dispatch_job_data,
    dispatch_ready,
    start_taken,
    start_stale,
    scan_start_valid,
    scan_start_index,
    scan_start_count,
    scan_done_pulse,
    scan_busy,
    lookup_position,
    lookup_role,
    lookup_leader,
    lookup_group,
    lookup_rntis,
    lookup_rnti_count,
    send_valid,
    send_ready,
    send_data,
    release_valid,
    release_entry,
    release_abort,
    resend_valid,
    resend_entry,
    rob_head_valid,
    rob_head_entry,
    rob_head_status,
    rob_head_use_result,
    rob_head_result,
    head_valid,
    head_status,
    head_use_result,
    head_result,
    retire,
    cache_clear,
    cache_wr_valid,
    cache_wr_ready,
    cache_wr_entry,
    cache_wr_outcome,
    cache_wr_found,
    cache_wr_rnti,
    cache_wr_engine,
    cache_wr_bp_iters,
    cache_wr_bp_class,
    cache_wr_retried,
    cache_wr_metric,
    cache_wr_bp_extra,
    cache_wr_q_shift,
    cache_wr_payload,
    cache_wr_length,
    cache_rd_valid,
    cache_rd_ready,
    cache_rd_entry,
    cache_rd_stored,
    cache_rd_rntis,
    cache_rd_rnti_count,
    cache_rd_length,
    cache_rd_done_pulse,
    cache_rd_complete,
    cache_rd_found,
    cache_rd_rnti,
    cache_rd_rnti_idx,
    cache_rd_engine,
    cache_rd_bp_iters,
    cache_rd_bp_class,
    cache_rd_retried,
    cache_rd_metric,
    cache_rd_bp_extra,
    cache_rd_q_shift,
    cache_rd_payload
);

  `include "tmg_defs.vh"

  parameter integer DEPTH = ROB_HP_DEPTH;

  localparam integer ENTRY_W = $clog2(DEPTH);
  localparam integer RESULT_DATA_W = RESULT_W - Q_STATUS_LSB;
  localparam integer UNION_W = RNTI_MAX * RNTI_W;
  localparam integer COUNT_W = 3;
  localparam integer LENGTH_W = 8;
  localparam integer FIELDS_W = J_OUT_ADDR_LSB - J_TYPE_LSB;
  localparam integer STORE_W = FIELDS_W + RING_IDX_W + BP_LIST_W + 1;
  localparam integer ITEM_W = ENTRY_W + 1 + 1 + OCC_W + RING_IDX_W;

  // Result fields, relative to the stored result
  localparam integer RS_FOUND = Q_FOUND_LSB - Q_STATUS_LSB;
  localparam integer RS_FOLLOWER = Q_FOLLOWER_LSB - Q_STATUS_LSB;
  localparam integer RS_RNTI_IDX = Q_RNTI_IDX_LSB - Q_STATUS_LSB;
  localparam integer RS_RNTI = Q_RNTI_LSB - Q_STATUS_LSB;
  localparam integer RS_ENGINE = Q_ENGINE_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_ITERS = Q_BP_ITERS_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_CLASS = Q_BP_CLASS_LSB - Q_STATUS_LSB;
  localparam integer RS_RETRIED = Q_RETRIED_LSB - Q_STATUS_LSB;
  localparam integer RS_METRIC = Q_METRIC_LSB - Q_STATUS_LSB;
  localparam integer RS_LEADER = Q_LEADER_LSB - Q_STATUS_LSB;
  localparam integer RS_PAYLOAD = Q_PAYLOAD_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_EXTRA = Q_BP_EXTRA_LSB - Q_STATUS_LSB;
  localparam integer RS_Q_SHIFT = Q_Q_SHIFT_LSB - Q_STATUS_LSB;

  // Roles
  localparam [1:0] ROLE_NONE = 2'd0;
  localparam [1:0] ROLE_LEADER = 2'd1;
  localparam [1:0] ROLE_FOLLOWER = 2'd2;

  // Admission states
  localparam [2:0] ADMIT_IDLE = 3'd0;
  localparam [2:0] ADMIT_SCAN = 3'd1;
  localparam [2:0] ADMIT_LOOKUP = 3'd2;
  localparam [2:0] ADMIT_UNION = 3'd3;
  localparam [2:0] ADMIT_DECIDE = 3'd4;
  localparam [2:0] ADMIT_SEND = 3'd5;
  localparam [2:0] ADMIT_FALLBACK_READ = 3'd6;
  localparam [2:0] ADMIT_FALLBACK_SEND = 3'd7;

  // Follower states
  localparam [1:0] FOLLOW_IDLE = 2'd0;
  localparam [1:0] FOLLOW_READ = 2'd1;
  localparam [1:0] FOLLOW_SEND = 2'd2;

  input wire clk;
  input wire rst_n;

  // Ring
  input wire [RING_SIZE_W-1:0] size;
  input wire aborting;
  input wire cancel;

  // Checked descriptors of the ring
  input wire dispatch;
  input wire [ROB_W-1:0] dispatch_entry;
  input wire dispatch_job;
  input wire [JOB_W-1:0] dispatch_job_data;
  output wire dispatch_ready;
  output wire start_taken;
  input wire start_stale;

  // Occasion scan
  output wire scan_start_valid;
  output wire [RING_IDX_W-1:0] scan_start_index;
  output wire [OCC_W-1:0] scan_start_count;
  input wire scan_done_pulse;
  input wire scan_busy;
  output wire [OCC_W-1:0] lookup_position;
  input wire [1:0] lookup_role;
  input wire [OCC_W-1:0] lookup_leader;
  output wire [OCC_W-1:0] lookup_group;
  input wire [UNION_W-1:0] lookup_rntis;
  input wire [COUNT_W-1:0] lookup_rnti_count;

  // Jobs to the scheduler
  output wire send_valid;
  input wire send_ready;
  output wire [JOB_W-1:0] send_data;

  // Reorder buffer control
  output wire release_valid;
  output wire [ENTRY_W-1:0] release_entry;
  output wire release_abort;
  output wire resend_valid;
  output wire [ENTRY_W-1:0] resend_entry;

  // Reorder buffer head, and the head seen by the completion writer
  input wire rob_head_valid;
  input wire [ENTRY_W-1:0] rob_head_entry;
  input wire [R_STATUS_W-1:0] rob_head_status;
  input wire rob_head_use_result;
  input wire [RESULT_DATA_W-1:0] rob_head_result;
  output wire head_valid;
  output wire [R_STATUS_W-1:0] head_status;
  output wire head_use_result;
  output wire [RESULT_DATA_W-1:0] head_result;
  input wire retire;

  // Outcome cache
  output wire cache_clear;
  output wire cache_wr_valid;
  input wire cache_wr_ready;
  output wire [OCC_W-1:0] cache_wr_entry;
  output wire cache_wr_outcome;
  output wire cache_wr_found;
  output wire [RNTI_W-1:0] cache_wr_rnti;
  output wire [R_ENGINE_W-1:0] cache_wr_engine;
  output wire [BP_ITER_W-1:0] cache_wr_bp_iters;
  output wire [BP_CLASS_W-1:0] cache_wr_bp_class;
  output wire cache_wr_retried;
  output wire [PM_W-1:0] cache_wr_metric;
  output wire [BP_LIST_W-1:0] cache_wr_bp_extra;
  output wire [Q_SHIFT_W-1:0] cache_wr_q_shift;
  output wire [A_MAX-1:0] cache_wr_payload;
  output wire [LENGTH_W-1:0] cache_wr_length;
  output wire cache_rd_valid;
  input wire cache_rd_ready;
  output wire [OCC_W-1:0] cache_rd_entry;
  input wire cache_rd_stored;
  output wire [UNION_W-1:0] cache_rd_rntis;
  output wire [COUNT_W-1:0] cache_rd_rnti_count;
  output wire [LENGTH_W-1:0] cache_rd_length;
  input wire cache_rd_done_pulse;
  input wire cache_rd_complete;
  input wire cache_rd_found;
  input wire [RNTI_W-1:0] cache_rd_rnti;
  input wire [R_RNTI_IDX_W-1:0] cache_rd_rnti_idx;
  input wire [R_ENGINE_W-1:0] cache_rd_engine;
  input wire [BP_ITER_W-1:0] cache_rd_bp_iters;
  input wire [BP_CLASS_W-1:0] cache_rd_bp_class;
  input wire cache_rd_retried;
  input wire [PM_W-1:0] cache_rd_metric;
  input wire [BP_LIST_W-1:0] cache_rd_bp_extra;
  input wire [Q_SHIFT_W-1:0] cache_rd_q_shift;
  input wire [A_MAX-1:0] cache_rd_payload;

  // ===========================================================================
  // Dispatched descriptors, in ring order
  // ===========================================================================
  wire                       item_ready;
  wire                       item_valid;
  wire                       item_take;
  wire [         ITEM_W-1:0] item;
  wire [        ENTRY_W-1:0] item_entry;
  wire                       item_job;
  wire                       item_occ_start;
  wire [          OCC_W-1:0] item_occ_count;
  wire [     RING_IDX_W-1:0] item_index;
  wire [$clog2(DEPTH+1)-1:0] unused_item_level;
  wire                       unused_dispatch;

  // Every reserved entry has room here, but the queue takes no push in the
  // first cycle after reset, so the checks hold a descriptor on
  // dispatch_ready instead of losing it.
  tmg_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DEPTH)
  ) u_items (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(dispatch),
      .s_ready(item_ready),
      .s_data({
        dispatch_entry[ENTRY_W-1:0],
        dispatch_job,
        dispatch_job_data[J_OCC_START_LSB],
        dispatch_job_data[J_OCC_CNT_LSB+:OCC_W],
        dispatch_job_data[J_INDEX_LSB+:RING_IDX_W]
      }),
      .m_valid(item_valid),
      .m_ready(item_take),
      .m_data(item),
      .full(),
      .empty(),
      .level(unused_item_level)
  );

  assign {item_entry, item_job, item_occ_start, item_occ_count, item_index} = item;
  assign dispatch_ready = item_ready;
  assign unused_dispatch = ^{dispatch_entry, dispatch_job_data[J_ROB_LSB-1:0],
                             dispatch_job_data[J_ROB_LSB+:ROB_W],
                             dispatch_job_data[J_OUT_ADDR_LSB+:ADDR_W]};

  // ===========================================================================
  // Job store
  // ===========================================================================
  // The output address is not kept, because high-priority jobs are DCI
  // candidates and have none.
  reg                   store_read;
  reg  [   ENTRY_W-1:0] store_raddr;
  wire [   STORE_W-1:0] store_rdata;
  wire [  FIELDS_W-1:0] stored_fields;
  wire [RING_IDX_W-1:0] stored_index;
  wire [ BP_LIST_W-1:0] stored_bp_list;
  wire                  stored_quant;
  wire [   STORE_W-1:0] store_wdata;

  assign store_wdata = {
    dispatch_job_data[J_QUANT_LSB],
    dispatch_job_data[J_BP_LIST_LSB+:BP_LIST_W],
    dispatch_job_data[J_INDEX_LSB+:RING_IDX_W],
    dispatch_job_data[J_TYPE_LSB+:FIELDS_W]
  };

  tmg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STORE_W)
  ) u_store (
      .clk  (clk),
      .re   (store_read),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .we   (dispatch),
      .waddr(dispatch_entry[ENTRY_W-1:0]),
      .wdata(store_wdata)
  );

  assign stored_fields  = store_rdata[FIELDS_W-1:0];
  assign stored_index   = store_rdata[FIELDS_W+:RING_IDX_W];
  assign stored_bp_list = store_rdata[FIELDS_W+RING_IDX_W+:BP_LIST_W];
  assign stored_quant   = store_rdata[STORE_W-1];

  // ===========================================================================
  // Entry context
  // ===========================================================================
  // Role, leader and RNTI list are bound at admission and kept until the
  // entry retires, so a later scan cannot change them.
  reg  [      DEPTH-1:0] admitted_reg;
  reg  [      DEPTH-1:0] opens_reg;
  reg  [      DEPTH-1:0] leads_reg;
  reg  [      DEPTH-1:0] follows_reg;
  reg  [      DEPTH-1:0] resolved_reg;
  reg  [      OCC_W-1:0] leader_position_reg[0:DEPTH-1];
  reg  [ RING_IDX_W-1:0] leader_index_reg   [0:DEPTH-1];
  reg  [    UNION_W-1:0] own_rntis_reg      [0:DEPTH-1];
  reg  [    COUNT_W-1:0] own_count_reg      [0:DEPTH-1];
  reg  [   LENGTH_W-1:0] length_reg         [0:DEPTH-1];

  // ===========================================================================
  // Admission
  // ===========================================================================
  reg  [            2:0] admit_state_reg;
  reg                    in_occasion_reg;
  reg  [      OCC_W-1:0] position_reg;
  reg  [      OCC_W-1:0] left_reg;
  reg  [ RING_IDX_W-1:0] occasion_index_reg;
  reg  [            1:0] role_reg;
  reg  [      OCC_W-1:0] leader_reg;
  reg  [    UNION_W-1:0] union_reg;
  reg  [    COUNT_W-1:0] union_count_reg;
  reg  [      JOB_W-1:0] send_data_reg;
  reg                    fallback_reg;
  wire [            1:0] role;
  wire [RING_SIZE_W-1:0] leader_sum;
  wire [ RING_IDX_W-1:0] leader_index;
  reg  [      JOB_W-1:0] stored_job;
  wire                   starts_occasion;
  wire                   fallback_sent;
  wire                   fallback_dropped;

  assign role = in_occasion_reg ? role_reg : ROLE_NONE;
  assign leader_sum = {1'b0, occasion_index_reg} + {{(RING_SIZE_W - OCC_W) {1'b0}}, leader_reg};
  assign leader_index = (leader_sum >= size) ? leader_sum[RING_IDX_W-1:0] - size[RING_IDX_W-1:0] :
      leader_sum[RING_IDX_W-1:0];
  // A start fetched before a ring set-up may name slots that firmware has
  // reused since, so it is admitted without a scan and its occasion is not
  // grouped
  assign starts_occasion = !in_occasion_reg && item_job && item_occ_start && !aborting &&
      !start_stale;
  assign fallback_sent = (admit_state_reg == ADMIT_FALLBACK_SEND) && send_ready;
  assign fallback_dropped = (admit_state_reg == ADMIT_FALLBACK_READ) && aborting;
  assign item_take = (admit_state_reg == ADMIT_DECIDE);

  always @(*) begin
    stored_job                           = {JOB_W{1'b0}};
    stored_job[J_RING_LSB]               = RING_HP;
    stored_job[J_TYPE_LSB+:FIELDS_W]     = stored_fields;
    stored_job[J_INDEX_LSB+:RING_IDX_W]  = stored_index;
    stored_job[J_BP_LIST_LSB+:BP_LIST_W] = stored_bp_list;
    stored_job[J_QUANT_LSB]              = stored_quant;
  end

  always @(*) begin
    store_read  = 1'b0;
    store_raddr = item_entry;
    if (admit_state_reg == ADMIT_IDLE && fallback_reg) begin
      store_read  = 1'b1;
      store_raddr = rob_head_entry;
    end else if ((admit_state_reg == ADMIT_IDLE && item_valid && !starts_occasion) ||
                 (admit_state_reg == ADMIT_SCAN && (scan_done_pulse || cancel))) begin
      store_read = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_state_reg <= ADMIT_IDLE;
      in_occasion_reg <= 1'b0;
    end else begin
      case (admit_state_reg)
        ADMIT_IDLE: begin
          if (fallback_reg) begin
            admit_state_reg <= ADMIT_FALLBACK_READ;
          end else if (item_valid && starts_occasion) begin
            if (!scan_busy && !cancel) begin
              admit_state_reg <= ADMIT_SCAN;
            end
          end else if (item_valid) begin
            admit_state_reg <= ADMIT_LOOKUP;
          end
        end
        ADMIT_SCAN: begin
          if (cancel) begin
            admit_state_reg <= ADMIT_LOOKUP;
          end else if (scan_done_pulse) begin
            admit_state_reg    <= ADMIT_LOOKUP;
            in_occasion_reg    <= 1'b1;
            position_reg       <= {OCC_W{1'b0}};
            left_reg           <= item_occ_count;
            occasion_index_reg <= item_index;
          end
        end
        ADMIT_LOOKUP: admit_state_reg <= ADMIT_UNION;
        ADMIT_UNION:  admit_state_reg <= ADMIT_DECIDE;
        ADMIT_DECIDE: begin
          if (in_occasion_reg) begin
            position_reg <= position_reg + 1'b1;
            left_reg     <= left_reg - 1'b1;
            if (left_reg == {{(OCC_W - 1) {1'b0}}, 1'b1}) begin
              in_occasion_reg <= 1'b0;
            end
          end
          if (item_job && !aborting && role != ROLE_FOLLOWER) begin
            admit_state_reg <= ADMIT_SEND;
          end else begin
            admit_state_reg <= ADMIT_IDLE;
          end
        end
        // An offer is held until taken, also when the ring starts to abort
        // meanwhile. The scheduler then ends the job as aborted.
        ADMIT_SEND: begin
          if (send_ready) begin
            admit_state_reg <= ADMIT_IDLE;
          end
        end
        ADMIT_FALLBACK_READ: begin
          if (aborting) begin
            admit_state_reg <= ADMIT_IDLE;
          end else begin
            admit_state_reg <= ADMIT_FALLBACK_SEND;
          end
        end
        default: begin
          if (send_ready) begin
            admit_state_reg <= ADMIT_IDLE;
          end
        end
      endcase
      if (cancel) begin
        in_occasion_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (admit_state_reg == ADMIT_LOOKUP) begin
      role_reg   <= lookup_role;
      leader_reg <= lookup_leader;
    end
    if (admit_state_reg == ADMIT_UNION) begin
      union_reg       <= lookup_rntis;
      union_count_reg <= lookup_rnti_count;
    end
    if (admit_state_reg == ADMIT_DECIDE) begin
      send_data_reg <= stored_job;
      send_data_reg[J_ROB_LSB+:ROB_W] <= {{(ROB_W - ENTRY_W) {1'b0}}, item_entry};
      if (role == ROLE_LEADER) begin
        send_data_reg[J_RNTI_LSB+:UNION_W] <= union_reg;
        send_data_reg[J_RNTI_CNT_LSB+:COUNT_W] <= union_count_reg;
      end
    end
    if (admit_state_reg == ADMIT_FALLBACK_READ) begin
      send_data_reg <= stored_job;
      send_data_reg[J_ROB_LSB+:ROB_W] <= {{(ROB_W - ENTRY_W) {1'b0}}, rob_head_entry};
    end
  end

  // ===========================================================================
  // Follower completion
  // ===========================================================================
  // A follower at the head reads its leader's cache entry. A usable outcome
  // completes it; otherwise it is sent as a job of its own, or aborted when
  // its ring is aborting. A follower whose leader stored no outcome skips the
  // read.
  reg  [              1:0] follow_state_reg;
  reg  [RESULT_DATA_W-1:0] follower_result_reg;
  wire                     head_follows;
  wire                     head_resolved;
  wire                     lookup_due;
  wire                     read_start;
  wire                     read_skip;
  wire                     unused_sizes;

  assign head_follows  = rob_head_valid && admitted_reg[rob_head_entry] &&
      follows_reg[rob_head_entry];
  assign head_resolved = resolved_reg[rob_head_entry];
  assign lookup_due = (follow_state_reg == FOLLOW_IDLE) && head_follows && !head_resolved;
  assign read_start = lookup_due && cache_rd_stored && cache_rd_ready;
  assign read_skip = lookup_due && !cache_rd_stored;
  assign unused_sizes = ^size[RING_SIZE_W-1:RING_IDX_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      follow_state_reg <= FOLLOW_IDLE;
      fallback_reg     <= 1'b0;
    end else begin
      case (follow_state_reg)
        FOLLOW_IDLE: begin
          if (read_start) begin
            follow_state_reg <= FOLLOW_READ;
          end else if (read_skip) begin
            follow_state_reg <= FOLLOW_SEND;
            fallback_reg     <= 1'b1;
          end
        end
        FOLLOW_READ: begin
          if (cache_rd_done_pulse) begin
            if (cache_rd_complete) begin
              follow_state_reg <= FOLLOW_IDLE;
            end else begin
              follow_state_reg <= FOLLOW_SEND;
              fallback_reg     <= 1'b1;
            end
          end
        end
        default: begin
          // The admission path sends the job, or gives it up on an abort
          if (fallback_sent || fallback_dropped) begin
            follow_state_reg <= FOLLOW_IDLE;
            fallback_reg     <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cache_rd_done_pulse && cache_rd_complete) begin
      follower_result_reg <= {RESULT_DATA_W{1'b0}};
      follower_result_reg[R_STATUS_W-1:0] <= cache_rd_found ? ST_OK : ST_NOT_FOUND;
      follower_result_reg[RS_FOUND] <= cache_rd_found;
      follower_result_reg[RS_FOLLOWER] <= 1'b1;
      follower_result_reg[RS_RNTI_IDX+:R_RNTI_IDX_W] <= cache_rd_rnti_idx;
      follower_result_reg[RS_RNTI+:RNTI_W] <= cache_rd_rnti;
      follower_result_reg[RS_ENGINE+:R_ENGINE_W] <= cache_rd_engine;
      follower_result_reg[RS_BP_ITERS+:BP_ITER_W] <= cache_rd_bp_iters;
      follower_result_reg[RS_BP_CLASS+:BP_CLASS_W] <= cache_rd_bp_class;
      follower_result_reg[RS_RETRIED] <= cache_rd_retried;
      follower_result_reg[RS_METRIC+:PM_W] <= cache_rd_metric;
      follower_result_reg[RS_BP_EXTRA+:BP_LIST_W] <= cache_rd_bp_extra;
      follower_result_reg[RS_Q_SHIFT+:Q_SHIFT_W] <= cache_rd_q_shift;
      follower_result_reg[RS_LEADER+:RING_IDX_W] <= leader_index_reg[rob_head_entry];
      follower_result_reg[RS_PAYLOAD+:A_MAX] <= cache_rd_payload;
    end
  end

  // ===========================================================================
  // Context updates
  // ===========================================================================
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      admitted_reg <= {DEPTH{1'b0}};
      opens_reg    <= {DEPTH{1'b0}};
      leads_reg    <= {DEPTH{1'b0}};
      follows_reg  <= {DEPTH{1'b0}};
      resolved_reg <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (retire && rob_head_entry == entry[ENTRY_W-1:0]) begin
          admitted_reg[entry] <= 1'b0;
          opens_reg[entry]    <= 1'b0;
          leads_reg[entry]    <= 1'b0;
          follows_reg[entry]  <= 1'b0;
          resolved_reg[entry] <= 1'b0;
        end
        if (admit_state_reg == ADMIT_DECIDE && item_entry == entry[ENTRY_W-1:0]) begin
          admitted_reg[entry] <= 1'b1;
          opens_reg[entry]    <= in_occasion_reg && (position_reg == {OCC_W{1'b0}});
          leads_reg[entry]    <= (role == ROLE_LEADER);
          follows_reg[entry]  <= item_job && !aborting && (role == ROLE_FOLLOWER);
        end
        if (rob_head_entry == entry[ENTRY_W-1:0]) begin
          if (cache_rd_done_pulse && cache_rd_complete) begin
            resolved_reg[entry] <= 1'b1;
          end
          if (fallback_sent || fallback_dropped) begin
            follows_reg[entry] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (admit_state_reg == ADMIT_DECIDE) begin
      leader_position_reg[item_entry] <= leader_reg;
      leader_index_reg[item_entry] <= leader_index;
      own_rntis_reg[item_entry] <= stored_fields[J_RNTI_LSB-J_TYPE_LSB+:UNION_W];
      own_count_reg[item_entry] <= stored_fields[J_RNTI_CNT_LSB-J_TYPE_LSB+:COUNT_W];
      length_reg[item_entry] <= stored_fields[J_K_LSB-J_TYPE_LSB+:LENGTH_W] - CRC24_W[LENGTH_W-1:0];
    end
  end

  // ===========================================================================
  // Head filter
  // ===========================================================================
  // A decoder result reports a match only for an RNTI of the entry's own
  // list, at its lowest index there.
  reg     [RESULT_DATA_W-1:0] filtered;
  reg     [   R_STATUS_W-1:0] filtered_status;
  reg                         in_list;
  reg     [ R_RNTI_IDX_W-1:0] own_index;
  wire    [      UNION_W-1:0] head_rntis;
  wire    [      COUNT_W-1:0] head_count;
  integer                     item_index_loop;

  assign head_rntis = own_rntis_reg[rob_head_entry];
  assign head_count = own_count_reg[rob_head_entry];

  always @(*) begin
    in_list   = 1'b0;
    own_index = {R_RNTI_IDX_W{1'b0}};
    for (
        item_index_loop = RNTI_MAX - 1; item_index_loop >= 0; item_index_loop = item_index_loop - 1
    ) begin
      if (item_index_loop < head_count && head_rntis[item_index_loop*RNTI_W+:RNTI_W] ==
          rob_head_result[RS_RNTI+:RNTI_W]) begin
        in_list   = 1'b1;
        own_index = item_index_loop[R_RNTI_IDX_W-1:0];
      end
    end
    filtered = rob_head_result;
    filtered[RS_FOLLOWER] = 1'b0;
    filtered[RS_LEADER+:RING_IDX_W] = {RING_IDX_W{1'b0}};
    filtered_status = rob_head_status;
    if (rob_head_status == ST_OK && rob_head_result[RS_FOUND]) begin
      if (in_list) begin
        filtered[RS_RNTI_IDX+:R_RNTI_IDX_W] = own_index;
      end else begin
        filtered_status                     = ST_NOT_FOUND;
        filtered[R_STATUS_W-1:0]            = ST_NOT_FOUND;
        filtered[RS_FOUND]                  = 1'b0;
        filtered[RS_RNTI_IDX+:R_RNTI_IDX_W] = {R_RNTI_IDX_W{1'b0}};
        filtered[RS_RNTI+:RNTI_W]           = {RNTI_W{1'b0}};
        filtered[RS_PAYLOAD+:PAYLOAD_W]     = {PAYLOAD_W{1'b0}};
      end
    end
  end

  // A follower waits for its lookup, and a leader for the cache to be free,
  // so its retirement can always write the cache.
  assign head_valid = rob_head_valid && admitted_reg[rob_head_entry] &&
      !(follows_reg[rob_head_entry] && !head_resolved) &&
      !(leads_reg[rob_head_entry] && !cache_wr_ready);
  assign head_status = head_resolved ? follower_result_reg[R_STATUS_W-1:0] :
      rob_head_use_result ? filtered_status : rob_head_status;
  assign head_use_result = head_resolved || rob_head_use_result;
  assign head_result = head_resolved ? follower_result_reg :
      rob_head_use_result ? filtered : rob_head_result;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign start_taken = item_take && item_occ_start;
  assign scan_start_valid = (admit_state_reg == ADMIT_IDLE) && !fallback_reg && item_valid &&
      starts_occasion && !scan_busy && !cancel;
  assign scan_start_index = item_index;
  assign scan_start_count = item_occ_count;
  assign lookup_position = position_reg;
  assign lookup_group = leader_reg;

  assign send_valid = (admit_state_reg == ADMIT_SEND) || (admit_state_reg == ADMIT_FALLBACK_SEND);
  assign send_data = send_data_reg;

  // Entries that are not sent leave the waiting state here
  assign release_valid = (admit_state_reg == ADMIT_DECIDE && (!item_job ? 1'b0 :
      (aborting || role == ROLE_FOLLOWER))) || fallback_dropped;
  assign release_entry = (admit_state_reg == ADMIT_DECIDE) ? item_entry : rob_head_entry;
  assign release_abort = !(admit_state_reg == ADMIT_DECIDE && !aborting);
  // A follower sent on its own waits again from the start of its offer, so
  // an abort during the offer marks it like any job at the scheduler.
  assign resend_valid = (admit_state_reg == ADMIT_FALLBACK_READ) && !aborting;
  assign resend_entry = rob_head_entry;

  // Cache words of older occasions are dropped when the start descriptor of
  // the next one retires, which is after their last follower in ring order.
  assign cache_clear = retire && opens_reg[rob_head_entry];
  assign cache_wr_valid = retire && leads_reg[rob_head_entry];
  assign cache_wr_entry = leader_position_reg[rob_head_entry];
  assign cache_wr_outcome = rob_head_use_result &&
      (rob_head_status == ST_OK || rob_head_status == ST_NOT_FOUND);
  assign cache_wr_found = rob_head_result[RS_FOUND] && rob_head_status == ST_OK;
  assign cache_wr_rnti = rob_head_result[RS_RNTI+:RNTI_W];
  assign cache_wr_engine = rob_head_result[RS_ENGINE+:R_ENGINE_W];
  assign cache_wr_bp_iters = rob_head_result[RS_BP_ITERS+:BP_ITER_W];
  assign cache_wr_bp_class = rob_head_result[RS_BP_CLASS+:BP_CLASS_W];
  assign cache_wr_retried = rob_head_result[RS_RETRIED];
  assign cache_wr_metric = rob_head_result[RS_METRIC+:PM_W];
  assign cache_wr_bp_extra = rob_head_result[RS_BP_EXTRA+:BP_LIST_W];
  assign cache_wr_q_shift = rob_head_result[RS_Q_SHIFT+:Q_SHIFT_W];
  assign cache_wr_payload = rob_head_result[RS_PAYLOAD+:A_MAX];
  assign cache_wr_length = length_reg[rob_head_entry];

  assign cache_rd_valid = lookup_due && cache_rd_stored;
  assign cache_rd_entry = leader_position_reg[rob_head_entry];
  assign cache_rd_rntis = own_rntis_reg[rob_head_entry];
  assign cache_rd_rnti_count = own_count_reg[rob_head_entry];
  assign cache_rd_length = length_reg[rob_head_entry];

endmodule

`default_nettype wire
