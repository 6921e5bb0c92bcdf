// ---------------------------------------------------------------------------
// tmg_uci_enc.v : UCI polar encoder
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_uci_enc (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_data,
    res_valid,
    res_ready,
    res_data,
    abort_np,
    wdog_limit,
    wdog_pulse,
    pay_rd_req_valid,
    pay_rd_req_ready,
    pay_rd_req_addr,
    pay_rd_req_bytes,
    pay_rd_rsp_valid,
    pay_rd_rsp_ready,
    pay_rd_rsp_data,
    pay_rd_rsp_last,
    pay_rd_rsp_err,
    out_wr_req_valid,
    out_wr_req_ready,
    out_wr_req_addr,
    out_wr_req_beats,
    out_wr_dat_valid,
    out_wr_dat_ready,
    out_wr_dat_data,
    out_wr_dat_strb,
    out_wr_dat_last,
    out_wr_rsp_valid,
    out_wr_rsp_err,
    uci_cc_req_valid,
    uci_cc_req_ready,
    uci_cc_req_log2n,
    uci_cc_req_k,
    uci_cc_req_e,
    uci_cc_req_npc,
    tbl_valid,
    tbl_target,
    tbl_sel,
    tbl_addr,
    tbl_data,
    uci_cc_done_pulse,
    busy
);

  `include "tmg_defs.vh"

  localparam integer BLOCK_BITS_W = 10;
  localparam integer SIDE_W = 8;
  localparam integer SEARCH_W = 3;
  localparam integer BEATS_W = 10;
  localparam integer BURST_BEATS = 8;
  localparam integer FIFO_DEPTH = 16;
  localparam integer FIFO_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam integer FIFO_LEVEL_W = 5;
  localparam integer NPC_W = 2;
  localparam integer PC_MAX = 3;
  localparam integer POSITION_W = 10;
  localparam integer BEAT_W = 4;
  localparam integer TWO_BLOCK_A = 1013;
  localparam integer TWO_BLOCK_A_LONG = 360;
  localparam integer TWO_BLOCK_E = 1088;
  localparam integer SHORT_A_MAX = 19;
  localparam [BEATS_W-1:0] BURST = BURST_BEATS[BEATS_W-1:0];

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_SEARCH = 3'd2;
  localparam [2:0] STATE_RUN = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_RESULT = 3'd5;

  localparam [1:0] MODE_REPEAT = 2'd0;
  localparam [1:0] MODE_PUNCTURE = 2'd1;
  localparam [1:0] MODE_SHORTEN = 2'd2;

  input wire clk;
  input wire rst_n;

  // Jobs and results
  input wire job_valid;
  output wire job_ready;
  input wire [JOB_W-1:0] job_data;
  output wire res_valid;
  input wire res_ready;
  output wire [RESULT_W-1:0] res_data;
  input wire abort_np;
  input wire [WDOG_W-1:0] wdog_limit;
  output reg wdog_pulse;

  // Payload read client
  output wire pay_rd_req_valid;
  input wire pay_rd_req_ready;
  output wire [ADDR_W-1:0] pay_rd_req_addr;
  output wire [BYTES_W-1:0] pay_rd_req_bytes;
  input wire pay_rd_rsp_valid;
  output wire pay_rd_rsp_ready;
  input wire [AXI_DATA_W-1:0] pay_rd_rsp_data;
  input wire pay_rd_rsp_last;
  input wire [1:0] pay_rd_rsp_err;

  // Output write client
  output wire out_wr_req_valid;
  input wire out_wr_req_ready;
  output wire [ADDR_W-1:0] out_wr_req_addr;
  output wire [BEATS_W-1:0] out_wr_req_beats;
  output wire out_wr_dat_valid;
  input wire out_wr_dat_ready;
  output wire [AXI_DATA_W-1:0] out_wr_dat_data;
  output wire [AXI_STRB_W-1:0] out_wr_dat_strb;
  output wire out_wr_dat_last;
  input wire out_wr_rsp_valid;
  input wire [1:0] out_wr_rsp_err;

  // Code construction
  output wire uci_cc_req_valid;
  input wire uci_cc_req_ready;
  output wire [LOG2N_W-1:0] uci_cc_req_log2n;
  output wire [K_W-1:0] uci_cc_req_k;
  output wire [E_W-1:0] uci_cc_req_e;
  output wire [NPC_W-1:0] uci_cc_req_npc;
  input wire tbl_valid;
  input wire [1:0] tbl_target;
  input wire [TBL_SEL_W-1:0] tbl_sel;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  input wire uci_cc_done_pulse;

  output wire busy;

  integer               lane;

  // ===========================================================================
  // Job intake
  // ===========================================================================
  reg     [        2:0] state_reg;
  reg                   ring_reg;
  reg     [  ROB_W-1:0] rob_reg;
  reg     [LOG2N_W-1:0] log2n_reg;
  reg     [    K_W-1:0] a_reg;
  reg     [    E_W-1:0] e_reg;
  reg     [ ADDR_W-1:0] in_addr_reg;
  reg     [ ADDR_W-1:0] out_addr_reg;
  reg     [ WDOG_W-1:0] wdog_limit_reg;
  wire                  job_accept;

  // Gated by rst_n, because the state register sees the reset one cycle late
  assign job_ready  = rst_n && (state_reg == STATE_IDLE);
  assign job_accept = job_valid && job_ready;

  always @(posedge clk) begin
    if (job_accept) begin
      ring_reg       <= job_data[J_RING_LSB];
      rob_reg        <= job_data[J_ROB_LSB+:ROB_W];
      log2n_reg      <= job_data[J_LOG2N_LSB+:LOG2N_W];
      a_reg          <= job_data[J_K_LSB+:K_W];
      e_reg          <= job_data[J_E_LSB+:E_W];
      in_addr_reg    <= job_data[J_IN_ADDR_LSB+:ADDR_W];
      out_addr_reg   <= job_data[J_OUT_ADDR_LSB+:ADDR_W];
      wdog_limit_reg <= wdog_limit;
    end
  end

  // ===========================================================================
  // Code-block parameters
  // ===========================================================================
  // TS 38.212 5.2.1 and 6.3.1.2.1 with the rule of the interface: C, the
  // segment length H = ceil(A/C), the filler bit, K_r = H + L and E_r.
  reg                     two_blocks_reg;
  reg                     short_reg;
  reg                     filler_reg;
  reg  [BLOCK_BITS_W-1:0] block_bits_reg;
  reg  [         K_W-1:0] k_block_reg;
  reg  [         E_W-1:0] e_block_reg;
  reg  [     BEATS_W-1:0] out_beats_reg;
  reg  [  AXI_STRB_W-1:0] last_strb_reg;
  reg  [             1:0] mode_reg;
  reg  [      SIDE_W-1:0] side_reg;
  reg  [    SEARCH_W-1:0] search_reg;
  wire                    two_blocks;
  wire [BLOCK_BITS_W-1:0] block_bits;
  wire [         K_W-1:0] k_block;
  wire [         E_W-1:0] e_block;
  wire [         E_W-1:0] n_value;
  wire [       E_W+4-1:0] k_times_16;
  wire [       E_W+3-1:0] e_times_7;
  wire [         E_W-1:0] out_bytes;
  wire [             3:0] tail_bytes;
  wire [      SIDE_W-1:0] side_try;
  wire [    2*SIDE_W-1:0] side_product;
  wire [      SIDE_W-1:0] side_next;
  reg  [    2*SIDE_W-1:0] side_product_reg;
  reg                     phase_reg;
  wire                    search_last;
  wire                    build_request;

  assign two_blocks = (a_reg >= TWO_BLOCK_A[K_W-1:0])
      || ((a_reg >= TWO_BLOCK_A_LONG[K_W-1:0]) && (e_reg >= TWO_BLOCK_E[E_W-1:0]));
  assign block_bits = two_blocks ? a_reg[K_W-1:1] + {{(BLOCK_BITS_W - 1) {1'b0}}, a_reg[0]}
                                 : a_reg[BLOCK_BITS_W-1:0];
  assign k_block = {1'b0, block_bits_reg} + ((short_reg) ? 11'd6 : 11'd11);
  assign e_block = two_blocks_reg ? {1'b0, e_reg[E_W-1:1]} : e_reg;
  assign n_value = {{(E_W - 1) {1'b0}}, 1'b1} << log2n_reg;
  assign k_times_16 = {{(E_W - K_W) {1'b0}}, k_block_reg, 4'd0};
  assign e_times_7 = {e_block_reg, 3'd0} - {3'd0, e_block_reg};
  assign out_bytes = (e_reg + 14'd7) >> 3;
  assign tail_bytes = out_bytes[3:0];

  // T is the smallest side with T (T + 1) / 2 >= E_r, found bit by bit from
  // the top, because T(T+1)/2 < E_r keeps every lower side too.
  assign side_try = side_reg | (8'd1 << search_reg);
  assign side_product = {{SIDE_W{1'b0}}, side_try} * {{SIDE_W{1'b0}}, side_try + 1'b1};
  assign side_next = (side_product_reg[2*SIDE_W-1:1] < {1'b0, e_block_reg}) ? side_try : side_reg;
  assign search_last = (state_reg == STATE_SEARCH) && (search_reg == 3'd0) && phase_reg;

  // The payload read starts after set-up and the table build once K_r and
  // E_r are registered, both ahead of the search for T
  assign build_request = (state_reg == STATE_SEARCH) && (search_reg == 3'd7) && phase_reg;

  // The product is registered, so each search step takes two cycles
  always @(posedge clk) begin
    side_product_reg <= side_product;
  end

  always @(posedge clk) begin
    case (state_reg)
      STATE_SETUP: begin
        two_blocks_reg <= two_blocks;
        short_reg <= (a_reg <= SHORT_A_MAX[K_W-1:0]);
        filler_reg <= two_blocks && a_reg[0];
        block_bits_reg <= block_bits;
        out_beats_reg <= {3'd0, e_reg[E_W-1:7]} + {{(BEATS_W - 1) {1'b0}}, (e_reg[6:0] != 7'd0)};
        last_strb_reg  <= (tail_bytes == 4'd0) ? {AXI_STRB_W{1'b1}}
            : ~({AXI_STRB_W{1'b1}} << tail_bytes);
        side_reg <= {SIDE_W{1'b0}};
        search_reg <= 3'd7;
        phase_reg <= 1'b0;
      end
      STATE_SEARCH: begin
        phase_reg <= !phase_reg;
        if (search_reg == 3'd7) begin
          k_block_reg <= k_block;
          e_block_reg <= e_block;
          if (phase_reg) begin
            search_reg <= 3'd6;
          end
        end else if (phase_reg) begin
          side_reg   <= side_next + ((search_reg == 3'd0) ? 8'd1 : 8'd0);
          search_reg <= search_reg - 1'b1;
          if (e_block_reg >= n_value) begin
            mode_reg <= MODE_REPEAT;
          end else if (k_times_16 <= {1'b0, e_times_7}) begin
            mode_reg <= MODE_PUNCTURE;
          end else begin
            mode_reg <= MODE_SHORTEN;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Job sequence
  // ===========================================================================
  reg  [       7:0] status_reg;
  reg               error_seen_reg;
  reg  [WDOG_W-1:0] wdog_count_reg;
  reg               cc_pending_reg;
  reg               cc_open_reg;
  reg               tables_ready_reg;
  reg               rd_pending_reg;
  reg               rd_open_reg;
  reg               rd_done_reg;
  reg               encode_reg;
  wire              rd_beat;
  wire              rd_error;
  wire              wr_error;
  wire              wdog_expire;
  wire              stop;
  wire              quiet;
  wire              output_done;
  wire              clear;
  wire              rd_last;

  assign rd_beat = pay_rd_rsp_valid && pay_rd_rsp_ready;
  assign rd_last = rd_beat && pay_rd_rsp_last;
  assign rd_error = rd_last && pay_rd_rsp_err[1];
  assign wdog_expire = ((state_reg == STATE_SETUP) || (state_reg == STATE_SEARCH)
      || (state_reg == STATE_RUN)) && (wdog_count_reg >= wdog_limit_reg);
  assign wr_error = out_wr_rsp_valid && out_wr_rsp_err[1];
  assign stop = ((state_reg == STATE_SETUP) || (state_reg == STATE_SEARCH)
      || (state_reg == STATE_RUN)) && (abort_np || wdog_expire || rd_error || wr_error);
  assign clear = job_accept || stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= STATE_IDLE;
      wdog_pulse <= 1'b0;
      encode_reg <= 1'b0;
    end else begin
      wdog_pulse <= wdog_expire && !abort_np;
      case (state_reg)
        STATE_IDLE: begin
          if (job_accept) begin
            state_reg <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          state_reg <= stop ? STATE_DRAIN : STATE_SEARCH;
        end
        STATE_SEARCH: begin
          if (stop) begin
            state_reg <= STATE_DRAIN;
          end else if (search_last) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (stop) begin
            state_reg <= STATE_DRAIN;
          end else if (output_done && quiet) begin
            state_reg <= STATE_RESULT;
          end
        end
        STATE_DRAIN: begin
          if (quiet) begin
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
      if (clear) begin
        encode_reg <= 1'b0;
      end else if ((state_reg == STATE_RUN) && rd_done_reg && !error_seen_reg) begin
        encode_reg <= 1'b1;
      end
    end
  end

  // First error of the job; an abort overrides it
  always @(posedge clk) begin
    if (job_accept) begin
      status_reg     <= ST_OK;
      error_seen_reg <= 1'b0;
    end else if ((state_reg != STATE_IDLE) && (state_reg != STATE_RESULT)) begin
      if (abort_np) begin
        status_reg     <= ST_ABORTED;
        error_seen_reg <= 1'b1;
      end else if (!error_seen_reg) begin
        if (wdog_expire) begin
          status_reg     <= ST_ERR_WATCHDOG;
          error_seen_reg <= 1'b1;
        end else if (rd_error) begin
          status_reg     <= pay_rd_rsp_err[0] ? ST_ERR_RD_DECERR : ST_ERR_RD_SLVERR;
          error_seen_reg <= 1'b1;
        end else if (wr_error) begin
          status_reg     <= out_wr_rsp_err[0] ? ST_ERR_WR_DECERR : ST_ERR_WR_SLVERR;
          error_seen_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_accept) begin
      wdog_count_reg <= {WDOG_W{1'b0}};
    end else if (wdog_count_reg != {WDOG_W{1'b1}}) begin
      wdog_count_reg <= wdog_count_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Code construction request and tables
  // ===========================================================================
  // One build serves both code blocks, because they share N, K_r and E_r.
  reg  [PC_MAX*POSITION_W-1:0] pc_positions_reg;
  reg                          pc_valid_reg;
  wire                         tbl_mine;
  wire                         frozen_write;

  assign uci_cc_req_valid = cc_pending_reg;
  assign uci_cc_req_log2n = log2n_reg;
  assign uci_cc_req_k = k_block_reg + (short_reg ? 11'd3 : 11'd0);
  assign uci_cc_req_e = e_block_reg;
  assign uci_cc_req_npc = short_reg ? 2'd3 : 2'd0;
  assign tbl_mine = tbl_valid && cc_open_reg && (tbl_target == CC_TARGET_UCI);
  assign frozen_write = tbl_mine && (tbl_sel == TBL_FROZEN);

  always @(posedge clk) begin
    if (!rst_n) begin
      cc_pending_reg   <= 1'b0;
      cc_open_reg      <= 1'b0;
      tables_ready_reg <= 1'b0;
    end else begin
      if (build_request && !stop) begin
        cc_pending_reg <= 1'b1;
      end else if (uci_cc_req_ready) begin
        cc_pending_reg <= 1'b0;
      end
      if (cc_pending_reg && uci_cc_req_ready) begin
        cc_open_reg <= 1'b1;
      end else if (uci_cc_done_pulse) begin
        cc_open_reg <= 1'b0;
      end
      if (job_accept) begin
        tables_ready_reg <= 1'b0;
      end else if (cc_open_reg && uci_cc_done_pulse) begin
        tables_ready_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tbl_mine && (tbl_sel == TBL_PC)) begin
      pc_valid_reg <= tbl_data[TBL_ENTRY_W-1];
      for (lane = 0; lane < PC_MAX; lane = lane + 1) begin
        pc_positions_reg[lane*POSITION_W+:POSITION_W] <= tbl_data[lane*TBL_ENTRY_W+:POSITION_W];
      end
    end
  end

  // ===========================================================================
  // Payload read
  // ===========================================================================
  // Every beat of an issued request is taken, also after an abort.
  reg [BEAT_W-1:0] rd_beat_reg;

  assign pay_rd_req_valid = rd_pending_reg;
  assign pay_rd_req_addr = in_addr_reg;
  assign pay_rd_req_bytes = {{(BYTES_W - K_W + 3) {1'b0}}, a_reg[K_W-1:3]}
      + {{(BYTES_W - 1) {1'b0}}, (a_reg[2:0] != 3'd0)};
  assign pay_rd_rsp_ready = rst_n && rd_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
      rd_open_reg    <= 1'b0;
      rd_done_reg    <= 1'b0;
    end else begin
      if ((state_reg == STATE_SETUP) && !stop) begin
        rd_pending_reg <= 1'b1;
      end else if (pay_rd_req_ready) begin
        rd_pending_reg <= 1'b0;
      end
      if (rd_pending_reg && pay_rd_req_ready) begin
        rd_open_reg <= 1'b1;
      end else if (rd_last) begin
        rd_open_reg <= 1'b0;
      end
      if (job_accept) begin
        rd_done_reg <= 1'b0;
      end else if (rd_last) begin
        rd_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pending_reg) begin
      rd_beat_reg <= {BEAT_W{1'b0}};
    end else if (rd_beat) begin
      rd_beat_reg <= rd_beat_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Encoding pipeline
  // ===========================================================================
  // Placement works on the next block while the interleaver reads the
  // previous one, and a block moves on only when the interleaver is free.
  reg                   place_started_reg;
  reg                   block_reg;
  reg  [           1:0] transform_reg;
  wire                  u_valid;
  wire                  u_take;
  wire [  NMAX_ENC-1:0] u_bits;
  wire                  place_busy;
  wire                  y_valid;
  wire [  NMAX_ENC-1:0] y_bits;
  wire                  block_busy;
  wire                  beat_valid;
  wire                  beat_ready;
  wire [AXI_DATA_W-1:0] beat_data;
  wire [AXI_STRB_W-1:0] beat_strb;
  wire                  beat_last_unused;
  wire                  ilv_done;

  assign u_take = encode_reg && u_valid && !block_busy && (transform_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      place_started_reg <= 1'b0;
      block_reg         <= 1'b0;
      transform_reg     <= 2'd0;
    end else begin
      if (encode_reg && !place_started_reg) begin
        place_started_reg <= 1'b1;
      end
      transform_reg <= {transform_reg[0], u_take};
      if (y_valid) begin
        block_reg <= 1'b1;
      end
    end
  end

  tmg_uci_place u_place (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pay_valid   (rd_beat && rd_open_reg),
      .pay_beat    (rd_beat_reg),
      .pay_data    (pay_rd_rsp_data),
      .frozen_valid(frozen_write),
      .frozen_group(tbl_addr),
      .frozen_data (tbl_data),
      .start       (encode_reg && !place_started_reg),
      .two_blocks  (two_blocks_reg),
      .filler      (filler_reg),
      .block_bits  (block_bits_reg),
      .crc_short   (short_reg),
      .log2n       (log2n_reg),
      .pc_valid    (pc_valid_reg),
      .pc_positions(pc_positions_reg),
      .tables_ready(tables_ready_reg),
      .u_valid     (u_valid),
      .u_take      (u_take),
      .u_bits      (u_bits),
      .busy        (place_busy)
  );

  tmg_uci_polar u_polar (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .log2n  (log2n_reg),
      .u_valid(u_take),
      .u_bits (u_bits),
      .y_valid(y_valid),
      .y_bits (y_bits)
  );

  tmg_uci_ilv u_ilv (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .side      (side_reg),
      .e_block   (e_block_reg),
      .log2n     (log2n_reg),
      .mode      (mode_reg),
      .out_beats (out_beats_reg),
      .last_strb (last_strb_reg),
      .start     (y_valid),
      .last_block(block_reg || !two_blocks_reg),
      .y_bits    (y_bits),
      .block_busy(block_busy),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data (beat_data),
      .beat_strb (beat_strb),
      .beat_last (beat_last_unused),
      .done      (ilv_done)
  );

  // ===========================================================================
  // Output writes
  // ===========================================================================
  // A burst is requested only when all of its beats wait in the FIFO, so the
  // shared write data channel never waits on encoding.
  reg  [     BEATS_W-1:0] pushed_reg;
  reg  [     BEATS_W-1:0] requested_reg;
  reg  [     BEATS_W-1:0] sent_reg;
  reg  [     BEATS_W-1:0] chunk_reg;
  reg  [      ADDR_W-1:0] wr_addr_reg;
  reg                     wr_pending_reg;
  reg  [     BEATS_W-1:0] requests_reg;
  reg  [     BEATS_W-1:0] responses_reg;
  wire [     BEATS_W-1:0] beats_left;
  wire [     BEATS_W-1:0] chunk;
  wire                    fifo_s_ready;
  wire                    fifo_m_valid;
  wire                    fifo_m_ready;
  wire [      FIFO_W-1:0] fifo_m_data;
  wire                    fifo_full_unused;
  wire                    fifo_empty_unused;
  wire [FIFO_LEVEL_W-1:0] fifo_level_unused;
  wire                    push;
  wire                    push_last;
  wire                    owed;
  wire                    discard;

  assign push = beat_valid && beat_ready;
  assign push_last = (pushed_reg[2:0] == 3'd7) || (pushed_reg == out_beats_reg - 1'b1);
  assign beat_ready = fifo_s_ready && encode_reg;
  assign beats_left = out_beats_reg - requested_reg;
  assign chunk = (beats_left > BURST) ? BURST : beats_left;
  assign owed = (sent_reg != requested_reg);

  // After a stop the FIFO is emptied only once no burst waits for the DMA or
  // owes beats, because a request raised before the stop is still accepted
  // and then takes its beats from the FIFO head.
  assign discard = (state_reg == STATE_DRAIN) && !owed && !wr_pending_reg;
  assign fifo_m_ready = (owed && out_wr_dat_ready) || discard;

  tmg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(fifo_s_ready),
      .s_data ({beat_strb, beat_data, push_last}),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .full   (fifo_full_unused),
      .empty  (fifo_empty_unused),
      .level  (fifo_level_unused)
  );

  assign out_wr_req_valid = wr_pending_reg;
  assign out_wr_req_addr  = wr_addr_reg;
  assign out_wr_req_beats = chunk_reg;
  assign out_wr_dat_valid = fifo_m_valid && owed;
  assign out_wr_dat_data  = fifo_m_data[AXI_DATA_W:1];
  assign out_wr_dat_strb  = fifo_m_data[FIFO_W-1:AXI_DATA_W+1];
  assign out_wr_dat_last  = fifo_m_data[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pending_reg <= 1'b0;
    end else if (wr_pending_reg) begin
      if (out_wr_req_ready) begin
        wr_pending_reg <= 1'b0;
      end
    end else if ((state_reg == STATE_RUN) && !stop && encode_reg && (chunk != {BEATS_W{1'b0}})
                 && (pushed_reg - requested_reg >= chunk)) begin
      wr_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_accept) begin
      pushed_reg    <= {BEATS_W{1'b0}};
      requested_reg <= {BEATS_W{1'b0}};
      sent_reg      <= {BEATS_W{1'b0}};
      requests_reg  <= {BEATS_W{1'b0}};
      responses_reg <= {BEATS_W{1'b0}};
    end else begin
      if (push) begin
        pushed_reg <= pushed_reg + 1'b1;
      end
      if (!wr_pending_reg) begin
        chunk_reg   <= chunk;
        wr_addr_reg <= out_addr_reg + {{(ADDR_W - BEATS_W - 4) {1'b0}}, requested_reg, 4'd0};
      end
      if (wr_pending_reg && out_wr_req_ready) begin
        requested_reg <= requested_reg + chunk_reg;
        requests_reg  <= requests_reg + 1'b1;
      end
      if (out_wr_dat_valid && out_wr_dat_ready) begin
        sent_reg <= sent_reg + 1'b1;
      end
      if (out_wr_rsp_valid) begin
        responses_reg <= responses_reg + 1'b1;
      end
    end
  end

  // Nothing in flight: builds, reads, requests, owed beats and responses
  assign quiet = !cc_pending_reg && !cc_open_reg && !rd_pending_reg && !rd_open_reg
              && !wr_pending_reg && !owed && (responses_reg == requests_reg)
              && !((state_reg == STATE_DRAIN) && fifo_m_valid);
  assign output_done = encode_reg && ilv_done && (requested_reg == out_beats_reg);

  // ===========================================================================
  // Result
  // ===========================================================================
  reg [RESULT_W-1:0] result;

  always @(*) begin
    result = {RESULT_W{1'b0}};
    result[Q_RING_LSB] = ring_reg;
    result[Q_ROB_LSB+:ROB_W] = rob_reg;
    result[Q_STATUS_LSB+:8] = status_reg;
    result[Q_ENGINE_LSB+:2] = ENG_NONE;
  end

  assign res_valid = (state_reg == STATE_RESULT);
  assign res_data = result;
  assign busy = (state_reg != STATE_IDLE);

  // Unused inputs
  wire unused_inputs = &{1'b0, job_data, out_bytes[E_W-1:4], side_product_reg[0],beat_last_unused, place_busy,
                         out_wr_rsp_err[0], tbl_addr, MODE_SHORTEN};

endmodule

`default_nettype wire
