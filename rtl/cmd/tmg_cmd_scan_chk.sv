// ---------------------------------------------------------------------------
// tmg_cmd_scan_chk.sv : occasion scan and read sharing checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_scan_chk #(
    parameter int CREDITS = 4,
    parameter int GROUPS  = 48
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cancel,
    input logic              start,
    input logic [       5:0] start_count,
    input logic              done_pulse,
    input logic [       1:0] scan_state,
    input logic              fetch_req_valid,
    input logic              fetch_req_ready,
    input logic [      39:0] fetch_req_addr,
    input logic              stop,
    input logic [       1:0] scan_withdrawn,
    input logic              scan_req_valid,
    input logic              scan_req_ready,
    input logic [      39:0] scan_req_addr,
    input logic              rd_req_valid,
    input logic              rd_req_ready,
    input logic              rd_rsp_valid,
    input logic              rd_rsp_ready,
    input logic              rd_rsp_last,
    input logic              tag_valid,
    input logic              tag_ready,
    input logic [       2:0] in_flight,
    input logic              consume,
    input logic              match_write,
    input logic [       5:0] match_position,
    input logic              selecting,
    input logic [GROUPS-1:0] hit,
    input logic [GROUPS-1:0] open_groups
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Read client sharing
  // ===========================================================================
  // A stop takes waiting requests back. The fetch has a stop of its own,
  // checked by the command processor's checker.
  a_fetch_req_hold :
  assert property (fetch_req_valid && !fetch_req_ready |=> !fetch_req_valid || $stable(
      fetch_req_addr
  ));

  a_scan_req_hold :
  assert property (scan_req_valid && !scan_req_ready && !stop |=> stop ||
      scan_req_valid && $stable(scan_req_addr));

  a_no_take_in_stop :
  assert property (stop |-> !rd_req_valid);

  a_one_grant :
  assert property (!(fetch_req_ready && scan_req_ready));

  a_owner_room :
  assert property (rd_req_valid |-> tag_ready);

  a_response_owned :
  assert property (rd_rsp_valid |-> tag_valid);

  // ===========================================================================
  // Scan
  // ===========================================================================
  // Issued reads of one scan, counted from its start to its done pulse
  logic [6:0] issued_reg;
  logic [6:0] written_reg;
  logic [5:0] count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_reg  <= '0;
      written_reg <= '0;
      count_reg   <= '0;
    end else if (start) begin
      issued_reg  <= '0;
      written_reg <= '0;
      count_reg   <= start_count;
    end else begin
      issued_reg  <= issued_reg + 7'(scan_req_valid && scan_req_ready) - 7'(scan_withdrawn);
      written_reg <= written_reg + 7'(match_write);
    end
  end

  a_credits :
  assert property (in_flight <= 3'(CREDITS));

  a_start_idle :
  assert property (start |-> scan_state == 2'd0 && !cancel);

  a_start_count :
  assert property (start |-> start_count >= 6'd1 && start_count <= 6'(GROUPS));

  a_done_complete :
  assert property (done_pulse |-> written_reg == 7'(count_reg) && issued_reg == 7'(count_reg));

  a_issue_bounded :
  assert property (scan_state == 2'd1 |-> issued_reg <= 7'(count_reg));

  a_write_position :
  assert property (match_write |-> match_position < 6'(GROUPS) && match_position < count_reg);

  a_one_open_hit :
  assert property (selecting |-> $onehot0(hit));

  a_consume_accounted :
  assert property (consume |-> in_flight != '0);

endmodule
