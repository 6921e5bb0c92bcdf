// ---------------------------------------------------------------------------
// tmg_scl_ptr.v : pointer memory from path and stage to block
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_ptr #(
    parameter integer PATHS   = 8,
    parameter integer PATH_W  = 3,
    parameter integer STAGES  = 8,
    parameter integer STAGE_W = 4
) (
    input  wire                           clk,
    input  wire [            STAGE_W-1:0] rd_stage,
    output wire [       PATHS*PATH_W-1:0] rd_owner,
    input  wire                           wr_valid,
    input  wire [            STAGE_W-1:0] wr_stage,
    input  wire                           copy_valid,
    input  wire [       PATHS*PATH_W-1:0] copy_origin,
    output wire [PATHS*STAGES*PATH_W-1:0] pointers
);

  // Pointers are datapath state, written by the first step of every stage
  // before any read of that stage, so they need no reset.
  localparam [STAGE_W-1:0] TOP_STAGE = STAGES[STAGE_W-1:0];

  reg [STAGES*PATH_W-1:0] pointer_reg[0:PATHS-1];
  genvar path;
  genvar stage;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam [PATH_W-1:0] SELF = path;
      wire [             PATH_W-1:0] origin;
      wire [      STAGES*PATH_W-1:0] copied;
      wire [      STAGES*PATH_W-1:0] updated;
      wire [(1<<STAGE_W)*PATH_W-1:0] padded;
      wire [            STAGE_W-1:0] read_index;

      assign origin = copy_origin[path*PATH_W+:PATH_W];
      assign copied = copy_valid ? pointer_reg[origin] : pointer_reg[path];

      // A copy and a step write in one cycle leave the written stage pointing
      // at the path's own new block.
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
        localparam [STAGE_W-1:0] STAGE = stage;
        assign updated[(stage-1)*PATH_W+:PATH_W] = (wr_valid && (wr_stage == STAGE)) ? SELF :
            copied[(stage-1)*PATH_W+:PATH_W];
      end

      always @(posedge clk) begin
        if (wr_valid || copy_valid) begin
          pointer_reg[path] <= updated;
        end
      end

      assign pointers[path*STAGES*PATH_W+:STAGES*PATH_W] = pointer_reg[path];

      // Stages above the memory (the root) read the channel array instead
      assign padded = {{(((1 << STAGE_W) - STAGES) * PATH_W) {1'b0}}, pointer_reg[path]};
      assign read_index = ((rd_stage > TOP_STAGE) || (rd_stage == {STAGE_W{1'b0}})) ?
          {STAGE_W{1'b0}} : rd_stage - 1'b1;
      assign rd_owner[path*PATH_W+:PATH_W] = padded[read_index*PATH_W+:PATH_W];
    end
  endgenerate

endmodule

`default_nettype wire
