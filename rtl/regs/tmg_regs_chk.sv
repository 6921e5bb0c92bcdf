// ---------------------------------------------------------------------------
// tmg_regs_chk.sv : APB and interrupt assertions of the register file
// ---------------------------------------------------------------------------
module tmg_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [ 7:0] irq_status,
    input logic [ 7:0] irq_enable,
    input logic [ 7:0] event_pulse,
    input logic        hp_enable,
    input logic        np_enable,
    input logic        hp_abort_pulse,
    input logic        np_abort_pulse,
    input logic        hp_setup_pulse,
    input logic        np_setup_pulse,
    input logic        cq_setup_pulse,
    input logic        hp_aborting,
    input logic        np_aborting,
    input logic        hp_busy,
    input logic        np_busy
);

  // The coverage simulator settles the model at time 0 with random inputs and
  // a clock edge, before the testbench drives reset, so every check is off at
  // time 0.

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pslverr_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pslverr);

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // ===========================================================================
  // Slave answer
  // ===========================================================================
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && psel && penable |-> pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  // ===========================================================================
  // Master rules
  // ===========================================================================
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && psel && !penable |=> psel && penable);

  a_stable_through_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  a_irq_registered_or :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && $past(
      rst_n
  ) |-> irq == |($past(
      irq_status & irq_enable
  )));

  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rst_n && |event_pulse |=> (irq_status & $past(
      event_pulse
  )) == $past(
      event_pulse
  ));

  // ===========================================================================
  // Ring control
  // ===========================================================================
  a_abort_clears_hp_enable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && hp_abort_pulse |=> !hp_enable);

  a_abort_clears_np_enable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && np_abort_pulse |=> !np_enable);

  a_hp_setup_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && hp_setup_pulse |-> !hp_enable && !hp_aborting);

  a_np_setup_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rst_n && np_setup_pulse |-> !np_enable && !np_aborting);

  a_cq_setup_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rst_n && cq_setup_pulse |-> !(hp_enable || np_enable || hp_aborting || np_aborting || hp_busy || np_busy));

endmodule
