// ---------------------------------------------------------------------------
// tmg_crc_check_chk.sv : handshake, beats and latency of the CRC check
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_crc_check_chk #(
    parameter int PAYLOAD_W = 140,
    parameter int LENGTH_W  = 8,
    parameter int LATENCY   = 11
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 in_ready,
    input logic [PAYLOAD_W-1:0] in_payload,
    input logic [ LENGTH_W-1:0] in_length,
    input logic [         23:0] in_parity,
    input logic [         15:0] in_rnti,
    input logic                 in_ones,
    input logic                 in_scramble,
    input logic                 out_valid,
    input logic                 out_pass,
    input logic                 busy_reg,
    input logic [ LENGTH_W-1:0] remaining_reg,
    input logic                 beat_last_reg,
    input logic [          4:0] beat_count_reg
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam int BEAT_W = 16;
  localparam int COUNT_W = 5;

  logic accept;

  assign accept = in_valid && in_ready;

  a_request_held :
  assert property (@(posedge clk)
                   in_valid && !in_ready |=> in_valid &&
                   $stable(
      {in_payload, in_length, in_parity, in_rnti, in_ones, in_scramble}
  ))
  else $error("request changed before it was taken");

  a_length_in_range :
  assert property (@(posedge clk)
                   in_valid |-> in_length >= 1 && in_length <= PAYLOAD_W)
  else $error("payload length %0d out of range", $sampled(in_length));

  a_latency :
  assert property (@(posedge clk) accept |-> ##LATENCY out_valid)
  else $error("request not answered after %0d cycles", LATENCY);

  a_no_spurious_result :
  assert property (@(posedge clk) out_valid |-> $past(accept, LATENCY))
  else $error("result without a request");

  a_beat_follows_length :
  assert property (@(posedge clk)
                   busy_reg |-> beat_last_reg == (remaining_reg <= BEAT_W) &&
                   beat_count_reg == (beat_last_reg ? remaining_reg[COUNT_W-1:0] : COUNT_W'(BEAT_W)))
  else $error("beat count or last flag out of step with the remaining length");

  a_pass_quiet :
  assert property (@(posedge clk) !out_valid |-> !out_pass)
  else $error("pass without result valid");

endmodule
