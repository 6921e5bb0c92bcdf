// ---------------------------------------------------------------------------
// tmg_chk.svh : shared arming rule of the bound checkers
// ---------------------------------------------------------------------------
// A checker sees random or unknown values until the first reset has been
// applied, so it stays quiet until it has seen rst_n low and then high. The
// flag rises one edge after the first reset edge, because disable iff reads
// it after that edge's updates.
// Use one of them once per checker, followed by: default disable iff (!chk_armed);
// A property that checks reset behaviour uses disable iff (!chk_reset_seen).

`ifndef TMG_CHK_SVH
`define TMG_CHK_SVH

`define TMG_CHK_ARMED(clk, rst_n)                                  \
  logic chk_reset_low  = 1'b0;                                      \
  logic chk_reset_seen = 1'b0;                                      \
  always @(posedge clk) begin                                       \
    if ((rst_n) === 1'b0) chk_reset_low <= 1'b1;                    \
    chk_reset_seen <= chk_reset_low;                                \
  end                                                               \
  wire chk_armed = chk_reset_seen && ((rst_n) === 1'b1);

// Checkers of modules without a reset (RAM wrappers, SECDED encoder) start
// after two clock edges, once the reset of their users has taken effect.
`define TMG_CHK_STARTED(clk)                                       \
  logic [1:0] chk_edges = 2'd0;                                     \
  always @(posedge clk) if (chk_edges != 2'd3) chk_edges <= chk_edges + 2'd1; \
  wire chk_armed = (chk_edges == 2'd3);

`endif
