// ---------------------------------------------------------------------------
// tmg_stream_arb_chk.sv : assertions of the stream arbiter
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_stream_arb_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      1:0] s_valid,
    input logic [      1:0] s_ready,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  a_one_taken :
  assert property (@(posedge clk) $onehot0(s_ready & s_valid))
  else $error("two inputs taken in one cycle");

  a_taken_is_sent :
  assert property (@(posedge clk) |(s_ready & s_valid) |-> m_valid && m_ready)
  else $error("input taken without an output transfer");

  a_output_holds :
  assert property (@(posedge clk) m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("offered output changed before it was taken");

endmodule
