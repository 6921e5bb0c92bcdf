// ---------------------------------------------------------------------------
// tmg_scl_psum.v : per-path partial sums of the left children
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_psum #(
    parameter integer PATHS   = 8,
    parameter integer PATH_W  = 3,
    parameter integer PES     = 64,
    parameter integer FAST    = 32,
    parameter integer NMAX    = 512,
    parameter integer STAGE_W = 4
) (
    input  wire                    clk,
    input  wire [     STAGE_W-1:0] rd_stage,
    input  wire [             1:0] rd_chunk,
    output wire [   PATHS*PES-1:0] rd_beta,
    input  wire                    fin_valid,
    input  wire [PATHS*PATH_W-1:0] fin_origin,
    input  wire [  PATHS*FAST-1:0] fin_bits,
    input  wire [     STAGE_W-1:0] fin_level,
    input  wire [             8:0] fin_start
);

  // Stage s (1 to 9) keeps the 2^(s-1) codeword bits of the left child of the
  // current node of stage s, at bit offset 2^(s-1) - 1.
  localparam integer LEVELS = 9;
  localparam integer SUM_W = NMAX - 1;

  reg [SUM_W-1:0] sum_reg[0:PATHS-1];
  wire [LEVELS:1] write_stage;
  genvar path;
  genvar level;

  // ===========================================================================
  // Stage that receives the finished subtree
  // ===========================================================================
  // The leaf's subtree grows through every right-child level above it; the
  // first left child found keeps the result in its parent's stage.
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_write
      wire [8:0] right_child_mask;
      assign right_child_mask = ((9'd1 << (level - 1)) - 9'd1) & ~((9'd1 << fin_level) - 9'd1);
      assign write_stage[level] = (fin_level <= level - 1) && !fin_start[level-1] &&
          ((fin_start & right_child_mask) == right_child_mask);
    end
  endgenerate

  // ===========================================================================
  // Per-path copy and combine
  // ===========================================================================
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      wire [PATH_W-1:0] origin;
      wire [ SUM_W-1:0] source;
      wire [ SUM_W-1:0] updated;
      wire [  FAST-1:0] bits;

      assign origin = fin_origin[path*PATH_W+:PATH_W];
      assign source = sum_reg[origin];
      assign bits   = fin_bits[path*FAST+:FAST];

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer WIDTH = 1 << level;
        wire [WIDTH-1:0] subtree;

        if (level == 0) begin : g_bottom
          assign subtree = (fin_level == 0) ? bits[0] : 1'b0;
        end else begin : g_upper
          localparam integer HALF = WIDTH / 2;
          wire [ HALF-1:0] left;
          wire [ HALF-1:0] right;
          wire [WIDTH-1:0] leaf_bits;

          assign left  = source[HALF-1+:HALF];
          assign right = g_level[level-1].subtree;
          if (level <= 5) begin : g_fast
            assign leaf_bits = bits[WIDTH-1:0];
          end else begin : g_zero
            assign leaf_bits = {WIDTH{1'b0}};
          end
          assign subtree = (fin_level == level) ? leaf_bits :
              (fin_level < level) ? {right, left ^ right} : {WIDTH{1'b0}};
        end

        assign updated[WIDTH-1+:WIDTH] = write_stage[level+1] ? subtree : source[WIDTH-1+:WIDTH];
      end

      always @(posedge clk) begin
        if (fin_valid) begin
          sum_reg[path] <= updated;
        end
      end

      // =======================================================================
      // Beta read for g
      // =======================================================================
      reg  [  PES-1:0] beta;
      wire [SUM_W-1:0] current;

      assign current = sum_reg[path];

      always @(*) begin
        beta = {PES{1'b0}};
        case ({
          rd_stage, rd_chunk
        })
          {4'd1, 2'd0} : beta[0+:1] = current[0+:1];
          {4'd2, 2'd0} : beta[0+:2] = current[1+:2];
          {4'd3, 2'd0} : beta[0+:4] = current[3+:4];
          {4'd4, 2'd0} : beta[0+:8] = current[7+:8];
          {4'd5, 2'd0} : beta[0+:16] = current[15+:16];
          {4'd6, 2'd0} : beta[0+:32] = current[31+:32];
          {4'd7, 2'd0} : beta = current[63+:64];
          {4'd8, 2'd0} : beta = current[127+:64];
          {4'd8, 2'd1} : beta = current[191+:64];
          {4'd9, 2'd0} : beta = current[255+:64];
          {4'd9, 2'd1} : beta = current[319+:64];
          {4'd9, 2'd2} : beta = current[383+:64];
          {4'd9, 2'd3} : beta = current[447+:64];
          default: ;
        endcase
      end

      assign rd_beta[path*PES+:PES] = beta;
    end
  endgenerate

endmodule

`default_nettype wire
