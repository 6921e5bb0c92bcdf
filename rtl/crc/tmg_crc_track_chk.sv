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
    input logic                   start_scrambled,
    input logic [            2:0] start_rnti_count,
    input logic                   fin_valid,
    input logic [            5:0] fin_count,
    input logic                   kill_valid,
    input logic [PATHS*RNTIS-1:0] alive
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  // ===========================================================================
  // Input timing
  // ===========================================================================
  // The check of a leaf takes the cycle after its fold, so a fold never
  // follows another in the next cycle and never meets a job start.
  a_fold_spaced :
  assert property (@(posedge clk) fin_valid |=> !fin_valid)
  else $error("leaf fold in the check cycle of the previous fold");

  a_start_alone :
  assert property (@(posedge clk) !(start && fin_valid))
  else $error("job start and leaf fold in one cycle");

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
  // Outputs
  // ===========================================================================
  a_kill_follows_fold :
  assert property (@(posedge clk) !start |=> kill_valid == $past(fin_valid))
  else $error("kill_valid not one cycle after a fold");



  a_alive_known :
  assert property (@(posedge clk) kill_valid |-> !$isunknown(alive))
  else $error("alive mask unknown at a check");

endmodule
