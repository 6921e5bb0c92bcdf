// ---------------------------------------------------------------------------
// tmg_ram_sp_chk.sv : assertions of the one-port RAM wrapper
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_ram_sp_chk #(
    parameter int DEPTH  = 2,
    parameter int WIDTH  = 1,
    parameter int ADDR_W = 1
) (
    input logic              clk,
    input logic              ce,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] rdata
);

  `TMG_CHK_STARTED(clk)
  default disable iff (!chk_armed);

  // The wrapper has no reset, so control is checked once it is known
  a_ce_stays_known :
  assert property (@(posedge clk) !$isunknown(ce) |=> !$isunknown(ce))
  else $error("ce went unknown");

  a_access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("access with unknown we or addr");

  a_addr_in_range :
  assert property (@(posedge clk) ce |-> addr < DEPTH)
  else $error("address %0d past depth %0d", $sampled(addr), DEPTH);

  // Read data changes only after a read
  a_rdata_holds :
  assert property (@(posedge clk) ce === 1'b0 || (ce === 1'b1 && we === 1'b1) |=> rdata === $past(
      rdata
  ))
  else $error("read data changed without a read");

endmodule
