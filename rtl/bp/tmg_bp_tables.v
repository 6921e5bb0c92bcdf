// ---------------------------------------------------------------------------
// tmg_bp_tables.v : active and next BP code table sets
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_tables (
    clk,
    rst_n,
    tbl_valid,
    tbl_sel,
    tbl_addr,
    tbl_data,
    next_free,
    swap,
    discard,
    frozen,
    columns,
    constant,
    tag_rd_group,
    tag_rd_data
);

  `include "tmg_defs.vh"

  localparam integer ROWS = NMAX_DEC / ROW_LLRS;
  localparam integer ROW_GROUPS = ROWS / TBL_LANES;
  localparam integer ROW_GROUP_W = LOG2N_MAX_DEC - 6;
  localparam integer ENTRY_GROUPS = INFO_MAX / TBL_LANES;
  localparam integer ENTRY_ADDR_W = 8;
  localparam integer ENTRY_TAG_W = 9;
  localparam integer GROUP_W = 6;

  input wire clk;
  input wire rst_n;
  // table writes into the next set
  input wire tbl_valid;
  input wire [TBL_SEL_W-1:0] tbl_sel;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  output wire next_free;
  // job accept swaps the sets
  input wire swap;
  // a cancelled job's tables are dropped from the next set
  input wire discard;
  // active set
  output wire [NMAX_DEC-1:0] frozen;
  output wire [INFO_MAX*CRC24_W-1:0] columns;
  output wire [CRC24_W-1:0] constant;
  input wire [GROUP_W-1:0] tag_rd_group;
  output wire [TBL_LANES*ENTRY_TAG_W-1:0] tag_rd_data;

  localparam [TBL_SEL_W-1:0] SEL_FROZEN = TBL_FROZEN[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_INFO = TBL_INFO[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_CONST = TBL_CONST[TBL_SEL_W-1:0];
  localparam [TBL_ADDR_W-1:0] ROW_GROUP_LIMIT = ROW_GROUPS[TBL_ADDR_W-1:0];
  localparam [TBL_ADDR_W-1:0] ENTRY_GROUP_LIMIT = ENTRY_GROUPS[TBL_ADDR_W-1:0];

  reg                               active_reg;
  reg                               next_written_reg;
  wire                              write_set;
  wire                              write_frozen;
  wire                              write_info;
  wire                              write_constant;
  wire [    TBL_LANES*ROW_LLRS-1:0] lane_row;
  wire [     TBL_LANES*CRC24_W-1:0] lane_column;
  wire [ TBL_LANES*ENTRY_TAG_W-1:0] lane_tag;
  wire [TBL_LANES*ENTRY_ADDR_W-1:0] lane_entry;
  wire [           ROW_GROUP_W-1:0] row_group;

  // ===========================================================================
  // Set control
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      next_written_reg <= 1'b0;
    end else begin
      if (swap) begin
        active_reg       <= !active_reg;
        next_written_reg <= 1'b0;
      end else if (discard) begin
        next_written_reg <= 1'b0;
      end else if (tbl_valid) begin
        next_written_reg <= 1'b1;
      end
    end
  end

  // No table write or job is taken while the engine is in reset
  assign next_free = rst_n && !next_written_reg;
  assign write_set = !active_reg;
  assign write_frozen = rst_n && tbl_valid && (tbl_sel == SEL_FROZEN)
                     && (tbl_addr < ROW_GROUP_LIMIT);
  assign write_info = rst_n && tbl_valid && (tbl_sel == SEL_INFO) && (tbl_addr < ENTRY_GROUP_LIMIT);
  assign write_constant = rst_n && tbl_valid && (tbl_sel == SEL_CONST);

  // ===========================================================================
  // Write lanes
  // ===========================================================================
  assign row_group = tbl_addr[ROW_GROUP_W-1:0];

  // A parity entry is stored with the unit column of its own parity bit, so
  // the checker's XOR of all entries gives the syndrome directly.
  genvar lane;

  generate
    for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin : g_lane
      localparam [1:0] LANE_BITS = lane;
      wire [TBL_ENTRY_W-1:0] word;
      wire [    CRC24_W-1:0] unit_column;
      wire                   is_crc;

      assign word = tbl_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W];
      assign is_crc = word[INFO_IS_CRC_BIT];
      assign unit_column = {{(CRC24_W - 1) {1'b0}}, 1'b1} << word[INFO_INDEX_LSB+:5];
      assign lane_row[lane*ROW_LLRS+:ROW_LLRS] = word[ROW_LLRS-1:0];
      assign lane_column[lane*CRC24_W+:CRC24_W] = is_crc ? unit_column :
          word[INFO_COL_LSB+:CRC24_W];
      assign lane_tag[lane*ENTRY_TAG_W+:ENTRY_TAG_W] = {is_crc, word[INFO_INDEX_LSB+:8]};
      assign lane_entry[lane*ENTRY_ADDR_W+:ENTRY_ADDR_W] = {tbl_addr[5:0], LANE_BITS};
    end
  endgenerate

  // ===========================================================================
  // Storage, one bank per set
  // ===========================================================================
  wire [             2*NMAX_DEC-1:0] frozen_set;
  wire [     2*INFO_MAX*CRC24_W-1:0] column_set;
  wire [              2*CRC24_W-1:0] constant_set;
  wire [2*TBL_LANES*ENTRY_TAG_W-1:0] tag_set;
  genvar set;
  genvar row;
  genvar entry;
  genvar read;

  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      reg     [   ROW_LLRS-1:0] frozen_mem   [    0:ROWS-1];
      reg     [    CRC24_W-1:0] column_mem   [0:INFO_MAX-1];
      reg     [ENTRY_TAG_W-1:0] tag_mem      [0:INFO_MAX-1];
      reg     [    CRC24_W-1:0] constant_reg;
      wire                      selected;
      integer                   write_lane;

      assign selected = (write_set == set);

      always @(posedge clk) begin
        for (write_lane = 0; write_lane < TBL_LANES; write_lane = write_lane + 1) begin
          if (selected && write_frozen) begin
            frozen_mem[{row_group, write_lane[1:0]}] <= lane_row[write_lane*ROW_LLRS+:ROW_LLRS];
          end
          if (selected && write_info) begin
            column_mem[lane_entry[write_lane*ENTRY_ADDR_W+:ENTRY_ADDR_W]] <=
                lane_column[write_lane*CRC24_W+:CRC24_W];
            tag_mem[lane_entry[write_lane*ENTRY_ADDR_W+:ENTRY_ADDR_W]] <=
                lane_tag[write_lane*ENTRY_TAG_W+:ENTRY_TAG_W];
          end
        end
        if (selected && write_constant) begin
          constant_reg <= tbl_data[CRC24_W-1:0];
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_frozen
        assign frozen_set[set*NMAX_DEC+row*ROW_LLRS+:ROW_LLRS] = frozen_mem[row];
      end
      for (entry = 0; entry < INFO_MAX; entry = entry + 1) begin : g_column
        assign column_set[(set*INFO_MAX+entry)*CRC24_W+:CRC24_W] = column_mem[entry];
      end
      assign constant_set[set*CRC24_W+:CRC24_W] = constant_reg;

      // Tag reads, groups past the table read as zero
      // The read is an AND-OR over the stored groups, so no index can pass
      // the end of the 164 entries, where a netlist would read any value.
      for (read = 0; read < TBL_LANES; read = read + 1) begin : g_read
        reg     [ENTRY_TAG_W-1:0] data;
        integer                   group;

        always @(*) begin
          data = {ENTRY_TAG_W{1'b0}};
          for (group = 0; group < ENTRY_GROUPS; group = group + 1) begin
            if (tag_rd_group == group[GROUP_W-1:0]) begin
              data = data | tag_mem[group*TBL_LANES+read];
            end
          end
        end

        assign tag_set[(set*TBL_LANES+read)*ENTRY_TAG_W+:ENTRY_TAG_W] = data;
      end
    end
  endgenerate

  // ===========================================================================
  // Active set outputs
  // ===========================================================================
  assign frozen = active_reg ? frozen_set[NMAX_DEC+:NMAX_DEC] : frozen_set[0+:NMAX_DEC];
  assign columns = active_reg ? column_set[INFO_MAX*CRC24_W+:INFO_MAX*CRC24_W] :
      column_set[0+:INFO_MAX*CRC24_W];
  assign constant = active_reg ? constant_set[CRC24_W+:CRC24_W] : constant_set[0+:CRC24_W];
  assign tag_rd_data = active_reg ? tag_set[TBL_LANES*ENTRY_TAG_W+:TBL_LANES*ENTRY_TAG_W] :
      tag_set[0+:TBL_LANES*ENTRY_TAG_W];

endmodule

`default_nettype wire
