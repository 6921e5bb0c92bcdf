// ---------------------------------------------------------------------------
// tmg_ratercv_drain_chk.sv : de-interleaving drain address checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_ratercv_drain_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [ 3:0] log2n,
    input logic [ 3:0] shift,
    input logic        data_valid_reg,
    input logic        lane_valid_reg,
    input logic [ 4:0] lane_row_reg,
    input logic        lane_last_reg,
    input logic [15:0] lane_active_reg,
    input logic [63:0] lane_bank_reg,
    input logic [79:0] lane_acc_row_reg,
    input logic        fifo_in_valid,
    input logic        fifo_in_ready,
    input logic        st_wr_valid,
    input logic        st_wr_ready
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
  // Reference de-interleaver
  // ===========================================================================
  // Found by searching the pattern, independently of the tables of the RTL.
  localparam int PATTERN[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  function automatic int source_position(input int n_log2, input int codeword_position);
    int block_size;
    block_size = (1 << n_log2) / 32;
    for (int index = 0; index < 32; index++) begin
      if (PATTERN[index] == codeword_position / block_size) begin
        return index * block_size + codeword_position % block_size;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Lane sources
  // ===========================================================================
  // Each active lane reads the accumulator position that feeds its codeword
  // position, and no two active lanes of a cycle read one bank.
  for (genvar lane = 0; lane < 16; lane++) begin : g_lane
    a_lane_source :
    assert property (disable iff (!checking)
      lane_valid_reg && lane_active_reg[lane] |->
        {lane_acc_row_reg[5*lane+:5], lane_bank_reg[4*lane+:4]} ==
        9'(source_position(
        int'(log2n), 16 * int'(lane_row_reg) + lane
    )));

    for (genvar other = lane + 1; other < 16; other++) begin : g_other
      a_bank_once :
      assert property (disable iff (!checking)
        lane_valid_reg && lane_active_reg[lane] && lane_active_reg[other] |->
          lane_bank_reg[4*lane+:4] != lane_bank_reg[4*other+:4]);
    end
  end

  // ===========================================================================
  // Row coverage
  // ===========================================================================
  // The phases of a row take every lane exactly once, in at most two cycles.
  logic [15:0] covered;
  logic        second;
  logic [ 4:0] first_row;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      covered <= '0;
      second  <= 1'b0;
    end else if (lane_valid_reg) begin
      covered   <= lane_last_reg ? '0 : (covered | lane_active_reg);
      second    <= !lane_last_reg;
      first_row <= lane_row_reg;
    end
  end

  a_lanes_disjoint :
  assert property (disable iff (!checking) lane_valid_reg |-> (covered & lane_active_reg) == '0);

  a_row_complete :
  assert property (disable iff (!checking)
    lane_valid_reg && lane_last_reg |-> (covered | lane_active_reg) == 16'hffff);

  a_two_phases_at_most :
  assert property (disable iff (!checking) lane_valid_reg && second |-> lane_last_reg);

  a_row_consecutive :
  assert property (disable iff (!checking) lane_valid_reg && second |-> lane_row_reg == first_row);

  // Rows are issued only against free FIFO entries
  a_fifo_room :
  assert property (disable iff (!checking) fifo_in_valid |-> fifo_in_ready);

  // The gain decode registers the shift every cycle, so the shift must hold
  // from the cycle before the first accumulator value to the last one.
  a_shift_settled :
  assert property (disable iff (!checking) data_valid_reg |-> $stable(shift) && $past($stable(shift)));

  a_write_hold :
  assert property (disable iff (!checking) rst_n && st_wr_valid && !st_wr_ready |=> st_wr_valid);

endmodule
