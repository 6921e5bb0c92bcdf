// ---------------------------------------------------------------------------
// tmg_codecon_chk.sv : code construction protocol and table checks
// ---------------------------------------------------------------------------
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
    input wire         tbl_valid,
    input wire [  1:0] tbl_target,
    input wire [  1:0] tbl_sel,
    input wire [  7:0] tbl_addr,
    input wire [131:0] tbl_data,
    input wire         cc_done_pulse
);

  `include "tmg_defs.vh"

  // Longest build, under 80 cycles: all 62 sequence rows scanned at N = 512,
  // then 8 frozen groups and the pipeline
  localparam integer BUILD_LIMIT = 100;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  logic         accept;
  logic         busy;
  logic [  1:0] target;
  logic [ 10:0] k;
  logic [  5:0] rows;
  logic [  3:0] groups;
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

  assign accept = cc_req_valid && cc_req_ready;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
    end else if (cc_done_pulse) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      target           <= cc_req_target;
      k                <= cc_req_k;
      rows             <= 6'd1 << (cc_req_log2n - 4'd4);
      groups           <= (cc_req_log2n > 4'd6) ? 4'd1 << (cc_req_log2n - 4'd6) : 4'd1;
      info_written     <= '0;
      rows_written     <= '0;
      constant_written <= 1'b0;
      info_positions   <= '0;
      build_cycles     <= '0;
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
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req_valid && !cc_req_ready |=> cc_req_valid
      && $stable(
      {cc_req_target, cc_req_type, cc_req_log2n, cc_req_k, cc_req_e}
  ));

  // Decode tables only, with at least one payload bit
  a_request_domain :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req_valid |-> ((cc_req_type == JOB_DCI) || (cc_req_type == JOB_PBCH))
      && (cc_req_log2n >= 4'd5) && (cc_req_log2n <= 4'd9)
      && (cc_req_k > 11'd24) && (cc_req_k <= 11'd164)
      && ({5'd0, cc_req_k} <= (16'd1 << cc_req_log2n))
      && ({3'd0, cc_req_k} <= cc_req_e) && (cc_req_e <= 14'd8192));

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy || cc_done_pulse);

  // ===========================================================================
  // Table writes
  // ===========================================================================
  a_write_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_valid |-> busy && !accept);

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_valid |-> tbl_target == target);

  a_write_select :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_valid |-> tbl_sel != 2'd3);

  // Lanes past K carry zero
  a_info_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_info |-> info_lanes[0] && (lane_written == '0)
      && ((tbl_data[33+:33] == '0) || info_lanes[1])
      && ((tbl_data[66+:33] == '0) || info_lanes[2])
      && ((tbl_data[99+:33] == '0) || info_lanes[3]));

  a_frozen_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_frozen |-> (tbl_addr < {4'd0, groups}) && !rows_written[{tbl_addr[3:0], 2'd0}]
      && (tbl_data[16+:17] == '0) && (tbl_data[49+:17] == '0)
      && (tbl_data[82+:17] == '0) && (tbl_data[115+:17] == '0));

  a_constant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_constant |-> (tbl_addr == 8'd0) && !constant_written && (tbl_data[131:24] == '0));

  // ===========================================================================
  // Completion
  // ===========================================================================
  a_done_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) cc_done_pulse |-> busy && !tbl_valid);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_done_pulse |-> constant_written
      && (rows_written == ((64'd1 << rows) - 64'd1))
      && ($countones(
      info_written
  ) == 32'(k)));

  // Every frozen row written, the information positions number exactly K
  a_done_positions :
  assert property (@(posedge clk) disable iff (!rst_n) cc_done_pulse |-> info_positions == k);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> build_cycles < 9'(BUILD_LIMIT));

  a_ready_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !cc_done_pulse |-> !cc_req_ready);

endmodule

`default_nettype wire
