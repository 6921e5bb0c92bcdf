// ---------------------------------------------------------------------------
// tmg_scl_seq.v : f and g step sequence between leaves
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_seq #(
    parameter integer LEVEL_W = 4,
    parameter integer LIST_W  = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               stop,
    input  wire [LEVEL_W-1:0] log2n,
    input  wire [ LIST_W-1:0] list_log2,
    // head leaf of the prefetch queue
    input  wire               head_valid,
    input  wire [        1:0] head_kind,
    input  wire [LEVEL_W-1:0] head_level,
    input  wire [        8:0] head_start,
    input  wire [LEVEL_W-1:0] head_entry_stage,
    input  wire               head_last,
    output wire               head_release_rate0,
    // leaf decisions
    input  wire               leaf_finished,
    output wire               leaf_go,
    output wire [        1:0] leaf_kind,
    output wire [LEVEL_W-1:0] leaf_level,
    output wire [LEVEL_W-1:0] next_level,
    output wire [        8:0] next_start,
    output wire               last_issued,
    // step read (cycle A)
    output wire               rd_valid,
    output wire [LEVEL_W-1:0] rd_stage,
    output wire [        1:0] rd_chunk,
    output wire               rd_g,
    // step write and capture (cycle B)
    output wire               wr_valid,
    output wire [LEVEL_W-1:0] wr_stage,
    output wire [        1:0] wr_chunk,
    output wire               capture,
    output wire               capture_channel,
    output wire               capture_first,
    output wire               capture_last,
    output wire [        3:0] capture_extract,
    output wire               capture_update,
    output wire               rate0_finish
);

  localparam [1:0] KIND_RATE0 = 2'd0;
  localparam [1:0] KIND_RATE1 = 2'd1;
  localparam [1:0] KIND_SPC = 2'd3;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_NEXT = 3'd1;
  localparam [2:0] STATE_STEP = 3'd2;
  localparam [2:0] STATE_BUBBLE = 3'd3;
  localparam [2:0] STATE_LEAF = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;

  // ===========================================================================
  // Current leaf and step
  // ===========================================================================
  reg  [        2:0] state_reg;
  reg                first_leaf_reg;
  reg  [        1:0] kind_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [        8:0] start_reg;
  reg                last_reg;
  reg  [LEVEL_W-1:0] stage_reg;
  reg                g_reg;
  reg  [        1:0] chunk_reg;
  wire [LEVEL_W-1:0] entry_stage;
  wire               entry_g;
  wire               entry_root;
  wire [LEVEL_W-1:0] stage;
  wire               g_step;
  wire [        1:0] chunk;
  wire [        1:0] chunk_last;
  wire               issue;
  wire               take;
  wire               producing;

  // A leaf after the first enters through the g step of the node whose right
  // child starts at the leaf
  assign entry_stage = first_leaf_reg ? log2n : head_entry_stage;
  assign entry_g     = !first_leaf_reg;
  assign entry_root  = first_leaf_reg && (head_level == log2n);
  assign take        = (state_reg == STATE_NEXT) && head_valid;

  // Steps issue from the NEXT state with the head's first step
  assign stage       = (state_reg == STATE_NEXT) ? entry_stage : stage_reg;
  assign g_step      = (state_reg == STATE_NEXT) ? entry_g : g_reg;
  assign chunk       = (state_reg == STATE_NEXT) ? 2'd0 : chunk_reg;
  assign chunk_last  = (stage == 4'd9) ? 2'd3 : (stage == 4'd8) ? 2'd1 : 2'd0;
  assign issue       = (take && !entry_root) || (state_reg == STATE_STEP);
  assign producing   = ((state_reg == STATE_NEXT) ? head_level : level_reg) == stage - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      state_reg      <= start ? STATE_NEXT : STATE_IDLE;
      first_leaf_reg <= 1'b1;
    end else begin
      case (state_reg)
        STATE_NEXT: begin
          if (take) begin
            first_leaf_reg <= 1'b0;
            if (entry_root) begin
              state_reg <= STATE_LEAF;
            end else if (chunk_last != 2'd0) begin
              state_reg <= STATE_STEP;
            end else if (producing) begin
              state_reg <= (head_kind == KIND_RATE0) ? (head_last ? STATE_DONE : STATE_BUBBLE) :
                  STATE_LEAF;
            end else begin
              state_reg <= STATE_BUBBLE;
            end
          end
        end
        STATE_STEP: begin
          if (chunk == chunk_last) begin
            if (producing) begin
              state_reg <= (kind_reg == KIND_RATE0) ? (last_reg ? STATE_DONE : STATE_BUBBLE) :
                  STATE_LEAF;
            end else begin
              state_reg <= STATE_BUBBLE;
            end
          end
        end
        STATE_BUBBLE: begin
          // After a Rate-0 leaf the bubble leads to the next leaf
          state_reg <= (level_reg == stage_reg - 1'b1) ? STATE_NEXT : STATE_STEP;
        end
        STATE_LEAF: begin
          if (leaf_finished) begin
            state_reg <= last_reg ? STATE_DONE : STATE_NEXT;
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      kind_reg  <= head_kind;
      level_reg <= head_level;
      start_reg <= head_start;
      last_reg  <= head_last;
      stage_reg <= entry_stage;
      g_reg     <= entry_g;
      chunk_reg <= (chunk_last != 2'd0) ? 2'd1 : 2'd0;
    end else if (state_reg == STATE_STEP) begin
      chunk_reg <= (chunk == chunk_last) ? 2'd0 : chunk_reg + 1'b1;
    end else if ((state_reg == STATE_BUBBLE) && (level_reg != stage_reg - 1'b1)) begin
      stage_reg <= stage_reg - 1'b1;
      g_reg     <= 1'b0;
    end
  end

  assign head_release_rate0 = take && (head_kind == KIND_RATE0);
  assign last_issued        = (state_reg == STATE_DONE);
  assign leaf_kind          = kind_reg;
  assign leaf_level         = level_reg;
  assign next_level         = take ? head_level : level_reg;
  assign next_start         = take ? head_start : start_reg;

  // ===========================================================================
  // Read issue (cycle A) and its write and capture (cycle B)
  // ===========================================================================
  wire [2:0] kind_level;
  wire [1:0] kind_now;
  wire [5:0] size;
  wire [4:0] list_size;
  wire [3:0] extract;

  assign kind_level = (state_reg == STATE_NEXT) ? head_level[2:0] : level_reg[2:0];
  assign kind_now = (state_reg == STATE_NEXT) ? head_kind : kind_reg;
  assign size = 6'd1 << kind_level;
  assign list_size = 5'd1 << list_log2;
  assign extract    = ((kind_now == KIND_RATE1) || (kind_now == KIND_SPC)) ?
      (({1'b0, list_size} < size) ? list_size[3:0] : size[3:0]) : 4'd0;

  reg                b_valid_reg;
  reg  [LEVEL_W-1:0] b_stage_reg;
  reg  [        1:0] b_chunk_reg;
  reg                b_capture_reg;
  reg                b_channel_reg;
  reg                b_first_reg;
  reg                b_last_reg;
  reg  [        3:0] b_extract_reg;
  reg                b_rate0_reg;
  reg                b_rate0_finish_reg;
  reg                go_reg;
  wire               a_capture;
  wire               a_last;

  assign a_capture = (issue && producing) || (take && entry_root);
  assign a_last    = (chunk == chunk_last) || (take && entry_root);

  // The Rate-0 finish has its own register, because it enables every
  // partial-sum register and its fan-out leaves no time for gates before it.
  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      b_valid_reg        <= 1'b0;
      b_capture_reg      <= 1'b0;
      b_rate0_finish_reg <= 1'b0;
      go_reg             <= 1'b0;
    end else begin
      b_valid_reg        <= issue;
      b_capture_reg      <= a_capture;
      b_rate0_finish_reg <= a_capture && a_last && (kind_now == KIND_RATE0);
      go_reg             <= b_capture_reg && b_last_reg && !b_rate0_reg;
    end
  end

  always @(posedge clk) begin
    b_stage_reg   <= stage;
    b_chunk_reg   <= chunk;
    b_channel_reg <= take && entry_root;
    b_first_reg   <= (chunk == 2'd0);
    b_last_reg    <= a_last;
    b_extract_reg <= extract;
    b_rate0_reg   <= (kind_now == KIND_RATE0);
  end

  assign rd_valid        = issue;
  assign rd_stage        = stage;
  assign rd_chunk        = chunk;
  assign rd_g            = g_step;
  assign wr_valid        = b_valid_reg && (b_stage_reg > 4'd1);
  assign wr_stage        = b_stage_reg - 1'b1;
  assign wr_chunk        = b_chunk_reg;
  assign capture         = b_capture_reg;
  assign capture_channel = b_channel_reg;
  assign capture_first   = b_first_reg;
  assign capture_last    = b_last_reg;
  assign capture_extract = b_extract_reg;
  assign capture_update  = b_rate0_reg;
  assign rate0_finish    = b_rate0_finish_reg;
  assign leaf_go         = go_reg;

endmodule

`default_nettype wire
