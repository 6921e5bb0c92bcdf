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
    output wire [     READS*9-1:0] info_rd_address,
    input  wire [READS*DATA_W-1:0] info_rd_data,
    // head leaf
    output wire                    head_valid,
    output wire                    head_filled,
    output wire [             1:0] head_kind,
    output wire [     LEVEL_W-1:0] head_level,
    output wire [             8:0] head_start,
    output wire [     LEVEL_W-1:0] head_entry_stage,
    output wire [             7:0] head_base,
    output wire [             5:0] head_count,
    output wire                    head_last,
    output wire [ FAST*SLOT_W-1:0] head_entries,
    input  wire                    head_release
);

  localparam integer DESC_W = 2 + LEVEL_W + 9 + LEVEL_W + 8 + 6 + 1;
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
  reg               write_slot_reg;
  reg               write_last_reg;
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
        filling_reg <= 1'b0;
      end
      if (write_last_reg) begin
        filled_reg[write_slot_reg] <= 1'b1;
      end
      if (head_release) begin
        read_pointer_reg <= !read_pointer_reg;
      end
      used_reg <= used_reg + {1'b0, take} - {1'b0, head_release};
    end
  end

  // A leaf after the first is entered from the parent of the right child that
  // starts at it, and that child's level is the lowest set bit of the start.
  reg     [LEVEL_W-1:0] right_level;
  wire    [ DESC_W-1:0] desc_in;
  integer               bit_index;

  always @(*) begin
    right_level = {LEVEL_W{1'b0}};
    for (bit_index = 8; bit_index >= 0; bit_index = bit_index - 1) begin
      if (leaf_start[bit_index]) begin
        right_level = bit_index[LEVEL_W-1:0];
      end
    end
  end

  assign desc_in = {
    leaf_kind, leaf_level, leaf_start, right_level + 1'b1, leaf_base, leaf_count, leaf_last
  };

  always @(posedge clk) begin
    if (take) begin
      desc_reg[write_pointer_reg] <= desc_in;
      fill_address_reg <= leaf_base;
      fill_count_reg <= leaf_count;
      fill_index_reg <= 6'd0;
    end else if (filling_reg) begin
      fill_address_reg <= fill_address_reg + {2'd0, READS_STEP};
      fill_index_reg   <= fill_index_reg + READS_STEP;
    end
  end

  // Each read lane keeps its own address, so the table read starts from a
  // register and no add or lane offset lies ahead of the table decode
  reg     [READS*9-1:0] read_address_reg;
  wire    [        7:0] next_base;
  integer               read;

  assign next_base = take ? leaf_base : fill_address_reg + {2'd0, READS_STEP};

  always @(posedge clk) begin
    if (take || filling_reg) begin
      for (read = 0; read < READS; read = read + 1) begin
        read_address_reg[read*9+:9] <= {1'b0, next_base} + read[8:0];
      end
    end
  end

  assign info_rd_address = read_address_reg;

  // ===========================================================================
  // Entry buffers
  // ===========================================================================
  // Each entry keeps IS_CRC, the parity bit index, the column and the RNTI
  // bits that scramble that parity bit. The table read is registered before
  // the conversion and the write, so a leaf's entries are filled one cycle
  // after its last read.
  reg  [      SLOT_W-1:0] entry_mem       [0:2*FAST-1];
  reg  [READS*DATA_W-1:0] read_data_reg;
  reg  [             5:0] write_index_reg;
  reg                     write_valid_reg;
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

      assign column        = read_data_reg[lane*DATA_W+:24];
      assign is_crc        = read_data_reg[lane*DATA_W+32];
      assign parity        = read_data_reg[lane*DATA_W+24+:5];
      assign rnti_bit      = 4'd7 - parity[3:0];
      assign scrambled_bit = scrambled && is_crc && (parity >= SCRAMBLED_FROM);
      assign index         = write_index_reg + OFFSET;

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

  always @(posedge clk) begin
    if (!rst_n || start) begin
      write_valid_reg <= 1'b0;
      write_last_reg  <= 1'b0;
    end else begin
      write_valid_reg <= filling_reg;
      write_last_reg  <= fill_done;
    end
  end

  always @(posedge clk) begin
    read_data_reg   <= info_rd_data;
    write_index_reg <= fill_index_reg;
    write_slot_reg  <= !write_pointer_reg;
  end

  // Lanes past the 32nd entry of a leaf are dropped
  always @(posedge clk) begin
    if (write_valid_reg) begin
      for (write = 0; write < READS; write = write + 1) begin
        if (!converted_index[write*6+5]) begin
          entry_mem[{
            write_slot_reg, converted_index[write*6+:5]
          }] <= converted[write*SLOT_W+:SLOT_W];
        end
      end
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================
  // The head descriptor is a register that follows the ring's read entry, so
  // the step issue reads no pointer mux. The head entries and their filled
  // flag are registered copies one cycle behind the ring, which only delays
  // the leaf finish that waits for them.
  reg  [     DESC_W-1:0] head_reg;
  reg  [FAST*SLOT_W-1:0] entries_reg;
  reg                    head_filled_reg;
  wire                   read_pointer_next;

  assign read_pointer_next = read_pointer_reg ^ head_release;

  always @(posedge clk) begin
    if (take && (write_pointer_reg == read_pointer_next)) begin
      head_reg <= desc_in;
    end else begin
      head_reg <= desc_reg[read_pointer_next];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      head_filled_reg <= 1'b0;
    end else begin
      head_filled_reg <= filled_reg[read_pointer_reg] && !head_release;
    end
  end

  generate
    for (lane = 0; lane < FAST; lane = lane + 1) begin : g_head
      localparam [4:0] ENTRY = lane;
      always @(posedge clk) begin
        entries_reg[lane*SLOT_W+:SLOT_W] <= entry_mem[{read_pointer_reg, ENTRY}];
      end
    end
  endgenerate

  assign head_valid       = (used_reg != 2'd0);
  assign head_filled      = head_filled_reg;
  assign head_kind        = head_reg[DESC_W-1-:2];
  assign head_level       = head_reg[DESC_W-3-:LEVEL_W];
  assign head_start       = head_reg[DESC_W-3-LEVEL_W-:9];
  assign head_entry_stage = head_reg[15+LEVEL_W-1-:LEVEL_W];
  assign head_base        = head_reg[14:7];
  assign head_count       = head_reg[6:1];
  assign head_last        = head_reg[0];
  assign head_entries     = entries_reg;

endmodule

`default_nettype wire
