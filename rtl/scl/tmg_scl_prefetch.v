// ---------------------------------------------------------------------------
// tmg_scl_prefetch.v : info entries of the next leaves
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_prefetch #(
    parameter integer LEVEL_W = 4,
    parameter integer FAST    = 32,
    parameter integer SLOT_W  = 34,
    parameter integer READS   = 4,
    parameter integer DATA_W  = 33,
    parameter integer RNTI_W  = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    scrambled,
    input  wire [    4*RNTI_W-1:0] rnti,
    // leaves from the planner
    input  wire                    leaf_valid,
    output wire                    leaf_ready,
    input  wire [             1:0] leaf_kind,
    input  wire [     LEVEL_W-1:0] leaf_level,
    input  wire [             8:0] leaf_start,
    input  wire [             7:0] leaf_base,
    input  wire [             5:0] leaf_count,
    input  wire                    leaf_last,
    // info table read port
    output wire [             7:0] info_rd_base,
    input  wire [READS*DATA_W-1:0] info_rd_data,
    // head leaf
    output wire                    head_valid,
    output wire                    head_filled,
    output wire [             1:0] head_kind,
    output wire [     LEVEL_W-1:0] head_level,
    output wire [             8:0] head_start,
    output wire [             7:0] head_base,
    output wire [             5:0] head_count,
    output wire                    head_last,
    output wire [ FAST*SLOT_W-1:0] head_entries,
    input  wire                    head_release
);

  localparam integer DESC_W = 2 + LEVEL_W + 9 + 8 + 6 + 1;
  localparam [4:0] SCRAMBLED_FROM = 5'd8;
  localparam [5:0] READS_STEP = READS[5:0];

  // ===========================================================================
  // Two-entry ring
  // ===========================================================================
  reg  [DESC_W-1:0] desc_reg          [0:1];
  reg  [       1:0] filled_reg;
  reg               read_pointer_reg;
  reg               write_pointer_reg;
  reg  [       1:0] used_reg;
  reg               filling_reg;
  reg  [       5:0] fill_index_reg;
  reg  [       5:0] fill_count_reg;
  reg  [       7:0] fill_address_reg;
  wire              take;
  wire              fill_done;

  assign leaf_ready = (used_reg != 2'd2) && !filling_reg;
  assign take       = leaf_valid && leaf_ready;
  assign fill_done  = filling_reg && (fill_index_reg + READS_STEP >= fill_count_reg);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      read_pointer_reg  <= 1'b0;
      write_pointer_reg <= 1'b0;
      used_reg          <= 2'd0;
      filling_reg       <= 1'b0;
      filled_reg        <= 2'b00;
    end else begin
      if (take) begin
        write_pointer_reg             <= !write_pointer_reg;
        filling_reg                   <= (leaf_count != 6'd0);
        filled_reg[write_pointer_reg] <= (leaf_count == 6'd0);
      end else if (fill_done) begin
        filling_reg                    <= 1'b0;
        filled_reg[!write_pointer_reg] <= 1'b1;
      end
      if (head_release) begin
        read_pointer_reg <= !read_pointer_reg;
      end
      used_reg <= used_reg + {1'b0, take} - {1'b0, head_release};
    end
  end

  always @(posedge clk) begin
    if (take) begin
      desc_reg[write_pointer_reg] <= {
        leaf_kind, leaf_level, leaf_start, leaf_base, leaf_count, leaf_last
      };
      fill_address_reg <= leaf_base;
      fill_count_reg <= leaf_count;
      fill_index_reg <= 6'd0;
    end else if (filling_reg) begin
      fill_address_reg <= fill_address_reg + {2'd0, READS_STEP};
      fill_index_reg   <= fill_index_reg + READS_STEP;
    end
  end

  // The read address keeps its own count to take an add off the table read
  assign info_rd_base = fill_address_reg;

  // ===========================================================================
  // Entry buffers
  // ===========================================================================
  // Each entry keeps IS_CRC, the parity bit index, the column and the RNTI
  // bits that scramble that parity bit.
  reg  [      SLOT_W-1:0] entry_mem       [0:2*FAST-1];
  wire [READS*SLOT_W-1:0] converted;
  wire [     READS*6-1:0] converted_index;
  genvar lane;
  genvar rnti_index;
  integer write;

  generate
    for (lane = 0; lane < READS; lane = lane + 1) begin : g_lane
      localparam [5:0] OFFSET = lane;
      wire [23:0] column;
      wire        is_crc;
      wire [ 4:0] parity;
      wire [ 3:0] rnti_bit;
      wire        scrambled_bit;
      wire [ 3:0] scramble;
      wire [ 5:0] index;

      assign column        = info_rd_data[lane*DATA_W+:24];
      assign is_crc        = info_rd_data[lane*DATA_W+32];
      assign parity        = info_rd_data[lane*DATA_W+24+:5];
      assign rnti_bit      = 4'd7 - parity[3:0];
      assign scrambled_bit = scrambled && is_crc && (parity >= SCRAMBLED_FROM);
      assign index         = fill_index_reg + OFFSET;

      // Parity bit t >= 8 carries RNTI bit 23 - t, which is bit 7 - t mod 16
      for (rnti_index = 0; rnti_index < 4; rnti_index = rnti_index + 1) begin : g_rnti
        wire [RNTI_W-1:0] value;
        assign value                = rnti[rnti_index*RNTI_W+:RNTI_W];
        assign scramble[rnti_index] = scrambled_bit && value[rnti_bit];
      end

      assign converted[lane*SLOT_W+:SLOT_W] = {is_crc, parity, column, scramble};
      assign converted_index[lane*6+:6]     = index;
    end
  endgenerate

  // Lanes past the 32nd entry of a leaf are dropped
  always @(posedge clk) begin
    if (filling_reg) begin
      for (write = 0; write < READS; write = write + 1) begin
        if (!converted_index[write*6+5]) begin
          entry_mem[{
            !write_pointer_reg, converted_index[write*6+:5]
          }] <= converted[write*SLOT_W+:SLOT_W];
        end
      end
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================
  wire [DESC_W-1:0] head;

  assign head        = desc_reg[read_pointer_reg];
  assign head_valid  = (used_reg != 2'd0);
  assign head_filled = filled_reg[read_pointer_reg];
  assign head_kind   = head[DESC_W-1-:2];
  assign head_level  = head[DESC_W-3-:LEVEL_W];
  assign head_start  = head[23:15];
  assign head_base   = head[14:7];
  assign head_count  = head[6:1];
  assign head_last   = head[0];
  generate
    for (lane = 0; lane < FAST; lane = lane + 1) begin : g_head
      localparam [4:0] ENTRY = lane;
      assign head_entries[lane*SLOT_W+:SLOT_W] = entry_mem[{read_pointer_reg, ENTRY}];
    end
  endgenerate

endmodule

`default_nettype wire
