// ---------------------------------------------------------------------------
// tmg_scl_ptr_formal.sv : no-alias proof harness of the pointer memory
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_ptr_formal #(
    parameter int PATHS   = 4,
    parameter int PATH_W  = 2,
    parameter int STAGES  = 3,
    parameter int STAGE_W = 2
) (
    input logic                    clk,
    input logic [     STAGE_W-1:0] rd_stage,
    input logic [       PATHS-1:0] rd_live,
    input logic                    wr_valid,
    input logic [     STAGE_W-1:0] wr_stage,
    input logic                    copy_valid,
    input logic [PATHS*PATH_W-1:0] copy_origin
);

  logic [       PATHS*PATH_W-1:0] rd_owner;
  logic [PATHS*STAGES*PATH_W-1:0] pointers;

  tmg_scl_ptr #(
      .PATHS  (PATHS),
      .PATH_W (PATH_W),
      .STAGES (STAGES),
      .STAGE_W(STAGE_W)
  ) dut (
      .clk        (clk),
      .rd_stage   (rd_stage),
      .rd_owner   (rd_owner),
      .wr_valid   (wr_valid),
      .wr_stage   (wr_stage),
      .copy_valid (copy_valid),
      .copy_origin(copy_origin),
      .pointers   (pointers)
  );

  // ===========================================================================
  // Shadow of block contents
  // ===========================================================================
  // A step write of stage d rewrites the stage-d block of every path. After
  // it, pointer (j, d) holds valid data for path j only if it names j's own
  // block; a pointer that was not rewritten names a block whose contents
  // changed under it. Copies carry a pointer together with its state.
  logic [ PATHS-1:0][STAGES-1:0] set_reg;
  logic [ PATHS-1:0][STAGES-1:0] stale_reg;
  logic [STAGES-1:0]             wrote_reg;
  logic [ PATHS-1:0][STAGES-1:0] stale;
  logic [ PATHS-1:0][STAGES-1:0] set_now;

  initial begin
    set_reg   = '0;
    stale_reg = '0;
    wrote_reg = '0;
  end

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stale[path][stage] = wrote_reg[stage] ?
            (pointers[(path*STAGES+stage)*PATH_W+:PATH_W] != PATH_W'(path)) :
            stale_reg[path][stage];
        set_now[path][stage] = set_reg[path][stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (wr_valid && (wr_stage == STAGE_W'(stage + 1))) begin
          set_reg[path][stage] <= 1'b1;
        end else if (copy_valid) begin
          set_reg[path][stage]   <= set_now[copy_origin[path*PATH_W+:PATH_W]][stage];
          stale_reg[path][stage] <= stale[copy_origin[path*PATH_W+:PATH_W]][stage];
        end else begin
          stale_reg[path][stage] <= stale[path][stage];
        end
      end
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      wrote_reg[stage] <= wr_valid && (wr_stage == STAGE_W'(stage + 1));
    end
  end

  // ===========================================================================
  // No live path reads a block overwritten after its pointer was set
  // ===========================================================================
  logic [PATHS-1:0] bad_read;

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      bad_read[path] = (rd_stage >= 1) && (rd_stage <= STAGES) && rd_live[path] &&
          set_now[path][rd_stage-1] && stale[path][rd_stage-1];
    end
  end

  no_alias :
  assert property (@(posedge clk) bad_read == '0);

  // Induction strengthening: no pointer is stale at all, read or not
  all_fresh :
  assert property (@(posedge clk) stale == '0);

  // The proof is not vacuous: reads through set pointers do occur
  cover_read :
  cover property (@(posedge clk) (rd_stage == 2) && rd_live[1] && set_now[1][1] && copy_valid);

endmodule

`default_nettype wire
