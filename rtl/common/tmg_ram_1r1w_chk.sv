// ---------------------------------------------------------------------------
// tmg_ram_1r1w_chk.sv : assertions of the 1R1W RAM wrapper
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_ram_1r1w_chk #(
    parameter int DEPTH  = 2,
    parameter int WIDTH  = 1,
    parameter int ADDR_W = 1
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  `TMG_CHK_STARTED(clk)
  default disable iff (!chk_armed);

  // The wrapper has no reset, so enables are checked once they are known
  a_enables_stay_known :
  assert property (@(posedge clk) !$isunknown({re, we}) |=> !$isunknown({re, we}))
  else $error("read or write enable went unknown");

  a_read_addr_in_range :
  assert property (@(posedge clk) re |-> !$isunknown(raddr) && raddr < DEPTH)
  else $error("read address %0d past depth %0d", $sampled(raddr), DEPTH);

  a_write_addr_in_range :
  assert property (@(posedge clk) we |-> !$isunknown(waddr) && waddr < DEPTH)
  else $error("write address %0d past depth %0d", $sampled(waddr), DEPTH);

  // Read data changes only after a read
  a_rdata_holds :
  assert property (@(posedge clk) re === 1'b0 |=> rdata === $past(rdata))
  else $error("read data changed without a read");

endmodule
