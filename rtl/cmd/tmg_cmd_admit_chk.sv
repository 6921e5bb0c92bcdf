// ---------------------------------------------------------------------------
// tmg_cmd_admit_chk.sv : admission order, roles and cache use checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_admit_chk #(
    parameter int DEPTH   = 16,
    parameter int ENTRY_W = 4,
    parameter int JOB_W   = 275
) (
    input logic               clk,
    input logic               rst_n,
    input logic               aborting,
    input logic               dispatch,
    input logic [ENTRY_W-1:0] dispatch_entry,
    input logic               admit,
    input logic [ENTRY_W-1:0] admit_entry,
    input logic               admit_follower,
    input logic               scan_start_valid,
    input logic               in_occasion,
    input logic               send_valid,
    input logic               send_ready,
    input logic [  JOB_W-1:0] send_data,
    input logic               release_valid,
    input logic [ENTRY_W-1:0] release_entry,
    input logic               resend_valid,
    input logic [ENTRY_W-1:0] resend_entry,
    input logic               head_valid,
    input logic [ENTRY_W-1:0] head_entry,
    input logic [  DEPTH-1:0] admitted,
    input logic [  DEPTH-1:0] follows,
    input logic [  DEPTH-1:0] resolved,
    input logic               retire,
    input logic               cache_wr_valid,
    input logic               cache_wr_ready,
    input logic               cache_rd_valid,
    input logic               cache_rd_ready,
    input logic               cache_rd_done_pulse
);

  localparam int J_ROB_LSB = 1;
  localparam int J_RNTI_CNT_LSB = 54;

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Admission in ring order
  // ===========================================================================
  // Entries are given out in fetch order, so the n-th dispatch and the n-th
  // admission name the same entry, and an entry is admitted once.
  logic [ENTRY_W-1:0] next_dispatch_reg;
  logic [ENTRY_W-1:0] next_admit_reg;
  logic               reads_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_dispatch_reg <= '0;
      next_admit_reg    <= '0;
      reads_open_reg    <= 1'b0;
    end else begin
      if (dispatch) begin
        next_dispatch_reg <= next_dispatch_reg + 1'b1;
      end
      if (admit) begin
        next_admit_reg <= next_admit_reg + 1'b1;
      end
      if (cache_rd_valid && cache_rd_ready) begin
        reads_open_reg <= 1'b1;
      end else if (cache_rd_done_pulse) begin
        reads_open_reg <= 1'b0;
      end
    end
  end

  a_dispatch_order :
  assert property (dispatch |-> dispatch_entry == next_dispatch_reg);

  a_admit_order :
  assert property (admit |-> admit_entry == next_admit_reg && !admitted[admit_entry]);

  a_scan_between_occasions :
  assert property (scan_start_valid |-> !in_occasion);

  // ===========================================================================
  // Jobs
  // ===========================================================================
  // An abort does not withdraw an offer
  a_send_hold :
  assert property (send_valid && !send_ready |=> send_valid && $stable(send_data));

  a_no_offer_after_abort :
  assert property ($rose(send_valid) |-> !$past(aborting));

  a_send_admitted :
  assert property (send_valid |-> admitted[send_data[J_ROB_LSB+:ENTRY_W]]);

  a_send_rnti_count :
  assert property (send_valid |-> send_data[J_RNTI_CNT_LSB+:3] inside {[3'd1 : 3'd4]});

  a_follower_not_sent_at_admission :
  assert property (admit && admit_follower |-> !(send_valid && send_ready));

  a_release_resend_apart :
  assert property (!(release_valid && resend_valid && release_entry == resend_entry));

  a_resend_follower_head :
  assert property (resend_valid |-> resend_entry == head_entry && follows[head_entry]);

  // ===========================================================================
  // Head and cache
  // ===========================================================================
  a_head_admitted :
  assert property (head_valid |-> admitted[head_entry]);

  a_head_follower_resolved :
  assert property (head_valid && follows[head_entry] |-> resolved[head_entry]);

  a_retire_writes_cache :
  assert property (cache_wr_valid |-> cache_wr_ready && retire);

  a_one_lookup :
  assert property (cache_rd_valid && cache_rd_ready |-> !reads_open_reg);

  a_lookup_for_head_follower :
  assert property (cache_rd_valid |-> follows[head_entry] && !resolved[head_entry]);

  a_lookup_answered :
  assert property (cache_rd_done_pulse |-> reads_open_reg);

  // ===========================================================================
  // Admission queue
  // ===========================================================================
  // The queue holds every dispatched entry until its admission and takes no
  // push in reset or in the first cycle after it. A dispatch outside those
  // bounds would be lost, because the entry would never be admitted.
  logic             queue_open_reg;
  logic [ENTRY_W:0] queued_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_open_reg <= 1'b0;
      queued_reg     <= '0;
    end else begin
      queue_open_reg <= 1'b1;
      queued_reg     <= queued_reg + (ENTRY_W + 1)'(dispatch) - (ENTRY_W + 1)'(admit);
    end
  end

  a_dispatch_taken :
  assert property (dispatch |-> queue_open_reg && queued_reg < (ENTRY_W + 1)'(DEPTH));

  a_admit_queued :
  assert property (admit |-> queued_reg != '0);

endmodule
