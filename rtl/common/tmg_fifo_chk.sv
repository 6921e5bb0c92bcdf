// ---------------------------------------------------------------------------
// tmg_fifo_chk.sv : handshake and level assertions of the FIFO
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_fifo_chk #(
    parameter int WIDTH   = 1,
    parameter int DEPTH   = 1,
    parameter int LEVEL_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic               full,
    input logic               empty,
    input logic [LEVEL_W-1:0] level
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_empty_after_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) !rst_n |=> empty && !full && level == '0 && !m_valid && !s_ready)
  else $error("FIFO not empty and closed after reset");

  // ===========================================================================
  // FIFO rules
  // ===========================================================================
  a_no_push_when_full :
  assert property (@(posedge clk) push |-> !full)
  else $error("push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) pop |-> !empty)
  else $error("pop while empty");

  a_level_in_range :
  assert property (@(posedge clk) level <= DEPTH)
  else $error("level %0d past depth %0d", $sampled(level), DEPTH);

  a_flags_match_level :
  assert property (@(posedge clk)
                   full == (level == DEPTH) && empty == (level == '0))
  else $error("full or empty disagrees with level %0d", $sampled(level));

  a_ready_is_not_full :
  assert property (@(posedge clk) rst_n |=> s_ready == !full)
  else $error("s_ready disagrees with full");

  a_valid_is_not_empty :
  assert property (@(posedge clk) m_valid == !empty)
  else $error("m_valid disagrees with empty");

  a_level_counts :
  assert property (@(posedge clk) rst_n |=> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("level %0d does not follow pushes and pops", $sampled(level));

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_output_held :
  assert property (@(posedge clk)
                   rst_n && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("output word changed before it was taken");

  a_input_held :
  assert property (@(posedge clk)
                   rst_n && s_valid && !s_ready ##1 rst_n |-> s_valid && $stable(
      s_data
  ))
  else $error("input word changed before it was taken");

endmodule
