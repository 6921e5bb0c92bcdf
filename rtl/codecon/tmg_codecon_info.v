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
    entry_index,
    entry_data
);

  `include "tmg_defs.vh"

  localparam integer LANES = 8;
  localparam integer LANE_W = 3;
  localparam integer VALUE_W = 8;
  localparam integer GROUP_W = 5;
  localparam integer PAYLOAD_MAX = INFO_MAX - CRC24_W;
  localparam [K_W-1:0] PATTERN_LENGTH = INFO_MAX[K_W-1:0];
  localparam [VALUE_W-1:0] PAYLOAD_LIMIT = PAYLOAD_MAX[VALUE_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [K_W-1:0] start_k;

  output wire done;
  output wire entry_valid;
  output wire [TBL_ADDR_W-1:0] entry_index;
  output wire [TBL_DATA_W-1:0] entry_data;

  integer                     lane;

  // ===========================================================================
  // Pattern groups
  // ===========================================================================
  // Entry j of the table is the j-th pattern value v >= 164 - K, so the
  // pattern is walked in groups of 8 and the kept lanes are emitted one per
  // cycle. A group without a kept lane still costs one cycle.
  reg     [          K_W-1:0] offset_reg;
  reg     [          K_W-1:0] count_reg;
  reg     [          K_W-1:0] k_reg;
  reg                         active_reg;
  reg     [      GROUP_W-1:0] group_reg;
  reg     [        LANES-1:0] pending_reg;
  reg     [LANES*VALUE_W-1:0] values_reg;
  wire    [LANES*VALUE_W-1:0] group_data;
  wire    [        LANES-1:0] group_valid;
  reg     [        LANES-1:0] group_kept;
  wire    [        LANES-1:0] lowest;
  wire    [        LANES-1:0] pending_left;
  reg     [       LANE_W-1:0] lowest_lane;
  wire                        emit;
  wire                        last_emit;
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

  assign lowest = pending_reg & (~pending_reg + 1'b1);
  assign pending_left = pending_reg & ~lowest;

  always @(*) begin
    lowest_lane = {LANE_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (lowest[lane]) begin
        lowest_lane = lane[LANE_W-1:0];
      end
    end
  end

  assign emit = active_reg && (pending_reg != {LANES{1'b0}});
  assign last_emit = emit && (count_reg + 1'b1 == k_reg);
  assign load = active_reg && !last_emit && (pending_left == {LANES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= 1'b0;
      pending_reg <= {LANES{1'b0}};
    end else if (start) begin
      active_reg  <= 1'b1;
      pending_reg <= {LANES{1'b0}};
    end else if (last_emit) begin
      active_reg  <= 1'b0;
      pending_reg <= {LANES{1'b0}};
    end else if (load) begin
      pending_reg <= group_kept;
    end else if (emit) begin
      pending_reg <= pending_left;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      offset_reg <= PATTERN_LENGTH - start_k;
      k_reg      <= start_k;
      group_reg  <= {GROUP_W{1'b0}};
    end else if (load) begin
      values_reg <= group_data;
      group_reg  <= group_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Emitted entry
  // ===========================================================================
  reg                   emit_valid_reg;
  reg  [   VALUE_W-1:0] emit_value_reg;
  reg  [TBL_ADDR_W-1:0] emit_index_reg;
  reg                   done_reg;
  wire [   CRC24_W-1:0] column;
  wire                  is_crc;
  wire [   VALUE_W-1:0] bit_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_valid_reg <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      emit_valid_reg <= emit;
      if (start) begin
        done_reg <= 1'b0;
      end else if (!active_reg && !emit_valid_reg) begin
        done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      count_reg <= {K_W{1'b0}};
    end else if (emit) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      emit_value_reg <= values_reg[lowest_lane*VALUE_W+:VALUE_W];
      emit_index_reg <= count_reg[TBL_ADDR_W-1:0];
    end
  end

  tmg_column_rom u_column_rom (
      .value (emit_value_reg),
      .column(column)
  );

  // Values from 140 up are the parity bits, whatever K is
  assign is_crc = emit_value_reg >= PAYLOAD_LIMIT;
  assign bit_index = is_crc ? emit_value_reg - PAYLOAD_LIMIT : emit_value_reg - offset_reg[VALUE_W-1:0];

  assign done = done_reg;
  assign entry_valid = emit_valid_reg;
  assign entry_index = emit_index_reg;
  assign entry_data = {is_crc, bit_index, is_crc ? {CRC24_W{1'b0}} : column};

endmodule

`default_nettype wire
