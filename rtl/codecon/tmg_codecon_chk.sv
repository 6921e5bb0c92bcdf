// ---------------------------------------------------------------------------
// tmg_codecon_chk.sv : code construction protocol and table checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

`default_nettype none

module tmg_codecon_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         cc_req_valid,
    input wire         cc_req_ready,
    input wire [  1:0] cc_req_target,
    input wire [  3:0] cc_req_type,
    input wire [  3:0] cc_req_log2n,
    input wire [ 10:0] cc_req_k,
    input wire [ 13:0] cc_req_e,
    input wire         uci_cc_req_valid,
    input wire         uci_cc_req_ready,
    input wire [  3:0] uci_cc_req_log2n,
    input wire [ 10:0] uci_cc_req_k,
    input wire [ 13:0] uci_cc_req_e,
    input wire [  1:0] uci_cc_req_npc,
    input wire         tbl_valid,
    input wire [  1:0] tbl_target,
    input wire [  1:0] tbl_sel,
    input wire [  7:0] tbl_addr,
    input wire [131:0] tbl_data,
    input wire         cc_done_pulse,
    input wire         uci_cc_done_pulse
);

  `include "tmg_defs.vh"

  `TMG_CHK_ARMED(clk, rst_n)

  // Longest decode build, under 80 cycles: all 62 sequence rows scanned at
  // N = 512, then 8 frozen groups and the pipeline. A UCI build scans up to
  // 64 rows and writes 16 groups and the PC word.
  localparam integer BUILD_LIMIT = 100;
  localparam integer UCI_BUILD_LIMIT = 120;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  logic         accept;
  logic         accept_sched;
  logic         accept_uci;
  logic         busy;
  logic         uci;
  logic [  1:0] target;
  logic [ 10:0] k;
  logic [  6:0] rows;
  logic [  4:0] groups;
  logic         pc_written;
  logic         write_pc;
  logic [255:0] info_written;
  logic [ 63:0] rows_written;
  logic         constant_written;
  logic [ 10:0] info_positions;
  logic [  8:0] build_cycles;
  logic         write_info;
  logic         write_frozen;
  logic         write_constant;
  logic [  3:0] info_lanes;
  logic [  3:0] row_lanes;
  logic [  3:0] lane_written;
  logic [  6:0] lane_positions;
  logic [  1:0] uci_bp_builds;
  logic [  2:0] uci_scl_builds;

  assign accept_sched = cc_req_valid && cc_req_ready;
  assign accept_uci = uci_cc_req_valid && uci_cc_req_ready;
  assign accept = accept_sched || accept_uci;
  assign write_pc = tbl_valid && (tbl_sel == TBL_PC[1:0]);
  assign write_info = tbl_valid && (tbl_sel == TBL_INFO[1:0]);
  assign write_frozen = tbl_valid && (tbl_sel == TBL_FROZEN[1:0]);
  assign write_constant = tbl_valid && (tbl_sel == TBL_CONST[1:0]);

  // Lanes that hold an entry below K or a row below N/16
  always_comb begin
    lane_positions = '0;
    for (int lane = 0; lane < 4; lane++) begin
      info_lanes[lane]   = ({tbl_addr, 2'(lane)} < 10'(k));
      row_lanes[lane]    = ({tbl_addr, 2'(lane)} < 10'(rows));
      lane_written[lane] = info_lanes[lane] && info_written[{tbl_addr[5:0], 2'(lane)}];
      if (row_lanes[lane]) begin
        lane_positions += 7'(16 - $countones(tbl_data[33*lane+:16]));
      end
    end
  end

  // Builds taken while the UCI request waits, saturating one past the
  // bound so that an extra build shows
  always_ff @(posedge clk) begin
    if (!rst_n || !uci_cc_req_valid || accept_uci) begin
      uci_bp_builds  <= '0;
      uci_scl_builds <= '0;
    end else if (accept_sched && (cc_req_target == CC_TARGET_BP)) begin
      if (uci_bp_builds != 2'd3) begin
        uci_bp_builds <= uci_bp_builds + 2'd1;
      end
    end else if (accept_sched) begin
      if (uci_scl_builds != 3'd5) begin
        uci_scl_builds <= uci_scl_builds + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
    end else if (cc_done_pulse || uci_cc_done_pulse) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      uci <= accept_uci;
      target <= accept_uci ? CC_TARGET_UCI : cc_req_target;
      k <= accept_uci ? uci_cc_req_k : cc_req_k;
      rows <= 7'd1 << ((accept_uci ? uci_cc_req_log2n : cc_req_log2n) - 4'd4);
      groups           <= ((accept_uci ? uci_cc_req_log2n : cc_req_log2n) > 4'd6)
          ? 5'd1 << ((accept_uci ? uci_cc_req_log2n : cc_req_log2n) - 4'd6) : 5'd1;
      info_written <= '0;
      rows_written <= '0;
      constant_written <= 1'b0;
      pc_written <= 1'b0;
      info_positions <= '0;
      build_cycles <= '0;
    end else begin
      build_cycles <= build_cycles + 9'd1;
      for (int lane = 0; lane < 4; lane++) begin
        if (write_info && info_lanes[lane]) begin
          info_written[{tbl_addr[5:0], 2'(lane)}] <= 1'b1;
        end
        if (write_frozen && row_lanes[lane]) begin
          rows_written[{tbl_addr[3:0], 2'(lane)}] <= 1'b1;
        end
      end
      if (write_frozen) begin
        info_positions <= info_positions + 11'(lane_positions);
      end
      if (write_constant) begin
        constant_written <= 1'b1;
      end
      if (write_pc) begin
        pc_written <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================
  // The scheduler may replace a waiting BP request by an SCL request, and
  // holds every other request until it is taken
  a_request_held :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_req_valid && !cc_req_ready && (cc_req_target != CC_TARGET_BP) |=> cc_req_valid
      && $stable(
      {cc_req_target, cc_req_type, cc_req_log2n, cc_req_k, cc_req_e}
  ));

  a_request_bp_held :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_req_valid && !cc_req_ready && (cc_req_target == CC_TARGET_BP) |=> cc_req_valid
      && ($stable(
      {cc_req_target, cc_req_type, cc_req_log2n, cc_req_k, cc_req_e}
  ) || (cc_req_target != CC_TARGET_BP)));

  // Decode tables only, with at least one payload bit
  a_request_domain :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_req_valid |-> ((cc_req_type == JOB_DCI) || (cc_req_type == JOB_PBCH))
      && (cc_req_log2n >= 4'd5) && (cc_req_log2n <= 4'd9)
      && (cc_req_k > 11'd24) && (cc_req_k <= 11'd164)
      && ({5'd0, cc_req_k} <= (16'd1 << cc_req_log2n))
      && ({3'd0, cc_req_k} <= cc_req_e) && (cc_req_e <= 14'd8192));

  a_uci_request_held :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      uci_cc_req_valid && !uci_cc_req_ready |=> uci_cc_req_valid
      && $stable(
      {uci_cc_req_log2n, uci_cc_req_k, uci_cc_req_e, uci_cc_req_npc}
  ));

  // K_r + n_PC positions, n_PC of 0 or 3, within N and E_r
  a_uci_request_domain :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      uci_cc_req_valid |-> (uci_cc_req_log2n >= 4'd5) && (uci_cc_req_log2n <= 4'd10)
      && ((uci_cc_req_npc == 2'd0) || (uci_cc_req_npc == 2'd3))
      && (uci_cc_req_k > 11'(uci_cc_req_npc)) && (uci_cc_req_k <= 11'd1024)
      && ({5'd0, uci_cc_req_k} <= (16'd1 << uci_cc_req_log2n))
      && ({3'd0, uci_cc_req_k} <= uci_cc_req_e) && (uci_cc_req_e <= 14'd8192));

  // Decode targets only on the scheduler's port
  a_request_target :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_req_valid |-> (cc_req_target == CC_TARGET_SCL) || (cc_req_target == CC_TARGET_BP)
      || (cc_req_target == CC_TARGET_SCL1));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) !(accept_sched && accept_uci));

  // SCL builds before a UCI request that has not yet waited through four
  // SCL builds, and BP builds before one that has not waited through two BP
  // builds
  a_scl_before_young_uci :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      accept_uci && cc_req_valid && (cc_req_target != CC_TARGET_BP) |-> (uci_scl_builds >= 3'd4));

  a_bp_before_young_uci :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      accept_uci && cc_req_valid && (cc_req_target == CC_TARGET_BP) |-> (uci_bp_builds >= 2'd2));

  a_aged_uci_before_scl :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      accept_sched && (cc_req_target != CC_TARGET_BP) && uci_cc_req_valid
      |-> (uci_scl_builds < 3'd4));

  a_aged_uci_before_bp :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      accept_sched && (cc_req_target == CC_TARGET_BP) && uci_cc_req_valid |-> (uci_bp_builds < 2'd2));

  // A UCI request waits for the build in progress, two BP builds and four
  // SCL builds at most
  a_uci_wait_bound :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      uci_cc_req_valid |-> (uci_bp_builds <= 2'd2) && (uci_scl_builds <= 3'd4));

  // A free unit takes a waiting request at once
  a_request_taken :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      (cc_req_valid || uci_cc_req_valid) && (!busy || cc_done_pulse || uci_cc_done_pulse)
      |-> accept);

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      accept |-> !busy || cc_done_pulse || uci_cc_done_pulse);

  // ===========================================================================
  // Table writes
  // ===========================================================================
  a_write_in_build :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) tbl_valid |-> busy && !accept);

  a_write_target :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) tbl_valid |-> tbl_target == target);

  // The UCI target marks exactly the UCI builds
  a_write_routing :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      tbl_valid |-> ((tbl_target == CC_TARGET_UCI) == uci));

  // Decode builds write frozen, info and constant words, UCI builds frozen
  // and PC words
  a_write_select :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      tbl_valid |-> (uci ? (write_frozen || write_pc) : !write_pc));

  a_pc_once :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      write_pc |-> (tbl_addr == 8'd0) && !pc_written && (tbl_data[131:99] == '0)
      && ((tbl_data[32] && tbl_data[65] && tbl_data[98]) || (tbl_data[98:0] == '0)));

  // Lanes past K carry zero
  a_info_address :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      write_info |-> info_lanes[0] && (lane_written == '0)
      && ((tbl_data[33+:33] == '0) || info_lanes[1])
      && ((tbl_data[66+:33] == '0) || info_lanes[2])
      && ((tbl_data[99+:33] == '0) || info_lanes[3]));

  a_frozen_address :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      write_frozen |-> (tbl_addr < {3'd0, groups}) && !rows_written[{tbl_addr[3:0], 2'd0}]
      && (tbl_data[16+:17] == '0) && (tbl_data[49+:17] == '0)
      && (tbl_data[82+:17] == '0) && (tbl_data[115+:17] == '0));

  a_constant_once :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      write_constant |-> (tbl_addr == 8'd0) && !constant_written && (tbl_data[131:24] == '0));

  // ===========================================================================
  // Completion
  // ===========================================================================
  a_done_in_build :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_done_pulse |-> busy && !uci && !tbl_valid);

  a_uci_done_in_build :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      uci_cc_done_pulse |-> busy && uci && !tbl_valid);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_done_pulse |-> constant_written
      && (rows_written == ((65'd1 << rows) - 65'd1))
      && ($countones(
      info_written
  ) == 32'(k)));

  a_uci_done_complete :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      uci_cc_done_pulse |-> pc_written && (rows_written == ((65'd1 << rows) - 65'd1)));

  // Every frozen row written, the information positions number exactly K
  a_done_positions :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      cc_done_pulse || uci_cc_done_pulse |-> info_positions == k);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      busy |-> build_cycles < 9'(uci ? UCI_BUILD_LIMIT : BUILD_LIMIT));

  a_ready_while_busy :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      busy && !cc_done_pulse && !uci_cc_done_pulse |-> !cc_req_ready && !uci_cc_req_ready);

endmodule

`default_nettype wire
