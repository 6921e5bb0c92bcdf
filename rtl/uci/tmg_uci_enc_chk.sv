// ---------------------------------------------------------------------------
// tmg_uci_enc_chk.sv : UCI encoder handshake and completion checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_uci_enc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         job_valid,
    input logic         job_ready,
    input logic [274:0] job_data,
    input logic         res_valid,
    input logic         res_ready,
    input logic [214:0] res_data,
    input logic         abort_np,
    input logic         wdog_pulse,
    input logic         pay_rd_req_valid,
    input logic         pay_rd_req_ready,
    input logic [ 39:0] pay_rd_req_addr,
    input logic [ 13:0] pay_rd_req_bytes,
    input logic         pay_rd_rsp_valid,
    input logic         pay_rd_rsp_ready,
    input logic         pay_rd_rsp_last,
    input logic [  1:0] pay_rd_rsp_err,
    input logic         out_wr_req_valid,
    input logic         out_wr_req_ready,
    input logic [ 39:0] out_wr_req_addr,
    input logic [  9:0] out_wr_req_beats,
    input logic         out_wr_dat_valid,
    input logic         out_wr_dat_ready,
    input logic [127:0] out_wr_dat_data,
    input logic [ 15:0] out_wr_dat_strb,
    input logic         out_wr_dat_last,
    input logic         out_wr_rsp_valid,
    input logic [  1:0] out_wr_rsp_err,
    input logic         uci_cc_req_valid,
    input logic         uci_cc_req_ready,
    input logic [  3:0] uci_cc_req_log2n,
    input logic [ 10:0] uci_cc_req_k,
    input logic [ 13:0] uci_cc_req_e,
    input logic [  1:0] uci_cc_req_npc,
    input logic         uci_cc_done_pulse,
    input logic         busy,
    // output FIFO head and its discard after a stop
    input logic         fifo_valid,
    input logic         fifo_discard
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  `include "tmg_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  localparam integer BURST_BEATS = 8;

  // ===========================================================================
  // Shadow counts
  // ===========================================================================
  logic        job_open;
  logic        read_open;
  logic        build_open;
  logic [10:0] writes_open;
  logic [10:0] beats_owed;
  logic        burst_open;
  logic [ 3:0] burst_beats;
  logic        stopped;
  logic        stop_seen;
  logic        read_waiting;
  logic        write_waiting;
  logic        build_waiting;
  logic        read_new;
  logic        write_new;
  logic        build_new;

  // Abort, expiry or an error response of a job that has no result yet
  assign stop_seen = job_open && !res_valid && (abort_np
      || (out_wr_rsp_valid && out_wr_rsp_err[1])
      || (pay_rd_rsp_valid && pay_rd_rsp_ready && pay_rd_rsp_last && pay_rd_rsp_err[1]));

  // A request offered in a cycle that does not continue a waiting one
  assign read_new  = pay_rd_req_valid && !read_waiting;
  assign write_new = out_wr_req_valid && !write_waiting;
  assign build_new = uci_cc_req_valid && !build_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open      <= 1'b0;
      read_open     <= 1'b0;
      build_open    <= 1'b0;
      writes_open   <= '0;
      beats_owed    <= '0;
      burst_beats   <= '0;
      stopped       <= 1'b0;
      read_waiting  <= 1'b0;
      write_waiting <= 1'b0;
      build_waiting <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_open <= 1'b1;
      end else if (res_valid && res_ready) begin
        job_open <= 1'b0;
      end
      if (job_valid && job_ready) begin
        stopped <= 1'b0;
      end else if (stop_seen || wdog_pulse) begin
        stopped <= 1'b1;
      end
      read_waiting  <= pay_rd_req_valid && !pay_rd_req_ready;
      write_waiting <= out_wr_req_valid && !out_wr_req_ready;
      build_waiting <= uci_cc_req_valid && !uci_cc_req_ready;
      if (pay_rd_req_valid && pay_rd_req_ready) begin
        read_open <= 1'b1;
      end else if (pay_rd_rsp_valid && pay_rd_rsp_ready && pay_rd_rsp_last) begin
        read_open <= 1'b0;
      end
      if (uci_cc_req_valid && uci_cc_req_ready) begin
        build_open <= 1'b1;
      end else if (uci_cc_done_pulse) begin
        build_open <= 1'b0;
      end
      writes_open <= writes_open + 11'(out_wr_req_valid && out_wr_req_ready)
          - 11'(out_wr_rsp_valid);
      beats_owed <= beats_owed
          + ((out_wr_req_valid && out_wr_req_ready) ? 11'(out_wr_req_beats) : 11'd0)
          - 11'(out_wr_dat_valid && out_wr_dat_ready);
      if (out_wr_dat_valid && out_wr_dat_ready) begin
        burst_beats <= out_wr_dat_last ? 4'd0 : burst_beats + 4'd1;
      end
    end
  end

  // ===========================================================================
  // Jobs and results
  // ===========================================================================
  a_job_held :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job_data));

  a_job_uci :
  assert property (job_valid |-> job_data[J_TYPE_LSB+:4] == JOB_UCI);

  a_job_one_at_a_time :
  assert property (job_ready |-> !job_open && !busy);

  a_result_held :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_data));

  a_result_in_job :
  assert property (res_valid |-> job_open && busy);

  // A record follows every write response of the output, the payload read
  // and the table build
  a_result_quiet :
  assert property (res_valid |-> !read_open && !build_open && (writes_open == '0)
      && (beats_owed == '0) && !pay_rd_req_valid && !out_wr_req_valid && !uci_cc_req_valid);

  a_result_fields :
  assert property (res_valid |-> (res_data[Q_ENGINE_LSB+:2] == ENG_NONE)
      && !res_data[Q_FOUND_LSB] && (res_data[RESULT_W-1:Q_RNTI_IDX_LSB] == '0)
      && ((res_data[Q_STATUS_LSB+:8] == ST_OK) || (res_data[Q_STATUS_LSB+:8] == ST_ABORTED)
      || (res_data[Q_STATUS_LSB+:8] == ST_ERR_WATCHDOG)
      || (res_data[Q_STATUS_LSB+:8] == ST_ERR_RD_SLVERR)
      || (res_data[Q_STATUS_LSB+:8] == ST_ERR_RD_DECERR)
      || (res_data[Q_STATUS_LSB+:8] == ST_ERR_WR_SLVERR)
      || (res_data[Q_STATUS_LSB+:8] == ST_ERR_WR_DECERR)));

  a_wdog_single :
  assert property (wdog_pulse |-> job_open ##1 !wdog_pulse);

  // ===========================================================================
  // Payload read client
  // ===========================================================================
  a_read_held :
  assert property (pay_rd_req_valid && !pay_rd_req_ready |=> pay_rd_req_valid && $stable(
      {pay_rd_req_addr, pay_rd_req_bytes}
  ));

  a_read_one :
  assert property (pay_rd_req_valid |-> !read_open && job_open
      && (pay_rd_req_bytes >= 14'd2) && (pay_rd_req_bytes <= 14'd214));

  a_read_taken :
  assert property (read_open |-> pay_rd_rsp_ready);

  // ===========================================================================
  // Output write client
  // ===========================================================================
  a_write_held :
  assert property (out_wr_req_valid && !out_wr_req_ready |=> out_wr_req_valid && $stable(
      {out_wr_req_addr, out_wr_req_beats}
  ));

  a_write_request :
  assert property (out_wr_req_valid |-> job_open && (out_wr_req_addr[3:0] == 4'd0)
      && (out_wr_req_beats != '0) && (out_wr_req_beats <= 10'(BURST_BEATS)));

  a_data_held :
  assert property (out_wr_dat_valid && !out_wr_dat_ready |=> out_wr_dat_valid && $stable(
      {out_wr_dat_data, out_wr_dat_strb, out_wr_dat_last}
  ));

  // Beats only for requested bursts, and no beat of a burst waits
  a_data_owed :
  assert property (out_wr_dat_valid |-> (beats_owed != '0));

  a_data_ready_owed :
  assert property ((beats_owed != '0) |-> out_wr_dat_valid);

  a_data_last :
  assert property (out_wr_dat_valid && out_wr_dat_last |-> (burst_beats < 4'(BURST_BEATS)));

  a_data_strobe :
  assert property (out_wr_dat_valid && !out_wr_dat_last |-> out_wr_dat_strb == 16'hFFFF);

  a_response_expected :
  assert property (out_wr_rsp_valid |-> (writes_open != '0));

  // ===========================================================================
  // Stop of a job
  // ===========================================================================
  // From the cycle after an abort, expiry or error no new request is offered.
  // The watchdog pulse leaves one cycle after its expiry, so it counts at once.
  a_nothing_after_stop :
  assert property ((stopped || wdog_pulse) |-> !read_new && !write_new && !build_new);

  // A burst that waits for the DMA or owes beats takes them from the FIFO
  // head, so no beat is discarded before it is sent
  a_no_discard_while_owed :
  assert property (fifo_valid && fifo_discard |-> !out_wr_req_valid && (beats_owed == '0));

  // ===========================================================================
  // Code construction request
  // ===========================================================================
  a_build_held :
  assert property (uci_cc_req_valid && !uci_cc_req_ready |=> uci_cc_req_valid && $stable(
      {uci_cc_req_log2n, uci_cc_req_k, uci_cc_req_e, uci_cc_req_npc}
  ));

  a_build_one :
  assert property (uci_cc_req_valid |-> !build_open && job_open
      && (uci_cc_req_log2n >= 4'd5) && (uci_cc_req_log2n <= 4'd10)
      && ((uci_cc_req_npc == 2'd0) || (uci_cc_req_npc == 2'd3)));

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!chk_armed) !rst_n |-> !job_ready
      && !pay_rd_rsp_ready);

  // Unused
  wire unused_chk = &{1'b0, out_wr_dat_data, pay_rd_rsp_err[0], out_wr_rsp_err[0]};

endmodule
