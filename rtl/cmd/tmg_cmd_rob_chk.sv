// ---------------------------------------------------------------------------
// tmg_cmd_rob_chk.sv : reorder buffer assertions
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_rob_chk #(
    parameter int DEPTH   = 16,
    parameter int ENTRY_W = 4,
    parameter int COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               reserve,
    input logic [        1:0] cancel,
    input logic               accept,
    input logic               dispatch,
    input logic [ENTRY_W-1:0] dispatch_index,
    input logic               dispatch_wait,
    input logic               abort_pulse,
    input logic               result_valid,
    input logic [ENTRY_W-1:0] result_index,
    input logic               retire,
    input logic               head_valid,
    input logic [ENTRY_W-1:0] head_entry,
    input logic [COUNT_W-1:0] occupancy,
    input logic [COUNT_W-1:0] reserve_count,
    input logic [       15:0] accept_count,
    input logic [       15:0] retire_count,
    input logic [  DEPTH-1:0] dispatched,
    input logic [  DEPTH-1:0] waiting
);

  `TMG_CHK_ARMED(clk, rst_n)

  logic [COUNT_W-1:0] accepted_open;
  logic [COUNT_W-1:0] dispatch_age;

  // Descriptors accepted but not retired, and the age of a dispatched entry
  assign accepted_open = accept_count[COUNT_W-1:0] - retire_count[COUNT_W-1:0];
  assign dispatch_age  = {1'b0, dispatch_index - retire_count[ENTRY_W-1:0]};

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!chk_armed) !rst_n || occupancy <= COUNT_W'(DEPTH));

  a_accept_after_reserve :
  assert property (@(posedge clk) disable iff (!chk_armed) !rst_n || accepted_open <= occupancy);

  // Only reservations whose descriptor is not accepted are given back
  a_cancel_unaccepted :
  assert property (@(posedge clk) disable iff (!chk_armed)
      rst_n && cancel != 2'd0 |-> !reserve && occupancy - accepted_open >= COUNT_W'(cancel));

  a_no_reserve_when_full :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && reserve |-> occupancy < COUNT_W'(DEPTH));

  // ===========================================================================
  // Entries
  // ===========================================================================
  // An entry is dispatched once, only after its descriptor was accepted, and
  // gets at most one result before it retires.
  a_dispatch_once :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && dispatch |-> !dispatched[dispatch_index]);

  a_dispatch_accepted :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && dispatch |-> dispatch_age < accepted_open);

  a_result_once :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && result_valid |-> waiting[result_index] && dispatched[result_index]);

  a_retire_complete :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && retire |-> head_valid);

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && retire |-> head_entry == retire_count[ENTRY_W-1:0] && accepted_open != '0);

  a_waiting_dispatched :
  assert property (@(posedge clk) disable iff (!chk_armed) !rst_n || (waiting & ~dispatched) == '0);

  a_no_job_at_abort :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && dispatch && dispatch_wait |-> !abort_pulse);

  a_dispatch_wait_known :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && dispatch |-> !$isunknown(
      dispatch_wait
  ));

endmodule
