// ---------------------------------------------------------------------------
// tmg_scl_planner.v : leaf sequence of the code tree
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_planner #(
    parameter integer NMAX    = 512,
    parameter integer DEPTH   = 4,
    parameter integer LEVEL_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [LEVEL_W-1:0] log2n,
    input  wire [   NMAX-1:0] frozen,
    output wire               leaf_valid,
    input  wire               leaf_ready,
    output wire [        1:0] leaf_kind,
    output wire [LEVEL_W-1:0] leaf_level,
    output wire [        8:0] leaf_start,
    output wire [        7:0] leaf_base,
    output wire [        5:0] leaf_count,
    output wire               leaf_last
);

  localparam [1:0] KIND_RATE0 = 2'd0;
  localparam [1:0] KIND_RATE1 = 2'd1;
  localparam [1:0] KIND_REP = 2'd2;
  localparam [1:0] KIND_SPC = 2'd3;
  localparam integer BLOCKS = NMAX / 32;
  localparam integer LOG2_NMAX = $clog2(NMAX);
  localparam integer ENTRY_W = 2 + LEVEL_W + 9 + 8 + 6 + 1;
  localparam integer POINTER_W = $clog2(DEPTH);

  // ===========================================================================
  // Node walk
  // ===========================================================================
  reg                walking_reg;
  reg  [        9:0] position_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [        9:0] base_reg;
  wire [        9:0] code_length;
  wire               fifo_ready;

  assign code_length = 10'd1 << log2n;

  // Window of the 32-position block that holds the node
  wire [       31:0] window;
  wire [       31:0] shifted;
  wire [       31:0] size_mask;
  wire [       31:0] node;
  wire [ BLOCKS-1:0] block_frozen;
  wire [ BLOCKS-1:0] block_range;
  wire [        4:0] range_first;
  wire [        4:0] range_end;
  wire               fast_node;
  wire               rate0;
  wire               rate1;
  wire               repetition;
  wire               spc;
  wire               leaf;
  reg  [        1:0] kind;
  reg  [        5:0] count;
  wire [        9:0] next_position;
  reg  [LEVEL_W-1:0] next_level;
  genvar block;
  integer bit_index;

  assign window    = frozen[position_reg[LOG2_NMAX-1:5]*32+:32];
  assign shifted   = window >> position_reg[4:0];
  assign fast_node = (level_reg <= 4'd5);
  assign size_mask = fast_node ? ~(32'hFFFF_FFFF << (6'd1 << level_reg[2:0])) : 32'hFFFF_FFFF;
  assign node      = shifted & size_mask;

  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      assign block_frozen[block] = &frozen[block*32+:32];
    end
  endgenerate

  // Blocks covered by a node larger than 32
  assign range_first = {1'b0, position_reg[8:5]};
  assign range_end   = range_first + (5'd1 << (level_reg[2:0] - 3'd5));

  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_range
      localparam [4:0] BLOCK = block;
      assign block_range[block] = (BLOCK >= range_first) && (BLOCK < range_end);
    end
  endgenerate

  assign rate0      = fast_node ? ((shifted | ~size_mask) == 32'hFFFF_FFFF) :
      &(block_frozen | ~block_range);
  assign rate1 = fast_node && (node == 32'd0);
  assign repetition = fast_node && (level_reg >= 4'd1) && (node == (size_mask >> 1));
  assign spc = fast_node && (level_reg >= 4'd2) && (node == 32'd1);
  assign leaf = rate0 || rate1 || repetition || spc;

  always @(*) begin
    if (rate0) begin
      kind  = KIND_RATE0;
      count = 6'd0;
    end else if (rate1) begin
      kind  = KIND_RATE1;
      count = 6'd1 << level_reg[2:0];
    end else if (repetition) begin
      kind  = KIND_REP;
      count = 6'd1;
    end else begin
      kind  = KIND_SPC;
      count = (6'd1 << level_reg[2:0]) - 6'd1;
    end
  end

  // Leaf base
  // A leaf's base is the count of information bits of the leaves before it.
  // The count of the leaf pushed last is added one cycle later, so no add
  // follows the frozen-set compare, and the queue entry takes the sum.
  reg  [5:0] pending_reg;
  wire [9:0] base_now;

  assign base_now = base_reg + {4'd0, pending_reg};

  // After a leaf the walk goes on at the right child that starts there
  assign next_position = position_reg + (10'd1 << level_reg);

  always @(*) begin
    next_level = {LEVEL_W{1'b0}};
    for (bit_index = 8; bit_index >= 0; bit_index = bit_index - 1) begin
      if (next_position[bit_index]) begin
        next_level = bit_index[LEVEL_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walking_reg <= 1'b0;
    end else if (start) begin
      walking_reg <= 1'b1;
    end else if (walking_reg && leaf && fifo_ready && (next_position == code_length)) begin
      walking_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      position_reg <= 10'd0;
      level_reg    <= log2n;
    end else if (walking_reg && !leaf) begin
      level_reg <= level_reg - 1'b1;
    end else if (walking_reg && fifo_ready) begin
      position_reg <= next_position;
      level_reg    <= next_level;
    end
  end

  // ===========================================================================
  // Leaf queue
  // ===========================================================================
  reg  [  ENTRY_W-1:0] entry_mem         [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [  POINTER_W:0] level_count_reg;
  wire                 push;
  wire                 pop;
  wire [  ENTRY_W-1:0] entry_in;
  wire [  ENTRY_W-1:0] entry_out;

  assign fifo_ready = (level_count_reg != DEPTH[POINTER_W:0]);
  assign push = walking_reg && leaf && fifo_ready;
  assign pop = leaf_valid && leaf_ready;
  assign entry_in = {
    kind, level_reg, position_reg[8:0], base_now[7:0], count, (next_position == code_length)
  };

  always @(posedge clk) begin
    if (!rst_n || start) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      level_count_reg   <= {(POINTER_W + 1) {1'b0}};
    end else begin
      if (push) begin
        write_pointer_reg <= write_pointer_reg + 1'b1;
      end
      if (pop) begin
        read_pointer_reg <= read_pointer_reg + 1'b1;
      end
      level_count_reg <= level_count_reg + {{POINTER_W{1'b0}}, push} - {{POINTER_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_mem[write_pointer_reg] <= entry_in;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      base_reg    <= 10'd0;
      pending_reg <= 6'd0;
    end else begin
      base_reg    <= base_now;
      pending_reg <= push ? count : 6'd0;
    end
  end

  assign entry_out  = entry_mem[read_pointer_reg];
  assign leaf_valid = (level_count_reg != {(POINTER_W + 1) {1'b0}});
  assign leaf_kind  = entry_out[ENTRY_W-1-:2];
  assign leaf_level = entry_out[ENTRY_W-3-:LEVEL_W];
  assign leaf_start = entry_out[ENTRY_W-3-LEVEL_W-:9];
  assign leaf_base  = entry_out[14:7];
  assign leaf_count = entry_out[6:1];
  assign leaf_last  = entry_out[0];

endmodule

`default_nettype wire
