// ---------------------------------------------------------------------------
// tmg_cmd_scan.v : occasion scan and decode-group table
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_scan (
    clk,
    rst_n,
    base,
    size,
    cancel,
    start_valid,
    start_index,
    start_count,
    done_pulse,
    busy,
    lookup_position,
    lookup_role,
    lookup_leader,
    lookup_group,
    lookup_rntis,
    lookup_rnti_count,
    fetch_req_valid,
    fetch_req_ready,
    fetch_req_addr,
    fetch_req_bytes,
    fetch_rsp_valid,
    fetch_rsp_ready,
    fetch_withdrawn,
    stop,
    withdrawn,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_bytes,
    rd_rsp_valid,
    rd_rsp_ready,
    rd_rsp_data,
    rd_rsp_last,
    rd_rsp_err
);

  `include "tmg_defs.vh"

  parameter integer FETCH_READS = ROB_HP_DEPTH;
  parameter integer CREDITS = 4;
  parameter integer OCC_ENTRIES = OCC_MAX;

  localparam integer WORDS_W = 12 * 32;
  localparam integer SCAN_W = 8 * 32;
  localparam integer VISIBLE_W = 6;
  localparam integer CREDIT_W = 3;
  localparam integer TAGS = FETCH_READS + CREDITS;
  localparam integer KEY_W = ADDR_W + D_CCE_W + D_AGG_W + LOG2N_W + K_W + E_W + LIST_LOG2_W + 1 +
      BP_ITER_W + BP_SCALE_W + D_TERM_W + BP_LIST_W + 1;
  localparam integer UNION_W = RNTI_MAX * RNTI_W;
  localparam integer COUNT_W = 3;
  localparam integer GROUP_INDEX_W = (OCC_ENTRIES > 1) ? $clog2(OCC_ENTRIES) : 1;
  localparam [VISIBLE_W-1:0] VISIBLE_ANY = {VISIBLE_W{1'b1}};
  localparam [BYTES_W-1:0] SCAN_BYTES = 14'd32;

  // Roles
  localparam [1:0] ROLE_NONE = 2'd0;
  localparam [1:0] ROLE_LEADER = 2'd1;
  localparam [1:0] ROLE_FOLLOWER = 2'd2;

  // Scan states
  localparam [1:0] SCAN_IDLE = 2'd0;
  localparam [1:0] SCAN_RUN = 2'd1;
  localparam [1:0] SCAN_FLUSH = 2'd2;

  // Matcher states
  localparam [2:0] MATCH_IDLE = 3'd0;
  localparam [2:0] MATCH_COMPARE = 3'd1;
  localparam [2:0] MATCH_SELECT = 3'd2;
  localparam [2:0] MATCH_MERGE = 3'd3;
  localparam [2:0] MATCH_WRITE = 3'd4;

  // Request owners
  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_FETCH = 2'd1;
  localparam [1:0] OWNER_SCAN = 2'd2;

  input wire clk;
  input wire rst_n;

  // Ring
  input wire [ADDR_W-1:0] base;
  input wire [RING_SIZE_W-1:0] size;
  input wire cancel;

  // Scan control
  input wire start_valid;
  input wire [RING_IDX_W-1:0] start_index;
  input wire [OCC_W-1:0] start_count;
  output wire done_pulse;
  output wire busy;

  // Role of a candidate and its group
  input wire [OCC_W-1:0] lookup_position;
  output wire [1:0] lookup_role;
  output wire [OCC_W-1:0] lookup_leader;
  input wire [OCC_W-1:0] lookup_group;
  output wire [UNION_W-1:0] lookup_rntis;
  output wire [COUNT_W-1:0] lookup_rnti_count;

  // Descriptor fetch of the ring
  input wire fetch_req_valid;
  output wire fetch_req_ready;
  input wire [ADDR_W-1:0] fetch_req_addr;
  input wire [BYTES_W-1:0] fetch_req_bytes;
  output wire fetch_rsp_valid;
  input wire fetch_rsp_ready;
  output wire [1:0] fetch_withdrawn;

  // Withdrawal of reads not yet offered on AR, counted by the client a
  // cycle after the stop
  input wire stop;
  input wire [1:0] withdrawn;

  // DMA read client
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [ADDR_W-1:0] rd_req_addr;
  output wire [BYTES_W-1:0] rd_req_bytes;
  input wire rd_rsp_valid;
  output wire rd_rsp_ready;
  input wire [AXI_DATA_W-1:0] rd_rsp_data;
  input wire rd_rsp_last;
  input wire [1:0] rd_rsp_err;

  // ===========================================================================
  // Read client sharing
  // ===========================================================================
  // Fetch and scan reads share the client. The owner of each read is kept in
  // order, so responses, which return in issue order, go back to their
  // reader, and the reads that the client withdraws, always the newest, are
  // taken off the tail and given back to their owners. A request once
  // offered is held until it is taken or withdrawn.
  localparam integer OWNER_COUNT_W = $clog2(TAGS + 1);

  reg  [              1:0] owner_reg;
  reg                      scan_req_valid_reg;
  reg  [       ADDR_W-1:0] scan_req_addr_reg;
  reg  [         TAGS-1:0] owners_reg;
  reg  [OWNER_COUNT_W-1:0] owner_count_reg;
  reg  [         TAGS-1:0] owners_next;
  wire                     tag_ready;
  wire                     tag_valid;
  wire                     tag_scan;
  wire                     pick_fetch;
  wire                     pick_scan;
  wire                     req_take;
  wire                     rsp_last_take;
  wire                     scan_req_ready;
  wire                     scan_rsp_valid;
  wire                     scan_rsp_ready;
  wire [OWNER_COUNT_W-1:0] owner_last;
  wire [OWNER_COUNT_W-1:0] owner_before_last;
  wire                     last_fetch;
  wire                     before_last_fetch;
  wire [OWNER_COUNT_W-1:0] owner_step;
  wire [OWNER_COUNT_W-1:0] owner_push_slot;
  wire [              1:0] scan_withdrawn;

  assign pick_fetch = (owner_reg == OWNER_FETCH) || (owner_reg == OWNER_NONE && fetch_req_valid);
  assign pick_scan = (owner_reg == OWNER_SCAN) ||
      (owner_reg == OWNER_NONE && !fetch_req_valid && scan_req_valid_reg);
  assign rd_req_valid = tag_ready && !stop && ((pick_fetch && fetch_req_valid) ||
      (pick_scan && scan_req_valid_reg));
  assign rd_req_addr = pick_scan ? scan_req_addr_reg : fetch_req_addr;
  assign rd_req_bytes = pick_scan ? SCAN_BYTES : fetch_req_bytes;
  assign req_take = rd_req_valid && rd_req_ready;
  assign fetch_req_ready = tag_ready && !stop && rd_req_ready && pick_fetch;
  assign scan_req_ready = tag_ready && !stop && rd_req_ready && pick_scan;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= OWNER_NONE;
    end else if (rd_req_valid && !rd_req_ready) begin
      owner_reg <= pick_scan ? OWNER_SCAN : OWNER_FETCH;
    end else begin
      owner_reg <= OWNER_NONE;
    end
  end

  // Owners of the withdrawn reads, read before this cycle's pop
  assign owner_last = owner_count_reg - 1'b1;
  assign owner_before_last = owner_count_reg - {{(OWNER_COUNT_W - 2) {1'b0}}, 2'd2};
  assign last_fetch = !owners_reg[owner_last];
  assign before_last_fetch = !owners_reg[owner_before_last];
  assign fetch_withdrawn = {1'b0, (withdrawn != 2'd0) && last_fetch} +
      {1'b0, (withdrawn == 2'd2) && before_last_fetch};
  assign scan_withdrawn = withdrawn - fetch_withdrawn;

  assign owner_step = {{(OWNER_COUNT_W - 1) {1'b0}}, req_take} -
      {{(OWNER_COUNT_W - 1) {1'b0}}, rsp_last_take} - {{(OWNER_COUNT_W - 2) {1'b0}}, withdrawn};
  assign owner_push_slot = owner_count_reg - {{(OWNER_COUNT_W - 1) {1'b0}}, rsp_last_take} -
      {{(OWNER_COUNT_W - 2) {1'b0}}, withdrawn};

  always @(*) begin
    owners_next = rsp_last_take ? (owners_reg >> 1) : owners_reg;
    if (req_take) begin
      owners_next[owner_push_slot] = pick_scan;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owners_reg      <= {TAGS{1'b0}};
      owner_count_reg <= {OWNER_COUNT_W{1'b0}};
    end else begin
      owners_reg      <= owners_next;
      owner_count_reg <= owner_count_reg + owner_step;
    end
  end

  assign tag_ready = (owner_count_reg != TAGS[OWNER_COUNT_W-1:0]);
  assign tag_valid = (owner_count_reg != {OWNER_COUNT_W{1'b0}});
  assign tag_scan  = owners_reg[0];

  assign fetch_rsp_valid = rd_rsp_valid && tag_valid && !tag_scan;
  assign scan_rsp_valid = rd_rsp_valid && tag_valid && tag_scan;
  assign rd_rsp_ready = tag_valid && (tag_scan ? scan_rsp_ready : fetch_rsp_ready);
  assign rsp_last_take = rd_rsp_valid && rd_rsp_ready && rd_rsp_last;

  // ===========================================================================
  // Scan reads
  // ===========================================================================
  // A scan read is issued only while fewer than CREDITS scan descriptors are
  // on their way to the matcher, so every beat has a place to go.
  reg  [           1:0] scan_state_reg;
  reg  [RING_IDX_W-1:0] issue_index_reg;
  reg  [     OCC_W-1:0] issue_left_reg;
  reg  [     OCC_W-1:0] match_left_reg;
  reg  [     OCC_W-1:0] match_position_reg;
  reg  [  CREDIT_W-1:0] in_flight_reg;
  reg                   done_reg;
  wire                  issue;
  wire                  consume;
  wire                  match_write;
  wire                  match_busy;
  wire [RING_IDX_W-1:0] issue_index_next;
  wire                  start;
  wire [           1:0] scan_cancel;
  wire [ RING_IDX_W-1:0] rewind_sum;
  wire [RING_IDX_W-1:0] rewind_index;

  assign start = start_valid && (scan_state_reg == SCAN_IDLE) && !cancel;
  assign issue = (scan_state_reg == SCAN_RUN) && !cancel && !stop && (withdrawn == 2'd0) &&
      (issue_left_reg != {OCC_W{1'b0}}) && (in_flight_reg != CREDITS[CREDIT_W-1:0]) &&
      (!scan_req_valid_reg || scan_req_ready);

  // Withdrawn scan reads are issued again once the ring runs, unless the
  // scan has been cancelled meanwhile
  assign scan_cancel = {1'b0, stop && scan_req_valid_reg} + scan_withdrawn;
  assign rewind_sum = issue_index_reg + size[RING_IDX_W-1:0] -
      {{(RING_IDX_W - 2) {1'b0}}, scan_cancel};
  assign rewind_index = ({1'b0, issue_index_reg} >= {{(RING_SIZE_W - 2) {1'b0}}, scan_cancel}) ?
      issue_index_reg - {{(RING_IDX_W - 2) {1'b0}}, scan_cancel} : rewind_sum;
  assign issue_index_next = ({1'b0, issue_index_reg} + 1'b1 == size) ? {RING_IDX_W{1'b0}} :
      issue_index_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_state_reg     <= SCAN_IDLE;
      scan_req_valid_reg <= 1'b0;
      issue_left_reg     <= {OCC_W{1'b0}};
      match_left_reg     <= {OCC_W{1'b0}};
      match_position_reg <= {OCC_W{1'b0}};
      in_flight_reg      <= {CREDIT_W{1'b0}};
      done_reg           <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      in_flight_reg <= in_flight_reg + {{(CREDIT_W - 1) {1'b0}}, issue} -
          {{(CREDIT_W - 1) {1'b0}}, consume} - {{(CREDIT_W - 2) {1'b0}}, scan_cancel};
      if (issue) begin
        scan_req_valid_reg <= 1'b1;
      end else if (scan_req_ready || stop) begin
        scan_req_valid_reg <= 1'b0;
      end
      case (scan_state_reg)
        SCAN_IDLE: begin
          if (start) begin
            scan_state_reg     <= SCAN_RUN;
            issue_left_reg     <= start_count;
            match_left_reg     <= start_count;
            match_position_reg <= {OCC_W{1'b0}};
          end
        end
        SCAN_RUN: begin
          if (cancel) begin
            scan_state_reg <= SCAN_FLUSH;
          end else begin
            if (issue) begin
              issue_left_reg <= issue_left_reg - 1'b1;
            end else begin
              issue_left_reg <= issue_left_reg + {{(OCC_W - 2) {1'b0}}, scan_cancel};
            end
            if (match_write) begin
              match_left_reg <= match_left_reg - 1'b1;
            end
            if (match_write && match_left_reg == {{(OCC_W - 1) {1'b0}}, 1'b1}) begin
              scan_state_reg <= SCAN_IDLE;
              done_reg       <= 1'b1;
            end
            if (match_write) begin
              match_position_reg <= match_position_reg + 1'b1;
            end
          end
        end
        default: begin
          // Reads of a cancelled scan are taken and dropped
          if (in_flight_reg == {CREDIT_W{1'b0}} && !scan_req_valid_reg && !match_busy) begin
            scan_state_reg <= SCAN_IDLE;
          end
        end
      endcase
    end
  end

  // The ring base is taken at the start, so the address add starts from a
  // register. A set-up that changes the base also cancels the scan.
  reg [ADDR_W-7:0] base_reg;

  always @(posedge clk) begin
    if (start) begin
      issue_index_reg <= start_index;
      base_reg        <= base[ADDR_W-1:6];
    end else if (issue) begin
      issue_index_reg <= issue_index_next;
    end else if (scan_cancel != 2'd0) begin
      issue_index_reg <= rewind_index;
    end
    if (issue) begin
      scan_req_addr_reg <= {base_reg + {{(ADDR_W - 6 - RING_IDX_W) {1'b0}}, issue_index_reg}, 6'd0};
    end
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  reg               hold_valid_reg;
  reg               beat_reg;
  reg  [SCAN_W-1:0] words_reg;
  reg  [       1:0] first_err_reg;
  reg  [       1:0] err_reg;
  wire              beat_take;
  wire              hold_ready;

  assign scan_rsp_ready = !hold_valid_reg;
  assign beat_take = scan_rsp_valid && !hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      beat_reg       <= 1'b0;
    end else begin
      if (beat_take && rd_rsp_last) begin
        hold_valid_reg <= 1'b1;
      end else if (hold_ready) begin
        hold_valid_reg <= 1'b0;
      end
      if (beat_take) begin
        beat_reg <= !rd_rsp_last;
      end
    end
  end

  // An error on any beat marks the descriptor
  always @(posedge clk) begin
    if (beat_take) begin
      if (beat_reg) begin
        words_reg[SCAN_W-1:AXI_DATA_W] <= rd_rsp_data;
      end else begin
        words_reg[AXI_DATA_W-1:0] <= rd_rsp_data;
        first_err_reg <= rd_rsp_err;
      end
      if (rd_rsp_last) begin
        err_reg <= rd_rsp_err[1] ? rd_rsp_err : (beat_reg ? first_err_reg : rd_rsp_err);
      end
    end
  end

  // ===========================================================================
  // Field checks
  // ===========================================================================
  // The same checks as at fetch. Words 8 to 11 are not read, and only the
  // output address of a UCI job depends on them. The visible count is not
  // known here, so that check is left to the fetch.
  wire                  checked_valid;
  wire                  checked_ready;
  wire                  checked_job;
  wire [     JOB_W-1:0] checked_job_data;
  wire                  unused_np_ready;
  wire                  unused_ring;
  wire [     ROB_W-1:0] unused_entry;
  wire [     TAG_W-1:0] unused_tag;
  wire [R_STATUS_W-1:0] unused_status;

  tmg_cmd_check #(
      .HAS_UCI    (0),
      .OCC_ENTRIES(OCC_ENTRIES)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .hp_valid    (hold_valid_reg),
      .hp_ready    (hold_ready),
      .hp_words    ({{(WORDS_W - SCAN_W) {1'b0}}, words_reg}),
      .hp_err      (err_reg),
      .hp_entry    ({ROB_W{1'b0}}),
      .hp_index    ({RING_IDX_W{1'b0}}),
      .hp_visible  (VISIBLE_ANY),
      .np_valid    (1'b0),
      .np_ready    (unused_np_ready),
      .np_words    ({WORDS_W{1'b0}}),
      .np_err      (2'b00),
      .np_entry    ({ROB_W{1'b0}}),
      .np_index    ({RING_IDX_W{1'b0}}),
      .np_visible  ({VISIBLE_W{1'b0}}),
      .np_full     (1'b0),
      .out_valid   (checked_valid),
      .out_ready   (checked_ready),
      .out_ring    (unused_ring),
      .out_entry   (unused_entry),
      .out_tag     (unused_tag),
      .out_status  (unused_status),
      .out_job     (checked_job),
      .out_job_data(checked_job_data)
  );

  // ===========================================================================
  // Group table
  // ===========================================================================
  // A group is kept at the position of its leader. Only the newest group of
  // a key is open for new members.
  reg  [        OCC_ENTRIES-1:0] open_reg;
  wire [        OCC_ENTRIES-1:0] key_equal;
  wire [OCC_ENTRIES*UNION_W-1:0] unions;
  wire [OCC_ENTRIES*COUNT_W-1:0] union_counts;
  reg  [                    1:0] role_reg         [0:OCC_ENTRIES-1];
  reg  [              OCC_W-1:0] leader_reg       [0:OCC_ENTRIES-1];

  // ===========================================================================
  // Matcher
  // ===========================================================================
  // One candidate at a time: compare with every group, select the hit, merge
  // the RNTIs, write. A hit can only be an open group, and at most one group
  // of a key is open.
  reg  [                    2:0] match_state_reg;
  reg                            eligible_reg;
  reg  [              KEY_W-1:0] cand_key_reg;
  reg  [            UNION_W-1:0] cand_rntis_reg;
  reg  [            COUNT_W-1:0] cand_count_reg;
  reg  [        OCC_ENTRIES-1:0] hit_reg;
  reg                            any_reg;
  reg  [              OCC_W-1:0] hit_group_reg;
  reg  [            UNION_W-1:0] hit_union_reg;
  reg  [            COUNT_W-1:0] hit_count_reg;
  reg                            fits_reg;
  reg  [            UNION_W-1:0] merged_reg;
  reg  [            COUNT_W-1:0] merged_count_reg;
  reg  [            UNION_W-1:0] own_reg;
  reg  [            COUNT_W-1:0] own_count_reg;
  wire [              KEY_W-1:0] checked_key;
  wire [            COUNT_W-1:0] checked_count;
  wire                           checked_eligible;
  wire                           unused_job;

  assign checked_key = {
    checked_job_data[J_IN_ADDR_LSB+:ADDR_W],
    checked_job_data[J_CCE_LSB+:D_CCE_W],
    checked_job_data[J_AGG_LSB+:D_AGG_W],
    checked_job_data[J_LOG2N_LSB+:LOG2N_W],
    checked_job_data[J_K_LSB+:K_W],
    checked_job_data[J_E_LSB+:E_W],
    checked_job_data[J_LIST_LSB+:LIST_LOG2_W],
    checked_job_data[J_BP_EN_LSB],
    checked_job_data[J_BP_ITER_LSB+:BP_ITER_W],
    checked_job_data[J_BP_SCALE_LSB+:BP_SCALE_W],
    checked_job_data[J_TERM_LSB+:D_TERM_W],
    checked_job_data[J_BP_LIST_LSB+:BP_LIST_W],
    checked_job_data[J_QUANT_LSB]
  };
  assign checked_count = checked_job_data[J_RNTI_CNT_LSB+:COUNT_W];
  assign checked_eligible = checked_job && !checked_job_data[J_LINK_LSB] &&
      (scan_state_reg == SCAN_RUN) && !cancel;

  assign checked_ready = (match_state_reg == MATCH_IDLE);
  assign consume = checked_valid && checked_ready;
  assign match_write = (match_state_reg == MATCH_WRITE) && (scan_state_reg == SCAN_RUN) && !cancel;
  assign match_busy = (match_state_reg != MATCH_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      match_state_reg <= MATCH_IDLE;
    end else begin
      case (match_state_reg)
        MATCH_IDLE: begin
          if (consume) begin
            match_state_reg <= checked_eligible ? MATCH_COMPARE : MATCH_WRITE;
          end
        end
        MATCH_COMPARE: match_state_reg <= MATCH_SELECT;
        MATCH_SELECT:  match_state_reg <= MATCH_MERGE;
        MATCH_MERGE:   match_state_reg <= MATCH_WRITE;
        default:       match_state_reg <= MATCH_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      eligible_reg   <= checked_eligible;
      cand_key_reg   <= checked_key;
      cand_rntis_reg <= checked_job_data[J_RNTI_LSB+:UNION_W];
      cand_count_reg <= checked_count;
    end
  end

  // Compare with every group
  integer group;
  integer lane;

  always @(posedge clk) begin
    if (match_state_reg == MATCH_COMPARE) begin
      for (group = 0; group < OCC_ENTRIES; group = group + 1) begin
        hit_reg[group] <= open_reg[group] && key_equal[group];
      end
    end
  end

  // Select the hit group
  reg [  OCC_W-1:0] hit_group;
  reg [UNION_W-1:0] hit_union;
  reg [COUNT_W-1:0] hit_count;

  always @(*) begin
    hit_group = {OCC_W{1'b0}};
    hit_union = {UNION_W{1'b0}};
    hit_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < OCC_ENTRIES; lane = lane + 1) begin
      hit_group = hit_group | ({OCC_W{hit_reg[lane]}} & lane[OCC_W-1:0]);
      hit_union = hit_union | ({UNION_W{hit_reg[lane]}} & unions[lane*UNION_W+:UNION_W]);
      hit_count = hit_count | ({COUNT_W{hit_reg[lane]}} & union_counts[lane*COUNT_W+:COUNT_W]);
    end
  end

  always @(posedge clk) begin
    if (match_state_reg == MATCH_SELECT) begin
      any_reg       <= |hit_reg;
      hit_group_reg <= hit_group;
      hit_union_reg <= hit_union;
      hit_count_reg <= hit_count;
    end
  end

  // Merge the RNTIs, once into the hit group and once into an empty one
  reg [UNION_W-1:0] merged;
  reg [COUNT_W-1:0] merged_count;
  reg               merged_fits;
  reg [UNION_W-1:0] own;
  reg [COUNT_W-1:0] own_count;
  reg               own_fits;

  always @(*) begin
    merge_rntis(hit_union_reg, hit_count_reg, cand_rntis_reg, cand_count_reg, merged, merged_count,
                merged_fits);
    merge_rntis({UNION_W{1'b0}}, {COUNT_W{1'b0}}, cand_rntis_reg, cand_count_reg, own, own_count,
                own_fits);
  end

  assign unused_job = ^{checked_job_data[J_OUT_ADDR_LSB+:ADDR_W], checked_job_data[4:0], own_fits,
                        base[5:0]};

  always @(posedge clk) begin
    if (match_state_reg == MATCH_MERGE) begin
      fits_reg         <= merged_fits;
      merged_reg       <= merged;
      merged_count_reg <= merged_count;
      own_reg          <= own;
      own_count_reg    <= own_count;
    end
  end

  // A candidate's RNTIs that are not in the union yet, in list order, join
  // it after the values already there. A value repeated in the candidate's
  // own list joins once.
  task automatic merge_rntis;
    input [UNION_W-1:0] union_in;
    input [COUNT_W-1:0] count_in;
    input [UNION_W-1:0] rntis;
    input [COUNT_W-1:0] count;
    output [UNION_W-1:0] union_out;
    output [COUNT_W-1:0] count_out;
    output fits;
    integer item;
    integer slot;
    reg [COUNT_W:0] total;
    reg known;
    begin
      union_out = union_in;
      total = {1'b0, count_in};
      for (item = 0; item < RNTI_MAX; item = item + 1) begin
        known = 1'b0;
        for (slot = 0; slot < RNTI_MAX; slot = slot + 1) begin
          if (slot < count_in && union_in[slot*RNTI_W+:RNTI_W] == rntis[item*RNTI_W+:RNTI_W]) begin
            known = 1'b1;
          end
          if (slot < item && rntis[slot*RNTI_W+:RNTI_W] == rntis[item*RNTI_W+:RNTI_W]) begin
            known = 1'b1;
          end
        end
        if (item < count && !known) begin
          for (slot = 0; slot < RNTI_MAX; slot = slot + 1) begin
            if (slot[COUNT_W:0] == total) begin
              union_out[slot*RNTI_W+:RNTI_W] = rntis[item*RNTI_W+:RNTI_W];
            end
          end
          total = total + 1'b1;
        end
      end
      fits      = (total <= RNTI_MAX[COUNT_W:0]);
      count_out = fits ? total[COUNT_W-1:0] : count_in;
    end
  endtask

  // Write the role and the group
  wire                     joins_group;
  wire [GROUP_INDEX_W-1:0] write_slot;
  wire [GROUP_INDEX_W-1:0] hit_slot;

  assign joins_group = eligible_reg && any_reg && fits_reg;
  assign write_slot  = match_position_reg[GROUP_INDEX_W-1:0];
  assign hit_slot    = hit_group_reg[GROUP_INDEX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {OCC_ENTRIES{1'b0}};
    end else if (start) begin
      open_reg <= {OCC_ENTRIES{1'b0}};
    end else if (match_write && eligible_reg) begin
      if (!joins_group) begin
        open_reg[write_slot] <= 1'b1;
        if (any_reg) begin
          open_reg[hit_slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (match_write) begin
      if (!eligible_reg) begin
        role_reg[write_slot]   <= ROLE_NONE;
        leader_reg[write_slot] <= match_position_reg;
      end else if (joins_group) begin
        role_reg[write_slot]   <= ROLE_FOLLOWER;
        leader_reg[write_slot] <= hit_group_reg;
      end else begin
        role_reg[write_slot]   <= ROLE_LEADER;
        leader_reg[write_slot] <= match_position_reg;
      end
    end
  end

  // ===========================================================================
  // Group registers
  // ===========================================================================
  // One set per leader position, so every key is compared in the same cycle
  genvar group_slot;

  generate
    for (group_slot = 0; group_slot < OCC_ENTRIES; group_slot = group_slot + 1) begin : g_group
      reg [  KEY_W-1:0] key_reg;
      reg [UNION_W-1:0] union_reg;
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (match_write && eligible_reg && !joins_group && match_position_reg == group_slot) begin
          key_reg   <= cand_key_reg;
          union_reg <= own_reg;
          count_reg <= own_count_reg;
        end else if (match_write && joins_group && hit_group_reg == group_slot) begin
          union_reg <= merged_reg;
          count_reg <= merged_count_reg;
        end
      end

      assign key_equal[group_slot]                     = (key_reg == cand_key_reg);
      assign unions[group_slot*UNION_W+:UNION_W]       = union_reg;
      assign union_counts[group_slot*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign done_pulse = done_reg;
  assign busy = (scan_state_reg != SCAN_IDLE) || scan_req_valid_reg ||
      (in_flight_reg != {CREDIT_W{1'b0}});

  // Read muxes over the entries that exist, so a position past the end reads
  // entry 0 in simulation and in the netlist alike
  reg     [        1:0] role_read;
  reg     [  OCC_W-1:0] leader_read;
  reg     [UNION_W-1:0] union_read;
  reg     [COUNT_W-1:0] union_count_read;
  integer               row;

  always @(*) begin
    role_read        = role_reg[0];
    leader_read      = leader_reg[0];
    union_read       = unions[0+:UNION_W];
    union_count_read = union_counts[0+:COUNT_W];
    for (row = 1; row < OCC_ENTRIES; row = row + 1) begin
      if (lookup_position == row[OCC_W-1:0]) begin
        role_read   = role_reg[row];
        leader_read = leader_reg[row];
      end
      if (lookup_group == row[OCC_W-1:0]) begin
        union_read       = unions[row*UNION_W+:UNION_W];
        union_count_read = union_counts[row*COUNT_W+:COUNT_W];
      end
    end
  end

  assign lookup_role       = role_read;
  assign lookup_leader     = leader_read;
  assign lookup_rntis      = union_read;
  assign lookup_rnti_count = union_count_read;

endmodule

`default_nettype wire
