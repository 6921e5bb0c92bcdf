// ---------------------------------------------------------------------------
// tmg_cmd_fetch_chk.sv : consumer index, hold and stop assertions
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_fetch_chk #(
    parameter int ENTRIES     = 16,
    parameter int HOLD_STARTS = 0,
    parameter int RING_IDX_W  = 10,
    parameter int LEVEL_W     = 5,
    parameter int ADDR_W      = 40
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  setup_pulse,
    input logic [  RING_IDX_W:0] size,
    input logic [RING_IDX_W-1:0] ci,
    input logic [RING_IDX_W-1:0] ci_count,
    input logic [RING_IDX_W-1:0] push_index,
    input logic                  fetched_start,
    input logic                  hold_push,
    input logic                  hold_pop,
    input logic                  start_taken,
    input logic [   LEVEL_W-1:0] held_count,
    input logic [   LEVEL_W-1:0] skip_count,
    input logic                  enable,
    input logic                  aborting,
    input logic                  halted,
    input logic                  stop,
    input logic                  rob_reserve,
    input logic                  rd_req_valid,
    input logic                  rd_req_ready,
    input logic [    ADDR_W-1:0] rd_req_addr
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // Ring distance that CI moved since the previous cycle
  logic [RING_IDX_W-1:0] ci_past_reg;
  logic                  steady_past_reg;
  logic [  RING_IDX_W:0] ci_step;

  always_ff @(posedge clk) begin
    ci_past_reg     <= ci;
    steady_past_reg <= rst_n && !setup_pulse;
  end

  assign ci_step = (ci >= ci_past_reg) ? {1'b0, ci - ci_past_reg} :
      {1'b0, ci} + size - {1'b0, ci_past_reg};

  // ===========================================================================
  // Hold queue
  // ===========================================================================
  // Every start taken by the admission was fetched, and the queue never
  // holds more starts than the reorder buffer has entries.
  a_hold_no_overflow :
  assert property (rst_n && hold_push && !hold_pop |-> held_count < LEVEL_W'(ENTRIES));

  a_hold_pop_fetched :
  assert property (rst_n && start_taken |-> held_count != '0 || skip_count != '0);

  a_hold_only_where_enabled :
  assert property (rst_n && HOLD_STARTS == 0 |-> !fetched_start && held_count == '0);

  // A new hold starts at the consumer index, so CI never steps back
  a_hold_starts_at_ci :
  assert property (rst_n && hold_push && held_count == '0 |-> push_index == ci_count);

  // ===========================================================================
  // Consumer index
  // ===========================================================================
  // Outside a set-up CI only moves forward, by at most the reorder buffer's depth.
  a_ci_forward :
  assert property (rst_n && steady_past_reg && !setup_pulse |->
      ci_step <= (RING_IDX_W + 1)'(ENTRIES));

  // ===========================================================================
  // Requests and stops
  // ===========================================================================
  a_stop_quiet :
  assert property (rst_n && stop |-> !rd_req_valid && !rob_reserve);

  a_reserve_runs :
  assert property (rst_n && rob_reserve |-> enable && !aborting && !halted && !stop);

  // A raised request is held until it is taken or withdrawn by a stop
  a_req_held :
  assert property (rst_n && rd_req_valid && !rd_req_ready ##1 rst_n && !stop |->
      rd_req_valid && $stable(rd_req_addr));

endmodule
