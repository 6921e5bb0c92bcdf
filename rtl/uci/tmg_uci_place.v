// ---------------------------------------------------------------------------
// tmg_uci_place.v : UCI CRC attach and bit placement
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_uci_place (
    clk,
    rst_n,
    clear,
    pay_valid,
    pay_beat,
    pay_data,
    frozen_valid,
    frozen_group,
    frozen_data,
    start,
    two_blocks,
    filler,
    block_bits,
    crc_short,
    log2n,
    pc_valid,
    pc_positions,
    tables_ready,
    u_valid,
    u_take,
    u_bits,
    busy
);

  `include "tmg_defs.vh"

  localparam integer PAY_BEATS = 14;
  localparam integer PAY_WORDS = PAY_BEATS * 8 + 2;
  localparam integer PAY_W = PAY_WORDS * 16;
  localparam integer PAY_WORD_W = 7;
  localparam integer BEAT_W = 4;
  localparam integer WORD = 16;
  localparam integer WORD_COUNT_W = 6;
  localparam integer C_WORDS = 64;
  localparam integer C_WORD_W = 6;
  localparam integer BLOCK_BITS_W = 10;

  localparam integer ROW_INDEX_W = 6;
  localparam integer RANK_W = 4;
  localparam integer FILL_W = 6;
  localparam integer WINDOW_W = 32;
  localparam integer PC_MAX = 3;
  localparam integer POSITION_W = 10;
  localparam integer RESIDUES = 5;
  localparam integer CRC_MAX_W = 11;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SEGMENT = 3'd1;
  localparam [2:0] STATE_CRC = 3'd2;
  localparam [2:0] STATE_ATTACH = 3'd3;
  localparam [2:0] STATE_TABLES = 3'd4;
  localparam [2:0] STATE_PLACE = 3'd5;
  localparam [2:0] STATE_HOLD = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Payload beats
  input wire pay_valid;
  input wire [BEAT_W-1:0] pay_beat;
  input wire [AXI_DATA_W-1:0] pay_data;

  // Frozen groups of code construction
  input wire frozen_valid;
  input wire [TBL_ADDR_W-1:0] frozen_group;
  input wire [TBL_DATA_W-1:0] frozen_data;

  // Job
  input wire start;
  input wire two_blocks;
  input wire filler;
  input wire [BLOCK_BITS_W-1:0] block_bits;
  input wire crc_short;
  input wire [LOG2N_W-1:0] log2n;
  input wire pc_valid;
  input wire [PC_MAX*POSITION_W-1:0] pc_positions;
  input wire tables_ready;

  // Placed block
  output wire u_valid;
  input wire u_take;
  output wire [NMAX_ENC-1:0] u_bits;
  output wire busy;

  integer lane;
  integer index;

  // ===========================================================================
  // Payload and frozen mask
  // ===========================================================================
  // The payload is kept one word above bit 0, so a segment that starts with
  // the filler bit reads a zero below a_0.
  reg [PAY_W-1:0] payload_reg;
  reg [NMAX_ENC-1:0] frozen_reg;

  always @(posedge clk) begin
    if (clear) begin
      payload_reg[WORD-1:0] <= {WORD{1'b0}};
    end
    if (pay_valid) begin
      payload_reg[WORD+pay_beat*AXI_DATA_W+:AXI_DATA_W] <= pay_data;
    end
  end

  always @(posedge clk) begin
    if (frozen_valid) begin
      for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin
        frozen_reg[(frozen_group[3:0]*TBL_LANES+lane)*WORD+:WORD]
            <= frozen_data[lane*TBL_ENTRY_W+:WORD];
      end
    end
  end

  // ===========================================================================
  // Block sequence
  // ===========================================================================
  reg  [               2:0] state_reg;
  reg                       block_reg;
  reg                       two_blocks_reg;
  reg                       filler_reg;
  reg  [  BLOCK_BITS_W-1:0] block_bits_reg;
  reg                       crc_short_reg;
  reg  [   ROW_INDEX_W-1:0] row_last_reg;
  reg  [    PAY_WORD_W-1:0] source_word_reg;
  reg  [               3:0] source_shift_reg;
  reg  [WORD_COUNT_W+1-1:0] stream_word_reg;
  reg  [WORD_COUNT_W+1-1:0] stream_last_reg;
  reg                       stream_valid_reg;
  reg                       stream_last_flag_reg;
  reg  [               4:0] stream_count_reg;
  reg  [          WORD-1:0] stream_data_reg;
  reg  [WORD_COUNT_W+1-1:0] stream_index_reg;
  reg                       stream_first_reg;
  wire                      crc_out_valid;
  wire [              23:0] crc_out;

  reg  [   ROW_INDEX_W-1:0] issue_row_reg;
  reg                       issue_reg;
  reg                       place_drained;
  wire                      issue;
  wire                      stream_issue;
  wire [  BLOCK_BITS_W-1:0] segment_start;
  wire [BLOCK_BITS_W+1-1:0] start_bit;

  // Segment r starts at payload bit r H - filler, one word up
  assign segment_start = block_reg ? block_bits_reg : {BLOCK_BITS_W{1'b0}};
  assign start_bit = {1'b0, segment_start} + WORD[BLOCK_BITS_W:0] - {{BLOCK_BITS_W{1'b0}}, filler_reg};

  assign stream_issue = (state_reg == STATE_CRC) && (stream_word_reg != stream_last_reg);
  assign issue = (state_reg == STATE_PLACE) && issue_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      block_reg <= 1'b0;

      issue_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_SEGMENT;
            block_reg <= 1'b0;
          end
        end
        STATE_SEGMENT: begin
          state_reg <= STATE_CRC;
        end
        STATE_CRC: begin
          if (crc_out_valid) begin
            state_reg <= STATE_ATTACH;
          end
        end
        STATE_ATTACH: begin
          state_reg <= STATE_TABLES;
        end
        STATE_TABLES: begin
          if (tables_ready) begin
            state_reg <= STATE_PLACE;
            issue_reg <= 1'b1;
          end
        end
        STATE_PLACE: begin
          if (issue && (issue_row_reg == row_last_reg)) begin
            issue_reg <= 1'b0;
          end
          if (!issue_reg && place_drained) begin
            state_reg <= STATE_HOLD;
          end
        end
        STATE_HOLD: begin
          if (u_take) begin
            block_reg <= 1'b1;
            state_reg <= (two_blocks_reg && !block_reg) ? STATE_SEGMENT : STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      two_blocks_reg <= two_blocks;
      filler_reg     <= filler;
      block_bits_reg <= block_bits;
      crc_short_reg  <= crc_short;
      row_last_reg   <= ({{(ROW_INDEX_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd4)) - 1'b1;
    end
  end

  assign u_valid = (state_reg == STATE_HOLD);
  assign busy = (state_reg != STATE_IDLE);

  // ===========================================================================
  // Segment stream
  // ===========================================================================
  // Each cycle reads 16 segment bits from two payload words and a funnel
  // shift. The stream feeds the CRC and the block register c.
  wire [          BLOCK_BITS_W:0] block_words;
  wire [                     3:0] block_tail;
  reg  [                WORD-1:0] stream_word;
  reg  [              2*WORD-1:0] stream_pair;

  wire [          PAY_WORD_W-1:0] read_word;
  wire [          PAY_WORD_W-1:0] read_next;
  wire [(1<<PAY_WORD_W)*WORD-1:0] payload_wide;
  assign block_words = {1'b0, block_bits_reg} + {{(BLOCK_BITS_W - 3) {1'b0}}, 4'd15};
  assign block_tail = block_bits_reg[3:0];
  assign read_next = read_word + 1'b1;

  // Words past the payload read as zero. Only bits past the segment can come
  // from there, and the read stays defined in the netlist.
  assign payload_wide = {{((1 << PAY_WORD_W) * WORD - PAY_W) {1'b0}}, payload_reg};
  assign read_word = source_word_reg + {{(PAY_WORD_W - WORD_COUNT_W - 1) {1'b0}}, stream_word_reg};

  always @(*) begin
    stream_pair = {payload_wide[read_next*WORD+:WORD], payload_wide[read_word*WORD+:WORD]}
        >> source_shift_reg;
    stream_word = stream_pair[WORD-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stream_valid_reg <= 1'b0;
    end else begin
      stream_valid_reg <= stream_issue;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_SEGMENT) begin
      stream_word_reg <= {(WORD_COUNT_W + 1) {1'b0}};
    end else if (stream_issue) begin
      stream_word_reg <= stream_word_reg + 1'b1;
    end
    if (state_reg == STATE_SEGMENT) begin
      source_word_reg  <= start_bit[BLOCK_BITS_W:4];
      source_shift_reg <= start_bit[3:0];
      stream_last_reg  <= block_words[BLOCK_BITS_W:4];
    end
    stream_index_reg <= stream_word_reg;
    stream_first_reg <= (stream_word_reg == {(WORD_COUNT_W + 1) {1'b0}});
    stream_data_reg <= stream_word;
    stream_last_flag_reg <= (stream_word_reg + 1'b1 == stream_last_reg);
    stream_count_reg     <= ((stream_word_reg + 1'b1 == stream_last_reg) && (block_tail != 4'd0))
        ? {1'b0, block_tail} : 5'd16;
  end

  tmg_crc_calc #(
      .DATA_W (WORD),
      .LATENCY(CRC_CALC_LATENCY)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_valid_reg),
      .in_start (stream_first_reg),
      .in_ones  (1'b0),
      .in_poly  (crc_short_reg ? CRC_POLY_6 : CRC_POLY_11),
      .in_data  (stream_data_reg),
      .in_count (stream_count_reg),
      .in_last  (stream_last_flag_reg),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // ===========================================================================
  // Block register c
  // ===========================================================================
  // The CRC bits p_0 first follow the segment at bit H, in at most two words.
  reg  [C_WORDS*WORD-1:0] c_reg;
  wire [        WORD-1:0] stream_mask;
  wire [      2*WORD-1:0] crc_shifted;
  wire [    C_WORD_W-1:0] crc_word;
  wire [    C_WORD_W-1:0] crc_word_next;
  assign stream_mask = (stream_count_reg == 5'd16) ? {WORD{1'b1}}
      : ~({WORD{1'b1}} << stream_count_reg[3:0]);
  assign crc_shifted = {{(2 * WORD - CRC_MAX_W) {1'b0}}, crc_out[CRC_MAX_W-1:0]} << block_tail;
  assign crc_word = block_bits_reg[BLOCK_BITS_W-1:4];
  assign crc_word_next = crc_word + 1'b1;
  always @(posedge clk) begin
    if (stream_valid_reg) begin
      c_reg[stream_index_reg*WORD+:WORD] <= stream_data_reg & stream_mask;
    end
    if (state_reg == STATE_ATTACH) begin
      c_reg[crc_word*WORD+:WORD] <= crc_shifted[WORD-1:0]
          | ((block_tail == 4'd0) ? {WORD{1'b0}} : c_reg[crc_word*WORD+:WORD]);
      if (crc_word != C_WORDS[C_WORD_W-1:0] - 1'b1) begin
        c_reg[crc_word_next*WORD+:WORD] <= crc_shifted[2*WORD-1:WORD];
      end
    end
  end

  // ===========================================================================
  // Placement, stage 1: row masks
  // ===========================================================================
  reg                       mask_valid_reg;
  reg     [ROW_INDEX_W-1:0] mask_row_reg;
  reg     [       WORD-1:0] mask_data_reg;
  reg     [       WORD-1:0] mask_pc_reg;
  reg     [WORD*RANK_W-1:0] mask_rank_reg;
  reg     [            4:0] mask_count_reg;
  reg     [       WORD-1:0] row_pc;
  reg     [       WORD-1:0] row_data;
  reg     [WORD*RANK_W-1:0] row_rank;
  reg     [            4:0] row_count;
  reg     [     WORD*5-1:0] prefix;
  reg     [     WORD*5-1:0] prefix_step;
  integer                   span;


  always @(*) begin
    row_pc = {WORD{1'b0}};
    for (index = 0; index < PC_MAX; index = index + 1) begin
      if (pc_valid && (pc_positions[index*POSITION_W+4+:ROW_INDEX_W] == issue_row_reg)) begin
        row_pc = row_pc | ({{(WORD - 1) {1'b0}}, 1'b1} << pc_positions[index*POSITION_W+:4]);
      end
    end
    row_data = ~frozen_reg[issue_row_reg*WORD+:WORD] & ~row_pc;

    // Inclusive prefix counts in four doubling steps
    for (lane = 0; lane < WORD; lane = lane + 1) begin
      prefix[lane*5+:5] = {4'd0, row_data[lane]};
    end
    for (span = 1; span < WORD; span = span * 2) begin
      prefix_step = prefix;
      for (lane = span; lane < WORD; lane = lane + 1) begin
        prefix_step[lane*5+:5] = prefix[lane*5+:5] + prefix[(lane-span)*5+:5];
      end
      prefix = prefix_step;
    end
    for (lane = 0; lane < WORD; lane = lane + 1) begin
      row_rank[lane*RANK_W+:RANK_W] = prefix[lane*5+:RANK_W] - {3'd0, row_data[lane]};
    end
    row_count = prefix[(WORD-1)*5+:5];
  end

  always @(posedge clk) begin
    if (state_reg == STATE_TABLES) begin
      issue_row_reg <= {ROW_INDEX_W{1'b0}};
    end else if (issue) begin
      issue_row_reg <= issue_row_reg + 1'b1;
    end
    mask_row_reg   <= issue_row_reg;
    mask_data_reg  <= row_data;
    mask_pc_reg    <= row_pc;
    mask_rank_reg  <= row_rank;
    mask_count_reg <= row_count;
  end

  // ===========================================================================
  // Placement, stage 2: data bits from the window
  // ===========================================================================
  // The window holds 16 to 32 unread bits of c before each row, so a row
  // that takes 16 bits never runs it dry.
  reg                   spread_valid_reg;
  reg [ROW_INDEX_W-1:0] spread_row_reg;
  reg [       WORD-1:0] spread_data_reg;
  reg [       WORD-1:0] spread_pc_reg;
  reg [   WINDOW_W-1:0] window_reg;
  reg [     FILL_W-1:0] fill_reg;
  reg [   C_WORD_W-1:0] next_word_reg;
  reg [       WORD-1:0] spread;
  reg [   WINDOW_W-1:0] window_left;
  reg [     FILL_W-1:0] fill_left;

  always @(*) begin
    for (lane = 0; lane < WORD; lane = lane + 1) begin
      spread[lane] = mask_data_reg[lane] && window_reg[{1'b0, mask_rank_reg[lane*RANK_W+:RANK_W]}];
    end
    window_left = window_reg >> mask_count_reg;
    fill_left   = fill_reg - {1'b0, mask_count_reg};
  end

  always @(posedge clk) begin
    if (state_reg == STATE_TABLES) begin
      window_reg    <= c_reg[0+:WINDOW_W];
      fill_reg      <= WINDOW_W[FILL_W-1:0];
      next_word_reg <= 6'd2;
    end else if (mask_valid_reg) begin
      if (fill_left < WORD[FILL_W-1:0]) begin
        window_reg <= window_left | ({{WORD{1'b0}}, c_reg[next_word_reg*WORD+:WORD]} << fill_left);
        fill_reg <= fill_left + WORD[FILL_W-1:0];
        next_word_reg <= next_word_reg + 1'b1;
      end else begin
        window_reg <= window_left;
        fill_reg   <= fill_left;
      end
    end
    spread_row_reg  <= mask_row_reg;
    spread_data_reg <= spread;
    spread_pc_reg   <= mask_pc_reg;
  end

  // ===========================================================================
  // Placement, stage 3: PC bits and row write
  // ===========================================================================
  // A PC bit is the XOR of the earlier data bits whose position has the same
  // residue modulo 5. The register is kept relative to the row, entry k for
  // residue (r + k) mod 5 in row r, so lane i always reads entry i mod 5. It
  // rotates by one per row, because 16 = 1 mod 5.
  reg [RESIDUES-1:0] residue_reg;
  reg [NMAX_ENC-1:0] u_reg;
  reg [    WORD-1:0] pc_value;
  reg [RESIDUES-1:0] row_sum;
  reg                parity;

  always @(*) begin
    row_sum = residue_reg;
    for (lane = 0; lane < WORD; lane = lane + 1) begin
      parity = residue_reg[lane%RESIDUES];
      for (index = lane % RESIDUES; index < lane; index = index + RESIDUES) begin
        parity = parity ^ spread_data_reg[index];
      end
      pc_value[lane] = parity;
      row_sum[lane%RESIDUES] = row_sum[lane%RESIDUES] ^ spread_data_reg[lane];
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_TABLES) begin
      residue_reg <= {RESIDUES{1'b0}};
      u_reg       <= {NMAX_ENC{1'b0}};
    end else if (spread_valid_reg) begin
      residue_reg <= {row_sum[0], row_sum[RESIDUES-1:1]};
      u_reg[spread_row_reg*WORD+:WORD] <= spread_data_reg | (spread_pc_reg & pc_value);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mask_valid_reg   <= 1'b0;
      spread_valid_reg <= 1'b0;
    end else begin
      mask_valid_reg   <= issue;
      spread_valid_reg <= mask_valid_reg;
    end
  end

  always @(*) begin
    place_drained = !mask_valid_reg && !spread_valid_reg;
  end

  assign u_bits = u_reg;

  // Unused table bits
  wire unused_inputs = &{
    1'b0, frozen_group[TBL_ADDR_W-1:4], crc_out[23:CRC_MAX_W], block_words[3:0], stream_pair[2*WORD-1:WORD]
  };
endmodule

`default_nettype wire
