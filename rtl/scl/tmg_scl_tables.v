// ---------------------------------------------------------------------------
// tmg_scl_tables.v : active and next code table sets
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_tables (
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
    constant,
    info_rd_address,
    info_rd_data,
    inverse_payload,
    inverse_parity
);

  `include "tmg_defs.vh"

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
  output wire [CRC24_W-1:0] constant;
  input wire [4*9-1:0] info_rd_address;
  output wire [4*TBL_ENTRY_W-1:0] info_rd_data;
  output wire [A_MAX*8-1:0] inverse_payload;
  output wire [CRC24_W*8-1:0] inverse_parity;


  localparam integer ROWS = NMAX_DEC / 16;
  localparam integer ROW_INDEX_W = $clog2(ROWS);
  localparam integer READS = 4;
  localparam integer ROW_GROUPS = ROWS / TBL_LANES;
  localparam integer ENTRY_GROUPS = (INFO_MAX + TBL_LANES - 1) / TBL_LANES;
  localparam integer ENTRY_ADDR_W = 8;
  localparam [TBL_SEL_W-1:0] SEL_FROZEN = TBL_FROZEN[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_INFO = TBL_INFO[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_CONST = TBL_CONST[TBL_SEL_W-1:0];
  localparam [TBL_ADDR_W-1:0] ROW_GROUP_LIMIT = ROW_GROUPS[TBL_ADDR_W-1:0];
  localparam [TBL_ADDR_W-1:0] ENTRY_GROUP_LIMIT = ENTRY_GROUPS[TBL_ADDR_W-1:0];
  localparam [8:0] READ_LIMIT = INFO_MAX[8:0];

  reg                               active_reg;
  reg                               next_written_reg;
  wire                              write_set;
  wire                              write_frozen;
  wire                              write_info;
  wire                              write_constant;
  wire [    TBL_LANES*ROW_LLRS-1:0] lane_row;
  wire [     TBL_LANES*CRC24_W-1:0] lane_column;
  wire [           TBL_LANES*8-1:0] lane_index;
  wire [             TBL_LANES-1:0] lane_is_crc;
  wire [TBL_LANES*ENTRY_ADDR_W-1:0] lane_entry;

  // ===========================================================================
  // Set control
  // ===========================================================================
  // next_free is registered from the next state of the written flag, so it
  // changes in the same cycle as the flag and no input reaches the port. It
  // is held low in reset and in the first cycle after it.
  reg  next_free_reg;
  reg  next_written_next;

  always @(*) begin
    next_written_next = next_written_reg;
    if (swap || discard) begin
      next_written_next = 1'b0;
    end else if (tbl_valid) begin
      next_written_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      next_written_reg <= 1'b0;
      next_free_reg    <= 1'b0;
    end else begin
      next_written_reg <= next_written_next;
      next_free_reg    <= !next_written_next;
      if (swap) begin
        active_reg <= !active_reg;
      end
    end
  end

  assign next_free = next_free_reg;
  assign write_set = !active_reg;
  assign write_frozen = rst_n && tbl_valid && (tbl_sel == SEL_FROZEN)
                     && (tbl_addr < ROW_GROUP_LIMIT);
  assign write_info = rst_n && tbl_valid && (tbl_sel == SEL_INFO) && (tbl_addr < ENTRY_GROUP_LIMIT);
  assign write_constant = rst_n && tbl_valid && (tbl_sel == SEL_CONST);

  // ===========================================================================
  // Write lanes
  // ===========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin : g_lane
      localparam [1:0] LANE_BITS = lane;
      wire [TBL_ENTRY_W-1:0] word;
      assign word = tbl_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W];
      assign lane_row[lane*ROW_LLRS+:ROW_LLRS] = word[ROW_LLRS-1:0];
      assign lane_column[lane*CRC24_W+:CRC24_W] = word[INFO_COL_LSB+:CRC24_W];
      assign lane_index[lane*8+:8] = word[INFO_INDEX_LSB+:8];
      assign lane_is_crc[lane] = word[INFO_IS_CRC_BIT];
      assign lane_entry[lane*ENTRY_ADDR_W+:ENTRY_ADDR_W] = {tbl_addr[5:0], LANE_BITS};
    end
  endgenerate

  // ===========================================================================
  // Storage, one bank per set
  // ===========================================================================
  // The inverse maps keep, for each payload and parity bit, the lowest entry
  // that names it since the set was freed. Lanes past K of the last info group
  // may name any bit, and their entries are always above the real one, so
  // they never displace it and the order of the writes stays free.
  wire [         2*NMAX_DEC-1:0] frozen_set;
  wire [          2*CRC24_W-1:0] constant_set;
  wire [2*READS*TBL_ENTRY_W-1:0] info_set;
  wire [          2*A_MAX*8-1:0] inverse_payload_set;
  wire [        2*CRC24_W*8-1:0] inverse_parity_set;
  genvar set;
  genvar row;
  genvar bit_index;
  genvar read;

  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      reg     [ROW_LLRS-1:0] frozen_mem   [    0:ROWS-1];
      reg     [ CRC24_W-1:0] column_mem   [0:INFO_MAX-1];
      reg     [         8:0] tag_mem      [0:INFO_MAX-1];
      reg     [ CRC24_W-1:0] constant_reg;
      wire                   selected;
      wire                   freed;
      integer                write_lane;

      assign selected = (write_set == set);
      assign freed = (swap && (active_reg == set)) || (discard && (write_set == set));

      always @(posedge clk) begin
        for (write_lane = 0; write_lane < TBL_LANES; write_lane = write_lane + 1) begin
          if (selected && write_frozen) begin
            frozen_mem[{
              tbl_addr[ROW_INDEX_W-3:0], write_lane[1:0]
            }] <= lane_row[write_lane*ROW_LLRS+:ROW_LLRS];
          end
          if (selected && write_info) begin
            column_mem[lane_entry[write_lane*ENTRY_ADDR_W+:ENTRY_ADDR_W]] <=
                lane_column[write_lane*CRC24_W+:CRC24_W];
            tag_mem[lane_entry[write_lane*ENTRY_ADDR_W+:ENTRY_ADDR_W]] <= {
              lane_is_crc[write_lane], lane_index[write_lane*8+:8]
            };
          end
        end
        if (selected && write_constant) begin
          constant_reg <= tbl_data[CRC24_W-1:0];
        end
      end

      // Inverse maps, lowest lane first within a write
      for (bit_index = 0; bit_index < A_MAX + CRC24_W; bit_index = bit_index + 1) begin : g_inverse
        localparam [0:0] IS_PARITY = bit_index >= A_MAX;
        localparam integer NUMBER = IS_PARITY ? bit_index - A_MAX : bit_index;
        reg     [ENTRY_ADDR_W-1:0] entry_reg;
        reg                        seen_reg;
        reg     [ENTRY_ADDR_W-1:0] candidate;
        reg                        hit;
        integer                    pick;

        always @(*) begin
          hit       = 1'b0;
          candidate = {ENTRY_ADDR_W{1'b0}};
          for (pick = TBL_LANES - 1; pick >= 0; pick = pick - 1) begin
            if ((lane_is_crc[pick] == IS_PARITY) && (lane_index[pick*8+:8] == NUMBER[7:0])) begin
              hit       = 1'b1;
              candidate = lane_entry[pick*ENTRY_ADDR_W+:ENTRY_ADDR_W];
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n || freed) begin
            seen_reg <= 1'b0;
          end else if (selected && write_info && hit) begin
            seen_reg <= 1'b1;
          end
        end

        always @(posedge clk) begin
          if (selected && write_info && hit && (!seen_reg || (candidate < entry_reg))) begin
            entry_reg <= candidate;
          end
        end

        if (IS_PARITY) begin : g_parity
          assign inverse_parity_set[(set*CRC24_W+NUMBER)*8+:8] = entry_reg;
        end else begin : g_payload
          assign inverse_payload_set[(set*A_MAX+NUMBER)*8+:8] = entry_reg;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_frozen
        assign frozen_set[set*NMAX_DEC+row*ROW_LLRS+:ROW_LLRS] = frozen_mem[row];
      end
      assign constant_set[set*CRC24_W+:CRC24_W] = constant_reg;

      // Read lanes, entries past the table read as zero
      for (read = 0; read < READS; read = read + 1) begin : g_read
        wire [8:0] address;
        assign address = info_rd_address[read*9+:9];
        assign info_set[(set*READS+read)*TBL_ENTRY_W+:TBL_ENTRY_W] = (address < READ_LIMIT) ?
            {tag_mem[address[7:0]], column_mem[address[7:0]]} : {TBL_ENTRY_W{1'b0}};
      end
    end
  endgenerate

  // ===========================================================================
  // Active set outputs
  // ===========================================================================
  // The frozen set is registered after the set select, because the planner
  // decides a leaf from it in one cycle. The planner starts a cycle after
  // the swap, when the register already holds the new set.
  reg [NMAX_DEC-1:0] frozen_reg;

  always @(posedge clk) begin
    frozen_reg <= active_reg ? frozen_set[NMAX_DEC+:NMAX_DEC] : frozen_set[0+:NMAX_DEC];
  end

  // The entry reads take the set from a copy of the select that follows it
  // by one cycle, as the frozen set does. The copy drives the read lanes
  // alone, which keeps the fan-out of the select off the read path. Entries
  // are first read after the planner has started.
  reg read_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_set_reg <= 1'b0;
    end else begin
      read_set_reg <= active_reg;
    end
  end

  assign frozen = frozen_reg;
  assign constant = active_reg ? constant_set[CRC24_W+:CRC24_W] : constant_set[0+:CRC24_W];
  assign info_rd_data    = read_set_reg ? info_set[READS*TBL_ENTRY_W+:READS*TBL_ENTRY_W] :
      info_set[0+:READS*TBL_ENTRY_W];
  assign inverse_payload = active_reg ? inverse_payload_set[A_MAX*8+:A_MAX*8] :
      inverse_payload_set[0+:A_MAX*8];
  assign inverse_parity  = active_reg ? inverse_parity_set[CRC24_W*8+:CRC24_W*8] :
      inverse_parity_set[0+:CRC24_W*8];

endmodule

`default_nettype wire
