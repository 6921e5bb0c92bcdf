// ---------------------------------------------------------------------------
// tmg_chk.svh : shared arming rule of the bound checkers
// ---------------------------------------------------------------------------
// A checker sees random or unknown values until the first reset has been
// applied, so it stays quiet until it has seen rst_n low and then high.
// Use once per checker, followed by: default disable iff (!chk_armed);

`ifndef TMG_CHK_SVH
`define TMG_CHK_SVH

`define TMG_CHK_ARMED(clk, rst_n)                                  \
  logic chk_reset_seen = 1'b0;                                      \
  always @(posedge clk) if ((rst_n) === 1'b0) chk_reset_seen <= 1'b1; \
  wire chk_armed = chk_reset_seen && ((rst_n) === 1'b1);

`endif
