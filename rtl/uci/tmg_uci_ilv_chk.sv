// ---------------------------------------------------------------------------
// tmg_uci_ilv_chk.sv : interleaver beat handshake and packer checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_uci_ilv_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         start,
    input logic         block_busy,
    input logic [  9:0] out_beats,
    input logic         beat_valid,
    input logic         beat_ready,
    input logic [127:0] beat_data,
    input logic [ 15:0] beat_strb,
    input logic         beat_last,
    input logic         done,
    input logic [  7:0] fill_reg,
    input logic [  9:0] beats_reg
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed || !rst_n);

  default clocking cb @(posedge clk);
  endclocking

  a_beat_held :
  assert property (beat_valid && !beat_ready && !clear |=> beat_valid && $stable(
      {beat_data, beat_strb, beat_last}
  ));

  a_beat_count :
  assert property (beat_valid |-> (beats_reg < out_beats) && !done);

  a_pack_room :
  assert property (fill_reg < 8'd192);

  // A block starts only on an idle interleaver
  a_start_idle :
  assert property (start |-> !block_busy);

endmodule
