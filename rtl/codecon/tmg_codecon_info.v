// ---------------------------------------------------------------------------
// tmg_codecon_info.v : info-table entries of the DL interleaver
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_codecon_info (
    clk,
    rst_n,
    start,
    start_k,
    done,
    entry_valid,
    entry_group,
    entry_data
);

  `include "tmg_defs.vh"

  localparam integer LANES = 8;
  localparam integer VALUE_W = 8;
  localparam integer GROUP_W = 5;
  localparam integer RANK_W = 4;
  localparam integer BUFFER_SLOTS = TBL_LANES + LANES;
  localparam integer FILL_W = 4;
  localparam integer LAST_GROUP = (INFO_MAX + LANES - 1) / LANES - 1;
  localparam integer PAYLOAD_MAX = INFO_MAX - CRC24_W;
  localparam [K_W-1:0] PATTERN_LENGTH = INFO_MAX[K_W-1:0];
  localparam [VALUE_W-1:0] PAYLOAD_LIMIT = PAYLOAD_MAX[VALUE_W-1:0];
  localparam [GROUP_W-1:0] GROUP_END = LAST_GROUP[GROUP_W-1:0];
  localparam [FILL_W-1:0] WORD_FILL = TBL_LANES[FILL_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [K_W-1:0] start_k;

  output wire done;
  output wire entry_valid;
  output wire [TBL_ADDR_W-1:0] entry_group;
  output wire [TBL_DATA_W-1:0] entry_data;

  integer                     lane;
  integer                     slot;

  // ===========================================================================
  // Pattern walk
  // ===========================================================================
  // Entry j of the table is the j-th pattern value v >= 164 - K. The pattern
  // is read 8 values a cycle, and the kept values are packed four to a
  // table word through a small buffer.
  reg     [          K_W-1:0] offset_reg;
  reg                         walking_reg;
  reg     [      GROUP_W-1:0] group_reg;
  reg                         held_valid_reg;
  reg     [LANES*VALUE_W-1:0] held_values_reg;
  reg     [        LANES-1:0] held_kept_reg;
  wire    [LANES*VALUE_W-1:0] group_data;
  wire    [        LANES-1:0] group_valid;
  reg     [        LANES-1:0] group_kept;
  wire                        held_take;
  wire                        load;

  tmg_ilv_rom u_ilv_rom (
      .group      (group_reg),
      .group_data (group_data),
      .group_valid(group_valid)
  );

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      group_kept[lane] = group_valid[lane]
          && ({{(K_W - VALUE_W) {1'b0}}, group_data[lane*VALUE_W+:VALUE_W]} >= offset_reg);
    end
  end

  assign load = walking_reg && (!held_valid_reg || held_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      walking_reg    <= 1'b0;
      held_valid_reg <= 1'b0;
    end else if (start) begin
      walking_reg    <= 1'b1;
      held_valid_reg <= 1'b0;
    end else begin
      if (load && (group_reg == GROUP_END)) begin
        walking_reg <= 1'b0;
      end
      if (load) begin
        held_valid_reg <= 1'b1;
      end else if (held_take) begin
        held_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      offset_reg <= PATTERN_LENGTH - start_k;
      group_reg  <= {GROUP_W{1'b0}};
    end else if (load) begin
      group_reg <= group_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      held_values_reg <= group_data;
      held_kept_reg   <= group_kept;
    end
  end

  // ===========================================================================
  // Packing buffer
  // ===========================================================================
  // The buffer takes a group only when at most four values are left after
  // this cycle's word, so twelve slots never overflow.
  reg  [BUFFER_SLOTS*VALUE_W-1:0] buffer_reg;
  reg  [              FILL_W-1:0] fill_reg;
  reg  [        LANES*RANK_W-1:0] rank;
  reg  [              RANK_W-1:0] kept_count;
  reg  [BUFFER_SLOTS*VALUE_W-1:0] compacted;
  reg  [BUFFER_SLOTS*VALUE_W-1:0] shifted;
  reg  [BUFFER_SLOTS*VALUE_W-1:0] inserted;
  reg  [BUFFER_SLOTS*VALUE_W-1:0] buffer_next;
  wire                            flush;
  wire                            emit;
  wire [              FILL_W-1:0] emit_count;
  wire [              FILL_W-1:0] fill_after;

  assign flush = !walking_reg && !held_valid_reg;
  assign emit = (fill_reg >= WORD_FILL) || (flush && (fill_reg != {FILL_W{1'b0}}));
  assign emit_count = !emit ? {FILL_W{1'b0}} : (fill_reg >= WORD_FILL) ? WORD_FILL : fill_reg;
  assign fill_after = fill_reg - emit_count;
  assign held_take = held_valid_reg && (fill_after <= WORD_FILL);

  // Kept lanes compacted to the bottom, in lane order
  always @(*) begin
    kept_count = {RANK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank[lane*RANK_W+:RANK_W] = kept_count;
      kept_count = kept_count + {{(RANK_W - 1) {1'b0}}, held_kept_reg[lane]};
    end
    compacted = {(BUFFER_SLOTS * VALUE_W) {1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (held_kept_reg[lane] && (rank[lane*RANK_W+:RANK_W] == slot[RANK_W-1:0])) begin
          compacted[slot*VALUE_W+:VALUE_W] = held_values_reg[lane*VALUE_W+:VALUE_W];
        end
      end
    end
  end

  always @(*) begin
    shifted  = emit ? (buffer_reg >> (TBL_LANES * VALUE_W)) : buffer_reg;
    inserted = compacted << (fill_after * VALUE_W);
    for (slot = 0; slot < BUFFER_SLOTS; slot = slot + 1) begin
      buffer_next[slot*VALUE_W+:VALUE_W] = (slot < fill_after) ?
          shifted[slot*VALUE_W+:VALUE_W] : inserted[slot*VALUE_W+:VALUE_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      fill_reg <= {FILL_W{1'b0}};
    end else begin
      fill_reg <= fill_after + (held_take ? kept_count : {RANK_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (held_take) begin
      buffer_reg <= buffer_next;
    end else if (emit) begin
      buffer_reg <= shifted;
    end
  end

  // ===========================================================================
  // Emitted word
  // ===========================================================================
  reg                         emit_valid_reg;
  reg [TBL_LANES*VALUE_W-1:0] emit_values_reg;
  reg [        TBL_LANES-1:0] emit_lanes_reg;
  reg [       TBL_ADDR_W-1:0] emit_group_reg;
  reg [       TBL_ADDR_W-1:0] word_count_reg;
  reg                         active_reg;
  reg                         done_reg;
  reg [        TBL_LANES-1:0] lanes_used;

  always @(*) begin
    for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin
      lanes_used[lane] = emit_count > lane[FILL_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_valid_reg <= 1'b0;
      active_reg     <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      emit_valid_reg <= emit;
      if (start) begin
        active_reg <= 1'b1;
        done_reg   <= 1'b0;
      end else if (active_reg && flush && (fill_reg == {FILL_W{1'b0}}) && !emit_valid_reg) begin
        active_reg <= 1'b0;
        done_reg   <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      word_count_reg <= {TBL_ADDR_W{1'b0}};
    end else if (emit) begin
      word_count_reg <= word_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      emit_values_reg <= buffer_reg[0+:TBL_LANES*VALUE_W];
      emit_lanes_reg  <= lanes_used;
      emit_group_reg  <= word_count_reg;
    end
  end

  // ===========================================================================
  // Entry fields
  // ===========================================================================
  genvar out;
  generate
    for (out = 0; out < TBL_LANES; out = out + 1) begin : g_entry
      wire [VALUE_W-1:0] value;
      wire [CRC24_W-1:0] column;
      wire               is_crc;
      wire [VALUE_W-1:0] bit_index;

      assign value = emit_values_reg[out*VALUE_W+:VALUE_W];

      tmg_column_rom u_column_rom (
          .value (value),
          .column(column)
      );

      // Values from 140 up are the parity bits, whatever K is
      assign is_crc = value >= PAYLOAD_LIMIT;
      assign bit_index = is_crc ? value - PAYLOAD_LIMIT : value - offset_reg[VALUE_W-1:0];

      // Lanes past K are driven as zero
      assign entry_data[out*TBL_ENTRY_W+:TBL_ENTRY_W] = !emit_lanes_reg[out] ?
          {TBL_ENTRY_W{1'b0}} : {is_crc, bit_index, is_crc ? {CRC24_W{1'b0}} : column};
    end
  endgenerate

  assign done = done_reg;
  assign entry_valid = emit_valid_reg;
  assign entry_group = emit_group_reg;

endmodule

`default_nettype wire
