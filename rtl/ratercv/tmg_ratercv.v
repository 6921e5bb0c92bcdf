// ---------------------------------------------------------------------------
// tmg_ratercv.v : rate recovery of one job into a store slot
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ratercv (
    clk,
    rst_n,
    quant_m,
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
    llr_rd_req_valid,
    llr_rd_req_ready,
    llr_rd_req_addr,
    llr_rd_req_bytes,
    llr_rd_rsp_valid,
    llr_rd_rsp_ready,
    llr_rd_rsp_data,
    llr_rd_rsp_last,
    llr_rd_rsp_err,
    st_wr_valid,
    st_wr_ready,
    st_wr_slot,
    st_wr_row,
    st_wr_data
);

  `include "tmg_defs.vh"

  localparam integer BANKS = ROW_LLRS;
  localparam integer BANK_W = 4;
  localparam integer ACC_ROW_W = 5;
  localparam integer POS_W = 9;
  localparam integer N_W = 10;
  localparam [POS_W-1:0] POS_BEAT = 9'd16;
  localparam [E_W-1:0] BYTES_BEAT = 14'd16;
  localparam integer MAG_W = IN_LLR_W - 1;
  localparam integer QUADS = ROW_LLRS / 4;
  localparam integer QUAD_SUM_W = MAG_W + 2;
  localparam integer BEAT_SUM_W = QUAD_SUM_W + 2;
  localparam integer PRODUCT_W = N_W + QUANT_M_W;
  localparam integer THRESHOLDS = Q_SHIFT_MAX - Q_SHIFT_MIN;
  localparam integer COMPARE_W = MAG_SUM_W + 2;
  localparam [Q_SHIFT_W-1:0] Q_SHIFT_LOWEST = Q_SHIFT_MIN[Q_SHIFT_W-1:0];
  localparam [IN_LLR_W-1:0] BYTE_MIN = 8'h80;
  localparam [IN_LLR_W-1:0] BYTE_LOW = 8'h81;
  localparam [IN_LLR_W-1:0] NARROW_HIGH = 8'sd31;
  localparam [IN_LLR_W-1:0] NARROW_LOW = -8'sd31;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_FETCH = 3'd2;
  localparam [2:0] STATE_FLUSH = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [QUANT_M_W-1:0] quant_m;

  // Job start and completion
  input wire rr_start_valid;
  output wire rr_start_ready;
  input wire [SLOT_W-1:0] rr_start_slot;
  input wire [ADDR_W-1:0] rr_start_in_addr;
  input wire rr_start_link;
  input wire [ADDR_W-1:0] rr_start_link_addr;
  input wire [E_W-1:0] rr_start_e;
  input wire [LOG2N_W-1:0] rr_start_log2n;
  input wire [K_W-1:0] rr_start_k;
  input wire rr_start_quant;
  output wire rr_done_valid;
  input wire rr_done_ready;
  output wire [SLOT_W-1:0] rr_done_slot;
  output wire [1:0] rr_done_err;
  output wire rr_done_all_zero;
  output wire [Q_SHIFT_W-1:0] rr_done_q_shift;

  // LLR read client
  output wire llr_rd_req_valid;
  input wire llr_rd_req_ready;
  output wire [ADDR_W-1:0] llr_rd_req_addr;
  output wire [BYTES_W-1:0] llr_rd_req_bytes;
  input wire llr_rd_rsp_valid;
  output wire llr_rd_rsp_ready;
  input wire [AXI_DATA_W-1:0] llr_rd_rsp_data;
  input wire llr_rd_rsp_last;
  input wire [1:0] llr_rd_rsp_err;

  // Store rows
  output wire st_wr_valid;
  input wire st_wr_ready;
  output wire [SLOT_W-1:0] st_wr_slot;
  output wire [ROW_W-1:0] st_wr_row;
  output wire [ROW_DATA_W-1:0] st_wr_data;

  // ===========================================================================
  // Job registers
  // ===========================================================================
  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [   SLOT_W-1:0] slot_reg;
  reg  [   ADDR_W-1:0] in_addr_reg;
  reg                  link_reg;
  reg  [   ADDR_W-1:0] link_addr_reg;
  reg  [      E_W-1:0] e_reg;
  reg  [  LOG2N_W-1:0] log2n_reg;
  reg  [      K_W-1:0] k_reg;
  reg                  quant_reg;
  reg  [QUANT_M_W-1:0] target_reg;
  wire                 start;

  assign start = rr_start_valid && rr_start_ready;

  always @(posedge clk) begin
    if (start) begin
      slot_reg      <= rr_start_slot;
      in_addr_reg   <= rr_start_in_addr;
      link_reg      <= rr_start_link;
      link_addr_reg <= rr_start_link_addr;
      e_reg         <= rr_start_e;
      log2n_reg     <= rr_start_log2n;
      k_reg         <= rr_start_k;
      quant_reg     <= rr_start_quant;
      target_reg    <= quant_m;
    end
  end

  // ===========================================================================
  // Bit selection mode
  // ===========================================================================
  // Position k of LLR j is (j + offset) mod N, with offset N - E when
  // punctured and 0 otherwise. Unwritten positions drain as fill.
  reg  [    POS_W-1:0] offset_reg;
  reg  [    POS_W-1:0] n_mask_reg;
  reg  [ACC_ROW_W-1:0] row_mask_reg;
  reg  [ CH_LLR_W-1:0] fill_reg;
  wire [      N_W-1:0] n_value;
  wire                 repetition;
  wire                 puncturing;
  wire [         17:0] k_times_16;
  wire [         17:0] e_times_7;
  wire [    POS_W-1:0] n_minus_e;
  wire [    POS_W-1:0] offset_next;

  assign n_value    = {{(N_W - 1) {1'b0}}, 1'b1} << log2n_reg;
  assign repetition = ({{(E_W - N_W) {1'b0}}, n_value} <= e_reg);
  assign k_times_16 = {3'd0, k_reg, 4'd0};
  assign e_times_7  = {1'b0, e_reg, 3'd0} - {4'd0, e_reg};
  assign puncturing = !repetition && (k_times_16 <= e_times_7);
  assign n_minus_e  = n_value[POS_W-1:0] - e_reg[POS_W-1:0];
  assign offset_next = puncturing ? n_minus_e : {POS_W{1'b0}};

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP) begin
      offset_reg   <= offset_next;
      n_mask_reg   <= n_value[POS_W-1:0] - 1'b1;
      row_mask_reg <= n_value[POS_W-1:4] - 1'b1;
      fill_reg     <= (repetition || puncturing) ? {CH_LLR_W{1'b0}} : CH_LLR_SHORTENED;
    end
  end

  // ===========================================================================
  // LLR read requests
  // ===========================================================================
  reg  [1:0] requests_reg;
  reg  [1:0] requests_next;
  reg  [1:0] lasts_reg;
  reg  [1:0] lasts_next;
  reg  [1:0] err_reg;
  reg  [1:0] err_next;
  wire [1:0] requests_needed;
  wire       beat;
  wire       final_beat;

  assign requests_needed = link_reg ? 2'd2 : 2'd1;
  assign llr_rd_req_valid = rst_n && (state_reg == STATE_FETCH) && (requests_reg != requests_needed);
  assign llr_rd_req_addr = (requests_reg == 2'd0) ? in_addr_reg : link_addr_reg;
  assign llr_rd_req_bytes = e_reg;
  assign llr_rd_rsp_ready = rst_n && (state_reg == STATE_FETCH);

  assign beat = llr_rd_rsp_valid && llr_rd_rsp_ready;
  assign final_beat = beat && llr_rd_rsp_last && (lasts_reg + 1'b1 == requests_needed);

  always @* begin
    requests_next = requests_reg;
    lasts_next    = lasts_reg;
    err_next      = err_reg;
    if (start) begin
      requests_next = 2'd0;
      lasts_next    = 2'd0;
      err_next      = AXI_RESP_OKAY;
    end else begin
      if (llr_rd_req_valid && llr_rd_req_ready) begin
        requests_next = requests_reg + 1'b1;
      end
      if (beat && llr_rd_rsp_last) begin
        lasts_next = lasts_reg + 1'b1;
        if (err_reg == AXI_RESP_OKAY) begin
          err_next = llr_rd_rsp_err;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      requests_reg <= 2'd0;
      lasts_reg    <= 2'd0;
      err_reg      <= AXI_RESP_OKAY;
    end else begin
      requests_reg <= requests_next;
      lasts_reg    <= lasts_next;
      err_reg      <= err_next;
    end
  end

  // ===========================================================================
  // Beat position
  // ===========================================================================
  // Every request restarts at LLR j = 0.
  reg [POS_W-1:0] position_reg;
  reg [  E_W-1:0] remaining_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP || (beat && llr_rd_rsp_last)) begin
      position_reg  <= (state_reg == STATE_SETUP) ? offset_next : offset_reg;
      remaining_reg <= e_reg;
    end else if (beat) begin
      position_reg  <= (position_reg + POS_BEAT) & n_mask_reg;
      remaining_reg <= remaining_reg - BYTES_BEAT;
    end
  end

  // ===========================================================================
  // Stage A: saturated beat
  // ===========================================================================
  // Bytes saturate to -31..31 in mode 0 and to -127..127 in the adaptive
  // mode. The magnitudes of the enabled lanes feed the magnitude sum.
  reg                          in_valid_reg;
  reg     [BANKS*IN_LLR_W-1:0] in_llr_reg;
  reg     [   BANKS*MAG_W-1:0] in_magnitude_reg;
  reg     [         BANKS-1:0] in_lane_en_reg;
  reg     [     ACC_ROW_W-1:0] in_row_reg;
  reg     [     ACC_ROW_W-1:0] in_row_wrap_reg;
  reg     [BANKS*IN_LLR_W-1:0] in_llr_next;
  reg     [   BANKS*MAG_W-1:0] in_magnitude_next;
  reg     [         BANKS-1:0] in_lane_en_next;
  reg     [      IN_LLR_W-1:0] in_byte;
  reg     [      IN_LLR_W-1:0] in_wide;
  reg     [         MAG_W-1:0] in_negated;
  integer                      lane;

  always @* begin
    for (lane = 0; lane < BANKS; lane = lane + 1) begin
      in_byte = llr_rd_rsp_data[IN_LLR_W*lane+:IN_LLR_W];
      in_wide = (in_byte == BYTE_MIN) ? BYTE_LOW : in_byte;
      in_negated = -in_wide[MAG_W-1:0];
      if (quant_reg) begin
        in_llr_next[IN_LLR_W*lane+:IN_LLR_W] = in_wide;
      end else if ($signed(in_byte) > $signed(NARROW_HIGH)) begin
        in_llr_next[IN_LLR_W*lane+:IN_LLR_W] = NARROW_HIGH;
      end else if ($signed(in_byte) < $signed(NARROW_LOW)) begin
        in_llr_next[IN_LLR_W*lane+:IN_LLR_W] = NARROW_LOW;
      end else begin
        in_llr_next[IN_LLR_W*lane+:IN_LLR_W] = in_byte;
      end
      in_lane_en_next[lane] = (remaining_reg > lane[E_W-1:0]);
      in_magnitude_next[MAG_W*lane+:MAG_W] =
          !in_lane_en_next[lane] ? {MAG_W{1'b0}} :
          in_wide[IN_LLR_W-1] ? in_negated : in_wide[MAG_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= beat;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      in_llr_reg       <= in_llr_next;
      in_magnitude_reg <= in_magnitude_next;
      in_lane_en_reg   <= in_lane_en_next;
      in_row_reg       <= position_reg[POS_W-1:4];
      in_row_wrap_reg  <= (position_reg[POS_W-1:4] + 1'b1) & row_mask_reg;
    end
  end

  // ===========================================================================
  // Stage B: beat rotated onto the banks
  // ===========================================================================
  // LLR j lands in bank (j + offset) mod 16. Banks below the rotation take
  // the lanes that spill into the next accumulator row.
  reg                           bank_valid_reg;
  reg     [          BANKS-1:0] bank_en_reg;
  reg     [ BANKS*IN_LLR_W-1:0] bank_llr_reg;
  reg     [          BANKS-1:0] bank_en_next;
  reg     [ BANKS*IN_LLR_W-1:0] bank_llr_next;
  reg     [BANKS*ACC_ROW_W-1:0] bank_row_next;
  reg     [         BANK_W-1:0] bank_lane;
  wire    [         BANK_W-1:0] rotation;
  integer                       bank;

  assign rotation = offset_reg[BANK_W-1:0];

  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_lane = bank[BANK_W-1:0] - rotation;
      bank_en_next[bank] = in_valid_reg && in_lane_en_reg[bank_lane];
      bank_llr_next[IN_LLR_W*bank+:IN_LLR_W] = in_llr_reg[IN_LLR_W*bank_lane+:IN_LLR_W];
      bank_row_next[ACC_ROW_W*bank+:ACC_ROW_W] =
          (bank[BANK_W-1:0] < rotation) ? in_row_wrap_reg : in_row_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_valid_reg <= 1'b0;
      bank_en_reg    <= {BANKS{1'b0}};
    end else begin
      bank_valid_reg <= in_valid_reg;
      bank_en_reg    <= bank_en_next;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      bank_llr_reg <= bank_llr_next;
    end
  end

  // ===========================================================================
  // Stage C: accumulator
  // ===========================================================================
  // The accumulator row of each bank is one register shared by the adds and
  // the drain, so the choice between them sits ahead of the register and off
  // the read-add-write path.
  reg  [BANKS*ACC_ROW_W-1:0] acc_row_reg;
  wire [BANKS*ACC_ROW_W-1:0] drain_row_next;
  wire [    BANKS*ACC_W-1:0] acc_llr;
  wire [          BANKS-1:0] acc_written;

  always @(posedge clk) begin
    if (state_reg == STATE_DRAIN) begin
      acc_row_reg <= drain_row_next;
    end else if (in_valid_reg) begin
      acc_row_reg <= bank_row_next;
    end
  end

  tmg_ratercv_acc u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start),
      .wide      (quant_reg),
      .row       (acc_row_reg),
      .add_en    (bank_en_reg),
      .add_llr   (bank_llr_reg),
      .rd_llr    (acc_llr),
      .rd_written(acc_written)
  );

  // ===========================================================================
  // Magnitude sum
  // ===========================================================================
  // S settles one cycle after the accumulator and the shift two cycles later.
  // The drain reads its first accumulator row five cycles after its start at
  // the earliest, so the drain never waits for the shift.
  reg                            quad_valid_reg;
  reg     [QUADS*QUAD_SUM_W-1:0] quad_sum_reg;
  reg     [QUADS*QUAD_SUM_W-1:0] quad_sum_next;
  reg                            beat_sum_valid_reg;
  reg     [      BEAT_SUM_W-1:0] beat_sum_reg;
  reg     [      BEAT_SUM_W-1:0] beat_sum_next;
  reg     [       MAG_SUM_W-1:0] magnitude_sum_reg;
  integer                        quad;
  integer                        member;

  always @* begin
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      quad_sum_next[QUAD_SUM_W*quad+:QUAD_SUM_W] = {QUAD_SUM_W{1'b0}};
      for (member = 0; member < 4; member = member + 1) begin
        quad_sum_next[QUAD_SUM_W*quad+:QUAD_SUM_W] =
            quad_sum_next[QUAD_SUM_W*quad+:QUAD_SUM_W] +
            {{(QUAD_SUM_W - MAG_W) {1'b0}}, in_magnitude_reg[MAG_W*(4*quad+member)+:MAG_W]};
      end
    end
    beat_sum_next = {BEAT_SUM_W{1'b0}};
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      beat_sum_next = beat_sum_next +
          {{(BEAT_SUM_W - QUAD_SUM_W) {1'b0}}, quad_sum_reg[QUAD_SUM_W*quad+:QUAD_SUM_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_valid_reg     <= 1'b0;
      beat_sum_valid_reg <= 1'b0;
    end else begin
      quad_valid_reg     <= in_valid_reg;
      beat_sum_valid_reg <= quad_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      quad_sum_reg <= quad_sum_next;
    end
    if (quad_valid_reg) begin
      beat_sum_reg <= beat_sum_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      magnitude_sum_reg <= {MAG_SUM_W{1'b0}};
    end else if (beat_sum_valid_reg) begin
      magnitude_sum_reg <= magnitude_sum_reg + {{(MAG_SUM_W - BEAT_SUM_W) {1'b0}}, beat_sum_reg};
    end
  end

  // ===========================================================================
  // Shift choice
  // ===========================================================================
  // P = min(E, N) and M are known at the start, so the product P M is ready
  // long before the last beat. Bit i of above_reg is set when 4S >= P M
  // 2^(i + 1). A set bit implies every lower one, so the shift is the count
  // of set bits less two.
  reg     [ PRODUCT_W-1:0] product_reg;
  reg     [       N_W-1:0] positions_reg;
  reg     [THRESHOLDS-1:0] above_reg;
  reg     [THRESHOLDS-1:0] above_next;
  reg     [ Q_SHIFT_W-1:0] shift_reg;
  reg     [ Q_SHIFT_W-1:0] shift_next;
  wire    [ COMPARE_W-1:0] scaled_sum;
  integer                  threshold;

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP) begin
      positions_reg <= repetition ? n_value : e_reg[N_W-1:0];
    end
    product_reg <= {{(PRODUCT_W - N_W) {1'b0}}, positions_reg} *
        {{(PRODUCT_W - QUANT_M_W) {1'b0}}, target_reg};
  end

  assign scaled_sum = {magnitude_sum_reg, 2'b00};

  always @* begin
    for (threshold = 0; threshold < THRESHOLDS; threshold = threshold + 1) begin
      above_next[threshold] =
          (scaled_sum >= ({{(COMPARE_W - PRODUCT_W) {1'b0}}, product_reg} << (threshold + 1)));
    end
    shift_next = Q_SHIFT_LOWEST;
    for (threshold = 0; threshold < THRESHOLDS; threshold = threshold + 1) begin
      shift_next = shift_next + {{(Q_SHIFT_W - 1) {1'b0}}, above_reg[threshold]};
    end
    if (!quant_reg) begin
      shift_next = {Q_SHIFT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    above_reg <= above_next;
    shift_reg <= shift_next;
  end

  // ===========================================================================
  // Drain
  // ===========================================================================
  wire           drain_start;
  wire           drain_busy;
  wire [N_W-1:0] drain_nonzero;

  assign drain_start = (state_reg == STATE_FLUSH) && !in_valid_reg && !bank_valid_reg &&
      (err_reg == AXI_RESP_OKAY);

  tmg_ratercv_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (drain_start),
      .log2n        (log2n_reg),
      .fill         (fill_reg),
      .shift        (shift_reg),
      .acc_row_next (drain_row_next),
      .acc_data     (acc_llr),
      .acc_written  (acc_written),
      .st_wr_valid  (st_wr_valid),
      .st_wr_ready  (st_wr_ready),
      .st_wr_row    (st_wr_row),
      .st_wr_data   (st_wr_data),
      .busy         (drain_busy),
      .nonzero_count(drain_nonzero)
  );

  assign st_wr_slot = slot_reg;

  // ===========================================================================
  // Empty slot
  // ===========================================================================
  // Fewer than K nonzero received LLRs cannot determine the K bits. The count
  // is final when the drain goes idle, the cycle that leaves STATE_DRAIN.
  reg empty_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_DRAIN) begin
      empty_reg <= ({1'b0, drain_nonzero} < k_reg);
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================
  // Handshake outputs are gated with rst_n, so no port offers or takes a
  // transfer in a reset cycle, whatever the registers held before it.
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = STATE_SETUP;
        end
      end
      STATE_SETUP: begin
        state_next = STATE_FETCH;
      end
      STATE_FETCH: begin
        if (final_beat) begin
          state_next = STATE_FLUSH;
        end
      end
      STATE_FLUSH: begin
        if (!in_valid_reg && !bank_valid_reg) begin
          state_next = (err_reg == AXI_RESP_OKAY) ? STATE_DRAIN : STATE_DONE;
        end
      end
      STATE_DRAIN: begin
        if (!drain_busy) begin
          state_next = STATE_DONE;
        end
      end
      STATE_DONE: begin
        if (rr_done_ready) begin
          state_next = STATE_IDLE;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  assign rr_start_ready   = rst_n && (state_reg == STATE_IDLE);
  assign rr_done_valid    = rst_n && (state_reg == STATE_DONE);
  assign rr_done_slot     = slot_reg;
  assign rr_done_err      = err_reg;
  assign rr_done_all_zero = empty_reg && (err_reg == AXI_RESP_OKAY);
  assign rr_done_q_shift  = (err_reg == AXI_RESP_OKAY) ? shift_reg : {Q_SHIFT_W{1'b0}};

endmodule

`default_nettype wire
