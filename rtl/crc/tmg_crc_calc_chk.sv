// ---------------------------------------------------------------------------
// tmg_crc_calc_chk.sv : beat rules and remainder shape of the CRC calculator
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_crc_calc_chk #(
    parameter int DATA_W  = 16,
    parameter int COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_start,
    input logic [        1:0] in_poly,
    input logic [COUNT_W-1:0] in_count,
    input logic               in_last,
    input logic [        1:0] poly_reg,
    input logic               out_valid,
    input logic [       23:0] out_crc
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam logic [1:0] POLY_CRC11 = 2'd1;
  localparam logic [1:0] POLY_CRC6 = 2'd2;
  localparam logic [1:0] POLY_RESERVED = 2'd3;

  // Open message, kept by the checker itself
  logic open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (in_valid) begin
      open_reg <= !in_last;
    end
  end

  // ===========================================================================
  // Beat rules
  // ===========================================================================
  a_count_in_range :
  assert property (@(posedge clk)
                   in_valid |-> in_count >= 1 && in_count <= DATA_W)
  else $error("bit count %0d out of range", $sampled(in_count));

  a_known_poly :
  assert property (@(posedge clk)
                   in_valid && in_start |-> in_poly != POLY_RESERVED)
  else $error("reserved polynomial select");

  a_continuation_in_message :
  assert property (@(posedge clk) in_valid && !in_start |-> open_reg)
  else $error("beat without a start");

  a_only_last_partial :
  assert property (@(posedge clk) in_valid && !in_last |-> in_count == DATA_W)
  else $error("partial beat before the last");

  // ===========================================================================
  // Remainder
  // ===========================================================================
  a_latency :
  assert property (@(posedge clk) rst_n |=> out_valid == $past(
      in_valid && in_last
  ))
  else $error("remainder valid out of step with the last beat");

  a_crc11_shape :
  assert property (@(posedge clk)
                   out_valid && poly_reg == POLY_CRC11 |-> out_crc[23:11] == '0)
  else $error("CRC11 remainder has bits above bit 10");

  a_crc6_shape :
  assert property (@(posedge clk)
                   out_valid && poly_reg == POLY_CRC6 |-> out_crc[23:6] == '0)
  else $error("CRC6 remainder has bits above bit 5");

endmodule
