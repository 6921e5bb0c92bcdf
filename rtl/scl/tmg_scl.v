// ---------------------------------------------------------------------------
// tmg_scl.v : CRC-aided SCL list decoder engine
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl (
    clk,
    rst_n,
    tbl_valid,
    tbl_sel,
    tbl_addr,
    tbl_data,
    next_free,
    next_discard_pulse,
    job_valid,
    job_ready,
    job_slot,
    job_list_log2,
    job_log2n,
    job_k,
    job_type,
    job_rnti_cnt,
    job_rnti,
    ld_req_valid,
    ld_req_ready,
    ld_req_slot,
    ld_req_row,
    ld_rsp_valid,
    ld_rsp_data,
    ld_rsp_corrected,
    ld_rsp_uncorrectable,
    res_valid,
    res_ready,
    res_status,
    res_found,
    res_rnti_idx,
    res_metric,
    res_payload,
    abort_pulse,
    internal_err_pulse,
    busy
);

  `include "tmg_defs.vh"

  localparam integer PATHS = LIST_MAX;
  localparam integer PATH_W = (PATHS > 1) ? $clog2(PATHS) : 1;
  localparam integer PES = 64;
  localparam integer FAST = 32;
  localparam integer LEVEL_W = 4;
  localparam integer ENTRY_W = 34;
  localparam integer WINDOW_W = PES * SCL_LLR_W;
  localparam integer CH_ROW_W = $clog2(NMAX_DEC / 16);
  localparam integer STAGES = LOG2N_MAX_DEC - 1;

  input wire clk;
  input wire rst_n;

  // Code tables
  input wire tbl_valid;
  input wire [TBL_SEL_W-1:0] tbl_sel;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  output wire next_free;
  input wire next_discard_pulse;

  // Job
  input wire job_valid;
  output wire job_ready;
  input wire [SLOT_W-1:0] job_slot;
  input wire [LIST_LOG2_W-1:0] job_list_log2;
  input wire [LOG2N_W-1:0] job_log2n;
  input wire [K_W-1:0] job_k;
  input wire [3:0] job_type;
  input wire [2:0] job_rnti_cnt;
  input wire [4*RNTI_W-1:0] job_rnti;

  // Store loader
  output wire ld_req_valid;
  input wire ld_req_ready;
  output wire [SLOT_W-1:0] ld_req_slot;
  output wire [ROW_W-1:0] ld_req_row;
  input wire ld_rsp_valid;
  input wire [ROW_DATA_W-1:0] ld_rsp_data;
  input wire ld_rsp_corrected;
  input wire ld_rsp_uncorrectable;

  // Result
  output wire res_valid;
  input wire res_ready;
  output wire [7:0] res_status;
  output wire res_found;
  output wire [1:0] res_rnti_idx;
  output wire [PM_W-1:0] res_metric;
  output wire [PAYLOAD_W-1:0] res_payload;

  input wire abort_pulse;
  output wire internal_err_pulse;
  output wire busy;

  // ===========================================================================
  // Build sizes
  // ===========================================================================
  // A size that the engine cannot build instantiates a module that does not
  // exist, so every tool stops at elaboration with the fault in its name.
  // The sorter's list-size input names lists up to 2^(2^w - 1), which fills
  // its outputs only at 2 and 8 paths. The table rows and the channel array
  // need N of at least 2 * PES, and a store slot holds N up to 512.
  localparam LIST_SUPPORTED = ((LIST_MAX == 2) || (LIST_MAX == 8)) &&
      (2 * LIST_MAX <= SORT_IN) && (LIST_MAX <= SORT_OUT);
  localparam LOG2N_SUPPORTED = (NMAX_DEC >= 2 * PES) && (NMAX_DEC <= ROWS_PER_SLOT * ROW_LLRS);

  generate
    if (!LIST_SUPPORTED) begin : g_unsupported_list_max
      tmg_unsupported_scl_list_max u_unsupported ();
    end
    if (!LOG2N_SUPPORTED) begin : g_unsupported_log2n_max
      tmg_unsupported_scl_log2n_max_dec u_unsupported ();
    end
  endgenerate

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD = 3'd1;
  localparam [2:0] STATE_DECODE = 3'd2;
  localparam [2:0] STATE_FINAL = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_RESULT = 3'd5;

  // ===========================================================================
  // Job control
  // ===========================================================================
  reg  [            2:0] state_reg;
  reg                    start_reg;
  reg  [     SLOT_W-1:0] slot_reg;
  reg  [LIST_LOG2_W-1:0] list_log2_reg;
  reg  [    LOG2N_W-1:0] log2n_reg;
  reg  [        K_W-1:0] k_reg;
  reg                    scrambled_reg;
  reg  [            2:0] rnti_count_reg;
  reg  [   4*RNTI_W-1:0] rnti_reg;
  reg  [            7:0] drain_status_reg;
  reg                    final_go_reg;
  wire                   accept;
  wire                   aborting;
  wire                   load_done;
  wire                   load_quiet;
  wire                   load_error;
  wire                   decode_end;
  wire                   final_done;
  wire                   final_idle;

  assign job_ready = rst_n && (state_reg == STATE_IDLE);
  assign accept = job_valid && job_ready;
  assign aborting  = abort_pulse &&
      ((state_reg == STATE_LOAD) || (state_reg == STATE_DECODE) || (state_reg == STATE_FINAL));

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      start_reg        <= 1'b0;
      drain_status_reg <= ST_ABORTED;
      final_go_reg     <= 1'b0;
    end else begin
      start_reg    <= accept;
      final_go_reg <= (state_reg == STATE_DECODE) && decode_end && !aborting;
      if (aborting) begin
        state_reg        <= STATE_DRAIN;
        drain_status_reg <= ST_ABORTED;
      end else begin
        case (state_reg)
          STATE_IDLE: begin
            if (accept) begin
              state_reg <= STATE_LOAD;
            end
          end
          STATE_LOAD: begin
            if (load_error && load_quiet) begin
              state_reg        <= STATE_DRAIN;
              drain_status_reg <= ST_ERR_ECC;
            end else if (load_done) begin
              state_reg <= STATE_DECODE;
            end
          end
          STATE_DECODE: begin
            if (decode_end) begin
              state_reg <= STATE_FINAL;
            end
          end
          STATE_FINAL: begin
            if (final_done) begin
              state_reg <= STATE_RESULT;
            end
          end
          STATE_DRAIN: begin
            if (load_quiet && final_idle) begin
              state_reg <= STATE_RESULT;
            end
          end
          STATE_RESULT: begin
            if (res_ready) begin
              state_reg <= STATE_IDLE;
            end
          end
          default: state_reg <= STATE_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_reg       <= job_slot;
      list_log2_reg  <= job_list_log2;
      log2n_reg      <= job_log2n;
      k_reg          <= job_k;
      scrambled_reg  <= (job_type == JOB_DCI);
      rnti_count_reg <= job_rnti_cnt;
      rnti_reg       <= job_rnti;
    end
  end

  assign busy = (state_reg != STATE_IDLE);

  // ===========================================================================
  // Channel load
  // ===========================================================================
  reg  [ROW_W:0] request_count_reg;
  reg  [ROW_W:0] response_count_reg;
  reg            uncorrectable_reg;
  reg            request_held_reg;
  reg  [ROW_W:0] rows_reg;
  reg            request_valid_reg;
  wire [ROW_W:0] rows;
  wire           request_taken;
  wire           more_rows;
  wire           loading_next;
  wire           uncorrectable_next;

  // A request stays up until the store takes it, also after an abort or an
  // uncorrectable row, so the store never sees a request withdrawn.
  always @(posedge clk) begin
    if (accept) begin
      rows_reg <= {{ROW_W{1'b0}}, 1'b1} << (job_log2n - 4'd4);
    end
  end

  assign rows = rows_reg;

  // The request valid is a register of its own, loaded with the value that
  // the request rule gives in the next cycle: held, or in the load state
  // after its first cycle with rows left and no uncorrectable row. The store
  // decodes the valid of every loader deep in its cycle, so the port must be
  // driven by a register with no logic and no wide fan-out behind it.
  assign request_taken = request_valid_reg && ld_req_ready;
  assign more_rows = request_taken ? ({1'b0, request_count_reg} + 1'b1 < {1'b0, rows}) :
      (request_count_reg < rows);
  assign loading_next = (state_reg == STATE_LOAD) && !aborting && !(load_error && load_quiet) &&
      !load_done;
  assign uncorrectable_next = uncorrectable_reg ||
      (ld_rsp_valid && ld_rsp_uncorrectable && (state_reg == STATE_LOAD));

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      request_valid_reg <= 1'b0;
    end else begin
      request_valid_reg <= (request_valid_reg && !ld_req_ready) ||
          (loading_next && more_rows && !uncorrectable_next);
    end
  end

  assign ld_req_valid = request_valid_reg;
  assign ld_req_slot = slot_reg;
  assign ld_req_row = request_count_reg[ROW_W-1:0];
  assign load_quiet = (response_count_reg == request_count_reg) && !request_held_reg;
  assign load_done = (response_count_reg == rows) && !uncorrectable_reg;
  assign load_error = uncorrectable_reg;

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      request_count_reg  <= {(ROW_W + 1) {1'b0}};
      response_count_reg <= {(ROW_W + 1) {1'b0}};
      uncorrectable_reg  <= 1'b0;
      request_held_reg   <= 1'b0;
    end else begin
      request_held_reg <= ld_req_valid && !ld_req_ready;
      if (ld_req_valid && ld_req_ready) begin
        request_count_reg <= request_count_reg + 1'b1;
      end
      if (ld_rsp_valid) begin
        response_count_reg <= response_count_reg + 1'b1;
        if (ld_rsp_uncorrectable && (state_reg == STATE_LOAD)) begin
          uncorrectable_reg <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tables and plan
  // ===========================================================================
  wire [     NMAX_DEC-1:0] frozen;
  wire [      CRC24_W-1:0] constant;
  wire [          4*9-1:0] info_rd_address;
  wire [4*TBL_ENTRY_W-1:0] info_rd_data;
  wire [      A_MAX*8-1:0] inverse_payload;
  wire [    CRC24_W*8-1:0] inverse_parity;
  wire                     plan_valid;
  wire                     plan_ready;
  wire [              1:0] plan_kind;
  wire [      LEVEL_W-1:0] plan_level;
  wire [              8:0] plan_start;
  wire [              7:0] plan_base;
  wire [              5:0] plan_count;
  wire                     plan_last;
  wire                     head_valid;
  wire                     head_filled;
  wire [              1:0] head_kind;
  wire [      LEVEL_W-1:0] head_level;
  wire [              8:0] head_start;
  wire [      LEVEL_W-1:0] head_entry_stage;
  wire [              7:0] head_base;
  wire [              5:0] head_count;
  wire                     head_last;
  wire [ FAST*ENTRY_W-1:0] head_entries;
  wire                     head_release;
  wire                     head_release_rate0;

  tmg_scl_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tbl_valid      (tbl_valid),
      .tbl_sel        (tbl_sel),
      .tbl_addr       (tbl_addr),
      .tbl_data       (tbl_data),
      .next_free      (next_free),
      .swap           (accept),
      .discard        (next_discard_pulse),
      .frozen         (frozen),
      .constant       (constant),
      .info_rd_address(info_rd_address),
      .info_rd_data   (info_rd_data),
      .inverse_payload(inverse_payload),
      .inverse_parity (inverse_parity)
  );

  tmg_scl_planner #(
      .NMAX   (NMAX_DEC),
      .DEPTH  (4),
      .LEVEL_W(LEVEL_W)
  ) u_planner (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_reg),
      .log2n     (log2n_reg),
      .frozen    (frozen),
      .leaf_valid(plan_valid),
      .leaf_ready(plan_ready),
      .leaf_kind (plan_kind),
      .leaf_level(plan_level),
      .leaf_start(plan_start),
      .leaf_base (plan_base),
      .leaf_count(plan_count),
      .leaf_last (plan_last)
  );

  tmg_scl_prefetch #(
      .LEVEL_W(LEVEL_W),
      .FAST   (FAST),
      .SLOT_W (ENTRY_W),
      .READS  (4),
      .DATA_W (TBL_ENTRY_W),
      .RNTI_W (RNTI_W)
  ) u_prefetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_reg),
      .scrambled       (scrambled_reg),
      .rnti            (rnti_reg),
      .leaf_valid      (plan_valid),
      .leaf_ready      (plan_ready),
      .leaf_kind       (plan_kind),
      .leaf_level      (plan_level),
      .leaf_start      (plan_start),
      .leaf_base       (plan_base),
      .leaf_count      (plan_count),
      .leaf_last       (plan_last),
      .info_rd_address (info_rd_address),
      .info_rd_data    (info_rd_data),
      .head_valid      (head_valid),
      .head_filled     (head_filled),
      .head_kind       (head_kind),
      .head_level      (head_level),
      .head_start      (head_start),
      .head_entry_stage(head_entry_stage),
      .head_base       (head_base),
      .head_count      (head_count),
      .head_last       (head_last),
      .head_entries    (head_entries),
      .head_release    (head_release)
  );

  // ===========================================================================
  // Step sequence
  // ===========================================================================
  wire               seq_start;
  wire               seq_stop;
  wire               leaf_go;
  wire [        1:0] leaf_kind;
  wire [LEVEL_W-1:0] leaf_level;
  wire [LEVEL_W-1:0] next_level;
  wire [        8:0] next_start;
  wire               last_issued;
  wire               rd_valid;
  wire [LEVEL_W-1:0] rd_stage;
  wire [        1:0] rd_chunk;
  wire               rd_g;
  wire               wr_valid;
  wire [LEVEL_W-1:0] wr_stage;
  wire [        1:0] wr_chunk;
  wire               capture;
  wire               capture_channel;
  wire               capture_first;
  wire               capture_last;
  wire [        3:0] capture_extract;
  wire               capture_update;
  wire               rate0_finish;
  wire               fin_valid;
  wire               finishing;

  // A load can end in a reset cycle, and the sequencer's start outranks its
  // reset, so the start is held off in reset.
  assign seq_start = rst_n && (state_reg == STATE_LOAD) && load_done;
  assign seq_stop  = aborting || ((state_reg == STATE_DECODE) && decode_end);

  tmg_scl_seq #(
      .LEVEL_W(LEVEL_W),
      .LIST_W (LIST_LOG2_W)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (seq_start),
      .stop              (seq_stop),
      .log2n             (log2n_reg),
      .list_log2         (list_log2_reg),
      .head_valid        (head_valid),
      .head_kind         (head_kind),
      .head_level        (head_level),
      .head_start        (head_start),
      .head_entry_stage  (head_entry_stage),
      .head_last         (head_last),
      .head_release_rate0(head_release_rate0),
      .leaf_finished     (fin_valid),
      .leaf_go           (leaf_go),
      .leaf_kind         (leaf_kind),
      .leaf_level        (leaf_level),
      .next_level        (next_level),
      .next_start        (next_start),
      .last_issued       (last_issued),
      .rd_valid          (rd_valid),
      .rd_stage          (rd_stage),
      .rd_chunk          (rd_chunk),
      .rd_g              (rd_g),
      .wr_valid          (wr_valid),
      .wr_stage          (wr_stage),
      .wr_chunk          (wr_chunk),
      .capture           (capture),
      .capture_channel   (capture_channel),
      .capture_first     (capture_first),
      .capture_last      (capture_last),
      .capture_extract   (capture_extract),
      .capture_update    (capture_update),
      .rate0_finish      (rate0_finish)
  );

  assign head_release = fin_valid || head_release_rate0;

  // ===========================================================================
  // LLR memory, partial sums and processing elements
  // ===========================================================================
  wire [PATHS*WINDOW_W-1:0] lane_first;
  wire [PATHS*WINDOW_W-1:0] lane_second;
  wire [     PATHS*PES-1:0] lane_beta;
  wire [PATHS*WINDOW_W-1:0] lane_result;
  wire [  32*SCL_LLR_W-1:0] channel_head;
  wire [  PATHS*PATH_W-1:0] fin_origin;
  wire [    PATHS*FAST-1:0] fin_bits;
  wire [    PATHS*FAST-1:0] fin_info;
  genvar path;
  genvar lane;

  tmg_scl_llr #(
      .PATHS  (PATHS),
      .PATH_W (PATH_W),
      .PES    (PES),
      .LLR_W  (SCL_LLR_W),
      .CH_W   (CH_LLR_W),
      .NMAX   (NMAX_DEC),
      .STAGES (STAGES),
      .ROW_W  (CH_ROW_W),
      .STAGE_W(LEVEL_W)
  ) u_llr (
      .clk        (clk),
      .log2n      (log2n_reg),
      .ch_wr_valid(ld_rsp_valid && (state_reg == STATE_LOAD)),
      .ch_wr_row  (response_count_reg[CH_ROW_W-1:0]),
      .ch_wr_data (ld_rsp_data),
      .ch_head    (channel_head),
      .rd_stage   (rd_stage),
      .rd_chunk   (rd_chunk),
      .rd_first   (lane_first),
      .rd_second  (lane_second),
      .wr_valid   (wr_valid),
      .wr_stage   (wr_stage),
      .wr_chunk   (wr_chunk),
      .wr_data    (lane_result),
      .copy_valid (fin_valid),
      .copy_origin(fin_origin),
      .pointers   ()
  );

  tmg_scl_psum #(
      .PATHS  (PATHS),
      .PATH_W (PATH_W),
      .PES    (PES),
      .FAST   (FAST),
      .NMAX   (NMAX_DEC),
      .STAGE_W(LEVEL_W)
  ) u_psum (
      .clk       (clk),
      .rd_stage  (rd_stage),
      .rd_chunk  (rd_chunk),
      .rd_beta   (lane_beta),
      .fin_list  (finishing),
      .fin_valid (fin_valid || rate0_finish),
      .fin_origin(fin_origin),
      .fin_bits  (fin_bits),
      .next_level(next_level),
      .next_start(next_start)
  );

  // ===========================================================================
  // Leaf units
  // ===========================================================================
  wire [          PES-1:0] capture_mask;
  wire                     group_load;
  wire                     total_load;
  wire                     total_first;
  wire                     order_init;
  wire [         FAST-1:0] order_init_removed;
  wire                     order_reduce;
  wire                     order_pick;
  wire [              2:0] order_index;
  wire                     cost_valid;
  wire                     cost_update;
  wire [              3:0] order_count;
  wire [   PATHS*FAST-1:0] hard;
  wire [        PATHS-1:0] parity;
  wire [   PATHS*PM_W-1:0] cost_zero;
  wire [   PATHS*PM_W-1:0] cost_one;
  wire [PATHS*PATHS*5-1:0] order_position;
  wire [PATHS*PATHS*7-1:0] order_magnitude;
  wire [PATHS*PATHS*8-1:0] order_sum;
  wire [PATHS*PATHS*7-1:0] order_difference;

  tmg_scl_leaf_ctrl #(
      .PES    (PES),
      .FAST   (FAST),
      .LEVEL_W(LEVEL_W)
  ) u_leaf_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start_reg),
      .capture           (capture),
      .capture_level     (leaf_level),
      .capture_first     (capture_first),
      .capture_last      (capture_last),
      .capture_extract   (capture_extract),
      .capture_update    (capture_update),
      .capture_mask      (capture_mask),
      .group_load        (group_load),
      .total_load        (total_load),
      .total_first       (total_first),
      .order_init        (order_init),
      .order_init_removed(order_init_removed),
      .order_reduce      (order_reduce),
      .order_pick        (order_pick),
      .order_index       (order_index),
      .cost_valid        (cost_valid),
      .cost_update       (cost_update),
      .order_count       (order_count)
  );

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_lane
      wire [WINDOW_W-1:0] captured;

      tmg_scl_pe #(
          .PES  (PES),
          .LLR_W(SCL_LLR_W)
      ) u_pe (
          .clk        (clk),
          .load       (rd_valid),
          .load_g     (rd_g),
          .load_first (lane_first[path*WINDOW_W+:WINDOW_W]),
          .load_second(lane_second[path*WINDOW_W+:WINDOW_W]),
          .load_beta  (lane_beta[path*PES+:PES]),
          .result     (lane_result[path*WINDOW_W+:WINDOW_W])
      );

      assign captured = capture_channel ?
          {{(WINDOW_W - 32 * SCL_LLR_W) {1'b0}}, channel_head} :
          lane_result[path*WINDOW_W+:WINDOW_W];

      // The hard decisions of the fast lanes are captured here as well as in
      // the leaf, so the list reads them from a register of this module. A
      // leaf output is timed at the port of a module built apart, which
      // leaves it a tenth of the period.
      reg  [FAST-1:0] hard_reg;
      wire [FAST-1:0] captured_sign;

      for (lane = 0; lane < FAST; lane = lane + 1) begin : g_sign
        assign captured_sign[lane] = captured[lane*SCL_LLR_W+SCL_LLR_W-1];
      end

      always @(posedge clk) begin
        if (capture) begin
          hard_reg <= capture_mask[FAST-1:0] & captured_sign;
        end
      end

      assign hard[path*FAST+:FAST] = hard_reg;

      tmg_scl_leaf #(
          .PES  (PES),
          .LLR_W(SCL_LLR_W),
          .FAST (FAST),
          .PM_W (PM_W),
          .LIST (PATHS)
      ) u_leaf (
          .clk               (clk),
          .capture           (capture),
          .capture_data      (captured),
          .capture_mask      (capture_mask),
          .group_load        (group_load),
          .total_load        (total_load),
          .total_first       (total_first),
          .order_init        (order_init),
          .order_init_removed(order_init_removed),
          .order_reduce      (order_reduce),
          .order_pick        (order_pick),
          .order_index       (order_index),
          .parity            (parity[path]),
          .cost_zero         (cost_zero[path*PM_W+:PM_W]),
          .cost_one          (cost_one[path*PM_W+:PM_W]),
          .order_position    (order_position[path*PATHS*5+:PATHS*5]),
          .order_magnitude   (order_magnitude[path*PATHS*7+:PATHS*7]),
          .order_sum         (order_sum[path*PATHS*8+:PATHS*8]),
          .order_difference  (order_difference[path*PATHS*7+:PATHS*7])
      );
    end
  endgenerate

  // ===========================================================================
  // Path list, decided bits and CRC
  // ===========================================================================
  wire                      kill_valid;
  wire [         PATHS-1:0] kill_mask;
  wire                      leaf_done;
  wire                      list_emptied;
  wire                      list_idle;
  wire [         PATHS-1:0] slot_valid;
  wire [         PATHS-1:0] slot_dead;
  wire [         PATHS-1:0] slot_live;
  wire [    PATHS*PM_W-1:0] slot_metric;
  wire [          PM_W-1:0] metric_offset;
  wire [PATHS*RNTI_MAX-1:0] alive;
  wire [        PATH_W-1:0] best_path;
  wire [      INFO_MAX-1:0] best_bits;

  tmg_scl_list #(
      .PATHS (PATHS),
      .PATH_W(PATH_W),
      .FAST  (FAST),
      .PM_W  (PM_W),
      .LIST_W(LIST_LOG2_W)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_reg),
      .list_log2       (list_log2_reg),
      .leaf_go         (leaf_go),
      .leaf_kind       (leaf_kind),
      .leaf_level      (leaf_level[2:0]),
      .rate0_issue     (rate0_finish),
      .hard            (hard),
      .parity          (parity),
      .cost_valid      (cost_valid),
      .cost_update     (cost_update),
      .cost_zero       (cost_zero),
      .cost_one        (cost_one),
      .order_count     (order_count),
      .order_position  (order_position),
      .order_magnitude (order_magnitude),
      .order_sum       (order_sum),
      .order_difference(order_difference),
      .entries_ready   (head_filled),
      .finishing       (finishing),
      .fin_valid       (fin_valid),
      .fin_origin      (fin_origin),
      .fin_bits        (fin_bits),
      .fin_info        (fin_info),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .leaf_done       (leaf_done),
      .emptied         (list_emptied),
      .idle            (list_idle),
      .slot_valid      (slot_valid),
      .slot_dead       (slot_dead),
      .slot_metric     (slot_metric),
      .metric_offset   (metric_offset),
      .slot_origin     (),
      .sort_event      (),
      .sort_index      ()
  );

  tmg_scl_bits #(
      .PATHS (PATHS),
      .PATH_W(PATH_W),
      .FAST  (FAST),
      .INFO  (INFO_MAX)
  ) u_bits (
      .clk       (clk),
      .fin_valid (fin_valid),
      .fin_origin(fin_origin),
      .fin_info  (fin_info),
      .fin_base  (head_base),
      .fin_count (head_count),
      .rd_path   (best_path),
      .rd_bits   (best_bits)
  );

  tmg_crc_track #(
      .PATHS  (PATHS),
      .PATH_W (PATH_W),
      .FAST   (FAST),
      .ENTRY_W(ENTRY_W),
      .RNTIS  (RNTI_MAX)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_reg),
      .start_constant  (constant),
      .start_scrambled (scrambled_reg),
      .start_rnti_count(rnti_count_reg),
      .fin_valid       (fin_valid),
      .fin_origin      (fin_origin),
      .fin_info        (fin_info),
      .fin_count       (head_count),
      .fin_entries     (head_entries),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .alive           (alive)
  );

  // The job ends after the last leaf, or at once when a check or a sort
  // leaves no path alive. A dead path never comes back.
  wire none_left;

  assign slot_live  = slot_valid & ~slot_dead;
  assign none_left  = list_emptied || (leaf_done && ((slot_valid & ~kill_mask) == {PATHS{1'b0}}));
  assign decode_end = (last_issued && list_idle) || none_left;

  // ===========================================================================
  // Final selection and result
  // ===========================================================================
  wire                 found;
  wire [          1:0] rnti_index;
  wire [     PM_W-1:0] metric;
  wire [    A_MAX-1:0] payload;
  wire                 internal_error;
  reg  [          7:0] status_reg;
  reg                  found_reg;
  reg  [          1:0] rnti_index_reg;
  reg  [     PM_W-1:0] metric_reg;
  reg  [PAYLOAD_W-1:0] payload_reg;
  reg                  internal_err_reg;

  tmg_scl_final #(
      .PATHS (PATHS),
      .PATH_W(PATH_W),
      .PM_W  (PM_W),
      .RNTIS (RNTI_MAX),
      .RNTI_W(RNTI_W),
      .INFO  (INFO_MAX),
      .A_MAX (A_MAX),
      .K_W   (K_W)
  ) u_final (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (final_go_reg),
      .abandon        (aborting),
      .k              (k_reg),
      .scrambled      (scrambled_reg),
      .rnti           (rnti_reg),
      .slot_valid     (slot_live),
      .slot_metric    (slot_metric),
      .metric_offset  (metric_offset),
      .slot_alive     (alive),
      .rd_path        (best_path),
      .rd_bits        (best_bits),
      .inverse_payload(inverse_payload),
      .inverse_parity (inverse_parity),
      .idle           (final_idle),
      .done           (final_done),
      .found          (found),
      .rnti_index     (rnti_index),
      .metric         (metric),
      .payload        (payload),
      .internal_error (internal_error)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      internal_err_reg <= 1'b0;
    end else begin
      internal_err_reg <= (state_reg == STATE_FINAL) && final_done && internal_error && !aborting;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_FINAL) && final_done) begin
      status_reg     <= found ? ST_OK : ST_NOT_FOUND;
      found_reg      <= found;
      rnti_index_reg <= rnti_index;
      metric_reg     <= metric;
      payload_reg    <= {{(PAYLOAD_W - A_MAX) {1'b0}}, payload};
    end else if ((state_reg == STATE_DRAIN) && load_quiet && final_idle) begin
      status_reg     <= drain_status_reg;
      found_reg      <= 1'b0;
      rnti_index_reg <= 2'd0;
      metric_reg     <= {PM_W{1'b0}};
      payload_reg    <= {PAYLOAD_W{1'b0}};
    end
  end

  assign res_valid          = (state_reg == STATE_RESULT);
  assign res_status         = status_reg;
  assign res_found          = found_reg;
  assign res_rnti_idx       = rnti_index_reg;
  assign res_metric         = metric_reg;
  assign res_payload        = payload_reg;
  assign internal_err_pulse = internal_err_reg;

endmodule

`default_nettype wire
