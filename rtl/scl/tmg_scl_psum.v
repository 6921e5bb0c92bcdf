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
    input  wire                    fin_list,
    input  wire                    fin_valid,
    input  wire [PATHS*PATH_W-1:0] fin_origin,
    input  wire [  PATHS*FAST-1:0] fin_bits,
    input  wire [     STAGE_W-1:0] next_level,
    input  wire [             8:0] next_start
);

  // Stage s (1 to log2 NMAX) keeps the 2^(s-1) codeword bits of the left child
  // of the current node of stage s, at bit offset 2^(s-1) - 1.
  localparam integer LEVELS = $clog2(NMAX);
  localparam integer SUM_W = NMAX - 1;
  localparam integer CHUNKS = 4;

  localparam integer FAST_LEVELS = $clog2(FAST) + 1;

  reg [SUM_W-1:0] sum_reg[0:PATHS-1];
  reg from_list_reg;
  reg [LEVELS:1] write_stage_reg;
  reg [LEVELS-1:1] above_reg;
  reg [FAST_LEVELS-1:0] at_level_reg;
  genvar path;
  genvar level;
  genvar stage;
  genvar chunk;

  // ===========================================================================
  // Source of the next finish
  // ===========================================================================
  // The list raises fin_list a cycle ahead of its own finish, and a Rate-0
  // finish keeps every path on itself. The origins and the bit source are
  // registered here, so the origin mux of every sum bit is driven by a
  // register. Finishes are at least two cycles apart, which the bound
  // checker asserts.
  always @(posedge clk) begin
    from_list_reg <= fin_list;
  end

  // ===========================================================================
  // Leaf level decodes
  // ===========================================================================
  // The decodes of the leaf's level and start are registered from the values
  // that the sequencer loads at this edge, so they always match the current
  // leaf and no compare precedes the fan-out to the sum bits.
  //
  // The leaf's subtree grows through every right-child level above it, and
  // the first left child found keeps the result in its parent's stage.
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_write
      wire [8:0] right_child_mask;
      assign right_child_mask = ((9'd1 << (level - 1)) - 9'd1) & ~((9'd1 << next_level) - 9'd1);
      always @(posedge clk) begin
        write_stage_reg[level] <= (next_level <= level - 1) && !next_start[level-1] &&
            ((next_start & right_child_mask) == right_child_mask);
      end
    end
    for (level = 1; level < LEVELS; level = level + 1) begin : g_above
      always @(posedge clk) begin
        above_reg[level] <= (next_level < level);
      end
    end
    for (level = 0; level < FAST_LEVELS; level = level + 1) begin : g_at
      always @(posedge clk) begin
        at_level_reg[level] <= (next_level == level);
      end
    end
  endgenerate

  // ===========================================================================
  // Stored part of every source path
  // ===========================================================================
  // The new sums are linear in the stored left children and in the leaf bits.
  // The stored part is formed from each path's own registers, before the
  // origin mux, so the exclusive ORs between levels run beside the fan-out of
  // the origin select. Below the leaf's level it is zero.
  wire [PATHS*SUM_W-1:0] kept;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_source
      wire [SUM_W-1:0] stored;

      assign stored = sum_reg[path];

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer WIDTH = 1 << level;
        wire [WIDTH-1:0] chain;

        if (level == 0) begin : g_bottom
          assign chain = 1'b0;
        end else begin : g_upper
          localparam integer HALF = WIDTH / 2;
          wire [HALF-1:0] left;
          wire [HALF-1:0] right;

          assign left  = stored[HALF-1+:HALF] & {HALF{above_reg[level]}};
          assign right = g_level[level-1].chain;
          assign chain = {right, left ^ right};
        end

        assign kept[path*SUM_W+WIDTH-1+:WIDTH] = write_stage_reg[level+1] ? chain :
            stored[WIDTH-1+:WIDTH];
      end
    end
  endgenerate

  // ===========================================================================
  // Per-path copy and leaf bits
  // ===========================================================================
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam [PATH_W-1:0] SELF = path;
      reg  [PATH_W-1:0] origin_reg;
      wire [ SUM_W-1:0] leaf_update;
      wire [ SUM_W-1:0] updated;
      wire [  FAST-1:0] bits;

      always @(posedge clk) begin
        origin_reg <= fin_list ? fin_origin[path*PATH_W+:PATH_W] : SELF;
      end

      assign bits = from_list_reg ? fin_bits[path*FAST+:FAST] : {FAST{1'b0}};

      // The leaf's bits at its level, repeated into both halves above it
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer WIDTH = 1 << level;
        wire [WIDTH-1:0] spread;
        wire [WIDTH-1:0] leaf_term;

        if (level < FAST_LEVELS) begin : g_fast
          assign leaf_term = at_level_reg[level] ? bits[WIDTH-1:0] : {WIDTH{1'b0}};
        end else begin : g_zero
          assign leaf_term = {WIDTH{1'b0}};
        end

        if (level == 0) begin : g_bottom
          assign spread = leaf_term;
        end else begin : g_upper
          wire [WIDTH/2-1:0] lower;

          assign lower  = g_level[level-1].spread;
          assign spread = {lower, lower} ^ leaf_term;
        end

        assign leaf_update[WIDTH-1+:WIDTH] = write_stage_reg[level+1] ? spread : {WIDTH{1'b0}};
      end

      assign updated = kept[origin_reg*SUM_W+:SUM_W] ^ leaf_update;

      always @(posedge clk) begin
        if (fin_valid) begin
          sum_reg[path] <= updated;
        end
      end

      // =======================================================================
      // Beta read for g
      // =======================================================================
      reg     [                  PES-1:0] beta;
      wire    [                SUM_W-1:0] current;
      wire    [(LEVELS+1)*CHUNKS*PES-1:0] window;
      integer                             option;

      assign current = sum_reg[path];

      // Window of every stage and chunk, zero where the stage has no such chunk
      for (stage = 0; stage <= LEVELS; stage = stage + 1) begin : g_stage
        localparam integer HALF = (stage == 0) ? 0 : 1 << (stage - 1);
        localparam integer WIDTH = (HALF < PES) ? HALF : PES;
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
          localparam integer OPTION = stage * CHUNKS + chunk;
          if ((HALF >= PES) && (chunk * PES < HALF)) begin : g_full
            assign window[OPTION*PES+:PES] = current[HALF-1+chunk*PES+:PES];
          end else if ((HALF > 0) && (chunk == 0)) begin : g_part
            assign window[OPTION*PES+:PES] = {{(PES - WIDTH) {1'b0}}, current[HALF-1+:WIDTH]};
          end else begin : g_none
            assign window[OPTION*PES+:PES] = {PES{1'b0}};
          end
        end
      end

      always @(*) begin
        beta = {PES{1'b0}};
        for (option = 0; option < (LEVELS + 1) * CHUNKS; option = option + 1) begin
          if ({rd_stage, rd_chunk} == option[STAGE_W+1:0]) begin
            beta = window[option*PES+:PES];
          end
        end
      end

      assign rd_beta[path*PES+:PES] = beta;
    end
  endgenerate

endmodule

`default_nettype wire
