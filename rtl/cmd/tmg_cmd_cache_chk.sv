// ---------------------------------------------------------------------------
// tmg_cmd_cache_chk.sv : outcome cache port and recheck checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_cache_chk #(
    parameter int DEPTH = 48
) (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       wr_valid,
    input logic       wr_ready,
    input logic [5:0] wr_entry,
    input logic       wr_outcome,
    input logic [3:0] wr_q_shift,
    input logic       rd_valid,
    input logic       rd_ready,
    input logic [5:0] rd_entry,
    input logic       rd_stored,
    input logic       rd_done_pulse,
    input logic       rd_complete,
    input logic [3:0] rd_q_shift,
    input logic       ram_ce,
    input logic       ram_we,
    input logic [5:0] ram_addr,
    input logic [1:0] write_state,
    input logic [2:0] read_state,
    input logic       recheck_done,
    input logic       ecc_valid,
    input logic       internal_err_pulse,
    input logic       inject_arm,
    input logic       inject_taken_pulse
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // RAM port
  // ===========================================================================
  a_address_range :
  assert property (ram_ce |-> ram_addr < 6'(DEPTH));

  a_write_when_ready :
  assert property (wr_valid |-> wr_ready);

  a_read_when_idle :
  assert property (rd_valid && rd_ready |-> write_state == 2'd0 && read_state == 3'd0 && !wr_valid);

  a_read_one_cycle :
  assert property (ram_ce && !ram_we |=> !(ram_ce && !ram_we));

  // ===========================================================================
  // Written entries
  // ===========================================================================
  // Entries that hold an outcome written since the start descriptor of the
  // current occasion retired. The RAM is not reset, so any other word may be
  // random or belong to an older occasion.
  logic [63:0]      written_reg;
  logic [63:0][3:0] q_shift_reg;
  logic [ 5:0]      lookup_entry_reg;
  logic             lookup_event_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= '0;
    end else begin
      if (clear) begin
        written_reg <= '0;
      end
      if (wr_valid && wr_ready) begin
        written_reg[wr_entry] <= wr_outcome;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && wr_ready) begin
      q_shift_reg[wr_entry] <= wr_q_shift;
    end
    if (rd_valid && rd_ready) begin
      lookup_entry_reg <= rd_entry;
      lookup_event_reg <= 1'b0;
    end else if (ecc_valid) begin
      lookup_event_reg <= 1'b1;
    end
  end

  a_read_written :
  assert property (ram_ce && !ram_we |-> written_reg[ram_addr]);

  a_lookup_stored :
  assert property (rd_valid |-> rd_stored && written_reg[rd_entry]);

  // ===========================================================================
  // Lookup
  // ===========================================================================
  a_event_from_read :
  assert property (ecc_valid |-> $past(read_state == 3'd2 || read_state == 3'd5));

  // Up to three flipped bits always raise an event, so a lookup without one
  // returns the shift that its leader wrote
  a_lookup_q_shift :
  assert property (rd_done_pulse && rd_complete && !lookup_event_reg && !ecc_valid |->
                   rd_q_shift == q_shift_reg[lookup_entry_reg]);

  a_done_from_lookup :
  assert property (rd_done_pulse |-> $past(read_state != 3'd0));

  // The 24 leading ones and a payload of at most 140 bits take 21 beats of 8
  // bits, and the result comes in the one cycle of the wait state
  a_recheck_bounded :
  assert property (read_state != 3'd4 ##1 read_state == 3'd4 |-> ##[1:21] read_state == 3'd5);

  a_recheck_expected :
  assert property (recheck_done |-> read_state == 3'd5);

  a_recheck_result :
  assert property (read_state == 3'd5 |-> recheck_done);

  a_internal_is_cache_event :
  assert property (internal_err_pulse |-> ecc_valid);

  a_taken_when_armed :
  assert property (inject_taken_pulse |-> $past(inject_arm));

endmodule
