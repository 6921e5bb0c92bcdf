// ---------------------------------------------------------------------------
// tmg_crc_track_chk.sv : assertions of the distributed CRC tracker
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_crc_track_chk #(
    parameter int PATHS  = 8,
    parameter int FAST   = 32,
    parameter int RNTIS  = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic [           23:0] start_constant,
    input logic                   start_scrambled,
    input logic [            2:0] start_rnti_count,
    input logic                   fin_valid,
    input logic [            5:0] fin_count,
    input logic                   kill_valid,
    input logic [PATHS*RNTIS-1:0] alive,
    input logic [           23:0] accumulator[PATHS]
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  // ===========================================================================
  // Input timing
  // ===========================================================================
  // The check of a leaf takes the cycle after its fold, so a fold never
  // follows another in the next cycle.
  a_fold_spaced :
  assert property (@(posedge clk) fin_valid |=> !fin_valid)
  else $error("leaf fold in the check cycle of the previous fold");

  a_fold_count :
  assert property (@(posedge clk) fin_valid |-> fin_count <= FAST)
  else $error("leaf of %0d bits", $sampled(fin_count));

  a_rnti_count :
  assert property (@(posedge clk) start && start_scrambled |->
      start_rnti_count >= 1 && start_rnti_count <= RNTIS)
  else $error("scrambled job with %0d RNTIs", $sampled(start_rnti_count));

  a_inputs_known :
  assert property (@(posedge clk) !$isunknown({start, fin_valid}))
  else $error("start or fold unknown");

  // ===========================================================================
  // Job start
  // ===========================================================================
  // The list engine of an ended job runs on until the next start, so its last
  // leaf fold can meet that start. The fold is then dropped: no check follows
  // it, and every path takes the start's constant and RNTI mask.
  logic [RNTIS-1:0] start_mask;
  logic [RNTIS-1:0] start_mask_q;
  logic [     23:0] start_constant_q;
  logic             start_state;

  assign start_mask = start_scrambled ? RNTIS'((5'd1 << start_rnti_count) - 5'd1) : RNTIS'(1);

  always_ff @(posedge clk) begin
    start_mask_q     <= start_mask;
    start_constant_q <= start_constant;
  end

  always_comb begin
    start_state = 1'b1;
    for (int path = 0; path < PATHS; path++) begin
      if ((accumulator[path] != start_constant_q)
          || (alive[path*RNTIS+:RNTIS] != start_mask_q)) begin
        start_state = 1'b0;
      end
    end
  end

  a_start_no_check :
  assert property (@(posedge clk) start |=> !kill_valid)
  else $error("a leaf check in the cycle after a job start");

  a_start_state :
  assert property (@(posedge clk) start |=> start_state)
  else $error("a path left a job start without the start's state");

  c_fold_meets_start :
  cover property (@(posedge clk) start && fin_valid);

  // ===========================================================================
  // Outputs
  // ===========================================================================
  a_kill_follows_fold :
  assert property (@(posedge clk) !start |=> kill_valid == $past(fin_valid))
  else $error("kill_valid not one cycle after a fold");



  a_alive_known :
  assert property (@(posedge clk) kill_valid |-> !$isunknown(alive))
  else $error("alive mask unknown at a check");

endmodule
