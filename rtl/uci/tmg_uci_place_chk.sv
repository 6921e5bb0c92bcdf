// ---------------------------------------------------------------------------
// tmg_uci_place_chk.sv : placement hand-over and window checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_uci_place_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          clear,
    input logic          start,
    input logic          busy,
    input logic          u_valid,
    input logic          u_take,
    input logic [1023:0] u_bits,
    input logic          mask_valid_reg,
    input logic [   5:0] fill_reg,
    input logic [   4:0] mask_count_reg
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed || !rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_block_held :
  assert property (u_valid && !u_take && !clear |=> u_valid && $stable(u_bits));

  a_take_valid :
  assert property (u_take |-> u_valid);

  a_start_idle :
  assert property (start && !clear |-> !busy);

  // The window never runs dry
  a_window_fill :
  assert property (mask_valid_reg |-> (fill_reg >= 6'd16) && (fill_reg <= 6'd32)
      && (mask_count_reg <= 5'd16));

endmodule
