// ---------------------------------------------------------------------------
// tmg_llr_store_chk.sv : store arbitration and response timing checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_llr_store_chk #(
    parameter int RD_LATENCY = 3,
    parameter int LOADERS = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 st_wr_valid,
    input logic                 st_wr_ready,
    input logic [          2:0] st_wr_slot,
    input logic [          4:0] st_wr_row,
    input logic [         95:0] st_wr_data,
    input logic [  LOADERS-1:0] ld_req_valid,
    input logic [  LOADERS-1:0] ld_req_ready,
    input logic [3*LOADERS-1:0] ld_req_slot,
    input logic [5*LOADERS-1:0] ld_req_row,
    input logic [  LOADERS-1:0] ld_rsp_valid,
    input logic [  LOADERS-1:0] ld_rsp_corrected,
    input logic [  LOADERS-1:0] ld_rsp_uncorrectable,
    input logic                 ecc_event_valid,
    input logic [          1:0] ecc_event_loader,
    input logic                 ecc_event_uncorrectable,
    input logic                 ram_ce,
    input logic                 ram_we,
    input logic                 inject_arm,
    input logic                 inject_taken_pulse
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // Checks start with the first reset, because the registers hold anything
  // before it. The flag needs its initial value for that.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // ===========================================================================
  // Requests
  // ===========================================================================
  // Hold properties also sample rst_n in the antecedent. A sender may drop
  // its request in the last reset cycle, where disable iff already sees the
  // reset released.
  a_write_hold :
  assert property (disable iff (!checking)
    rst_n && st_wr_valid && !st_wr_ready |=> st_wr_valid && $stable(
      {st_wr_slot, st_wr_row, st_wr_data}
  ));

  // One access a cycle, and the RAM sees exactly the accepted one
  a_one_access :
  assert property (disable iff (!checking) $onehot0(
      {st_wr_valid && st_wr_ready, ld_req_valid & ld_req_ready}
  ));

  a_ram_access :
  assert property (disable iff (!checking)
    ram_ce == ((st_wr_valid && st_wr_ready) || |(ld_req_valid & ld_req_ready)) &&
    (ram_we == (st_wr_valid && st_wr_ready)));

  a_ready_only_granted :
  assert property (disable iff (!checking)
    ((st_wr_ready && !st_wr_valid) || |(ld_req_ready & ~ld_req_valid)) == 1'b0);

  // Round robin over the drain and the loaders: a request waits while at
  // most one row of each other port is taken, three cycles in all
  a_write_served :
  assert property (disable iff (!checking)
    rst_n && st_wr_valid && !st_wr_ready ##1 st_wr_valid && !st_wr_ready ##1
      st_wr_valid && !st_wr_ready |=> st_wr_ready);

  // A port that has taken a row is passed over until every port that was
  // waiting then has had its own
  logic [LOADERS:0] port_valid;
  logic [LOADERS:0] port_ready;

  assign port_valid = {ld_req_valid, st_wr_valid};
  assign port_ready = {ld_req_ready, st_wr_ready};

  for (genvar taken = 0; taken <= LOADERS; taken++) begin : g_taken
    for (genvar waiting = 0; waiting <= LOADERS; waiting++) begin : g_waiting
      if (taken != waiting) begin : g_pair
        a_no_overtake :
        assert property (disable iff (!checking)
          port_valid[taken] && port_ready[taken] && port_valid[waiting] |=>
            !port_ready[taken] until port_ready[waiting]);
      end
    end
  end

  a_reset_quiet :
  assert property (!rst_n |-> !st_wr_ready && ld_req_ready == '0 && ld_rsp_valid == '0 &&
      !ecc_event_valid);

  // ===========================================================================
  // Loader responses
  // ===========================================================================
  // $stable and $past in this loop take part-selects of the ports only. The
  // coverage simulator keeps one stored copy for a signal declared inside a
  // generate loop and gives every loader the copy of loader 0.
  for (genvar loader = 0; loader < LOADERS; loader++) begin : g_loader
    a_request_hold :
    assert property (disable iff (!checking)
      rst_n && ld_req_valid[loader] && !ld_req_ready[loader] |=> ld_req_valid[loader] &&
        $stable(
        {ld_req_slot[3*loader+:3], ld_req_row[5*loader+:5]}
    ));

    a_request_served :
    assert property (disable iff (!checking)
      rst_n && ld_req_valid[loader] && !ld_req_ready[loader] ##1
        ld_req_valid[loader] && !ld_req_ready[loader] ##1
        ld_req_valid[loader] && !ld_req_ready[loader] |=> ld_req_ready[loader]);


    a_response_follows :
    assert property (disable iff (!checking)
      ld_req_valid[loader] && ld_req_ready[loader] |-> ##RD_LATENCY ld_rsp_valid[loader]);

    a_response_requested :
    assert property (disable iff (!checking) ld_rsp_valid[loader] |-> $past(
        ld_req_valid[loader] && ld_req_ready[loader], RD_LATENCY
    ));

    a_flags_with_response :
    assert property (disable iff (!checking)
      (ld_rsp_corrected[loader] || ld_rsp_uncorrectable[loader]) |-> ld_rsp_valid[loader] &&
        !(ld_rsp_corrected[loader] && ld_rsp_uncorrectable[loader]));
  end

  a_event_with_response :
  assert property (disable iff (!checking)
    ecc_event_valid == |(ld_rsp_corrected | ld_rsp_uncorrectable) &&
    ecc_event_uncorrectable == |ld_rsp_uncorrectable);

  // The event names the loader whose response carries it
  a_event_loader :
  assert property (disable iff (!checking)
    ecc_event_valid |-> ecc_event_loader < 2'(LOADERS) && ld_rsp_valid[ecc_event_loader]);

  a_one_response :
  assert property (disable iff (!checking) $onehot0(ld_rsp_valid));

  // ===========================================================================
  // Injection
  // ===========================================================================
  // Every write accepted while armed takes the injection, in its own cycle
  a_inject_taken :
  assert property (disable iff (!checking)
    inject_taken_pulse == (st_wr_valid && st_wr_ready && inject_arm));

endmodule
