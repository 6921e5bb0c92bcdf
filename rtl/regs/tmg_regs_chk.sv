// ---------------------------------------------------------------------------
// tmg_regs_chk.sv : APB and interrupt assertions of the register file
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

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
    input logic        np_busy,
    input logic        clear_corr_pulse,
    input logic        clear_uncorr_pulse,
    input logic        clear_first_pulse,
    input logic        clear_internal_pulse,
    input logic        clear_wdog_pulse,
    input logic        inject_clear_pulse,
    input logic [31:0] ecc_inject,
    input logic [ 1:0] scl_enable,
    input logic [ 4:0] quant_m
);

  `include "tmg_defs.vh"

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_SCL_EN = 12'h014;
  localparam logic [11:0] ADDR_ECC_CORR = 12'h0A0;
  localparam logic [11:0] ADDR_ECC_UNCORR = 12'h0A4;
  localparam logic [11:0] ADDR_ECC_FIRST = 12'h0A8;
  localparam logic [11:0] ADDR_ECC_INJECT = 12'h0AC;
  localparam logic [11:0] ADDR_INTERNAL_ERR = 12'h0B0;
  localparam logic [11:0] ADDR_WDOG_EXP = 12'h0B4;


  // The coverage simulator settles the model at time 0 with random inputs and
  // a clock edge, before the testbench drives reset, so every check is off at
  // time 0.

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_pready_in_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) !$past(rst_n) |-> !pready);

  a_pslverr_in_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) !$past(rst_n) |-> !pslverr);

  a_irq_in_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) !rst_n |-> !irq);

  // ===========================================================================
  // Slave answer
  // ===========================================================================
  a_zero_wait :
  assert property (@(posedge clk) rst_n && $past(rst_n) && psel && penable |-> pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  // ===========================================================================
  // Master rules
  // ===========================================================================
  a_enable_needs_select :
  assert property (@(posedge clk) rst_n && penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) rst_n && psel && !penable |=> psel && penable);

  a_stable_through_access :
  assert property (@(posedge clk) rst_n && psel && !penable |=> $stable(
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
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> irq == |($past(
      irq_status & irq_enable
  )));

  a_event_wins :
  assert property (@(posedge clk) rst_n && |event_pulse |=> (irq_status & $past(
      event_pulse
  )) == $past(
      event_pulse
  ));

  // ===========================================================================
  // Ring control
  // ===========================================================================
  a_abort_clears_hp_enable :
  assert property (@(posedge clk) rst_n && hp_abort_pulse |=> !hp_enable);

  a_abort_clears_np_enable :
  assert property (@(posedge clk) rst_n && np_abort_pulse |=> !np_enable);

  a_hp_setup_inactive :
  assert property (@(posedge clk) rst_n && hp_setup_pulse |-> !hp_enable && !hp_aborting);

  a_np_setup_inactive :
  assert property (@(posedge clk) rst_n && np_setup_pulse |-> !np_enable && !np_aborting);

  a_cq_setup_inactive :
  assert property (@(posedge clk)
      rst_n && cq_setup_pulse |-> !(hp_enable || np_enable || hp_aborting || np_aborting || hp_busy || np_busy));

  // ===========================================================================
  // Pulses to other units
  // ===========================================================================
  // A pulse is high for one cycle within its write transfer. A testbench that
  // drives APB right after the clock edge can be seen by the flops in the
  // same time step, so the pulse may fall in the setup phase there and in the
  // access phase in hardware; the checks accept both.
  function automatic logic in_write(logic [11:0] address);
    return psel && pwrite && paddr == address && pstrb != 4'd0;
  endfunction

  logic [6:0] pulses;
  logic [6:0] pulse_allowed;

  assign pulses = {
    clear_wdog_pulse,
    clear_internal_pulse,
    clear_first_pulse,
    clear_uncorr_pulse,
    clear_corr_pulse,
    np_abort_pulse,
    hp_abort_pulse
  };
  assign pulse_allowed = {
    in_write(ADDR_WDOG_EXP),
    in_write(ADDR_INTERNAL_ERR),
    in_write(ADDR_ECC_FIRST) && pstrb[3] && pwdata[31],
    in_write(ADDR_ECC_UNCORR),
    in_write(ADDR_ECC_CORR),
    in_write(ADDR_CTRL) && pstrb[1] && pwdata[9],
    in_write(ADDR_CTRL) && pstrb[1] && pwdata[8]
  };

  a_pulse_in_write :
  assert property (@(posedge clk) (pulses & ~pulse_allowed) == 7'd0);

  a_pulse_one_cycle :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && psel && penable |-> (pulses & $past(
      pulses
  )) == 7'd0);

  a_pulse_per_write :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && psel && penable |-> (pulses | $past(
      pulses
  )) == pulse_allowed);

  // ===========================================================================
  // Injection register
  // ===========================================================================
  // ARM falls after a once-mode injection unless a write of its byte is in
  // progress. Which of the two wins in one cycle is left to the unit tests.
  a_arm_cleared :
  assert property (@(posedge clk) rst_n && inject_clear_pulse && !(in_write(
      ADDR_ECC_INJECT
  ) && pstrb[0]) |=> !ecc_inject[0]);

  // ===========================================================================
  // SCL engine enables
  // ===========================================================================
  function automatic logic [1:0] scl_enable_written(logic [1:0] data);
    return (data == 2'b00) ? 2'b01 : data;
  endfunction

  logic scl_enable_write;

  assign scl_enable_write = psel && penable && pwrite && paddr == ADDR_SCL_EN && pstrb[0];

  a_scl_enable_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) $past(
      !rst_n
  ) |-> scl_enable == 2'b11);

  a_scl_enable_never_zero :
  assert property (@(posedge clk) scl_enable != 2'b00);

  a_scl_enable_write :
  assert property (@(posedge clk) rst_n && scl_enable_write |=> scl_enable == scl_enable_written(
      $past(pwdata[1:0])
  ));

  a_scl_enable_held :
  assert property (@(posedge clk) rst_n && !scl_enable_write |=> $stable(scl_enable));

  // ===========================================================================
  // Adaptive quantization target
  // ===========================================================================
  logic quant_m_write;

  assign quant_m_write = psel && penable && pwrite && paddr == REG_QUANT_M && pstrb[0];

  a_quant_m_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) $past(
      !rst_n
  ) |-> quant_m == QUANT_M_RESET);

  a_quant_m_write :
  assert property (@(posedge clk) rst_n && quant_m_write |=> quant_m == $past(pwdata[4:0]));

  a_quant_m_held :
  assert property (@(posedge clk) rst_n && !quant_m_write |=> $stable(quant_m));

endmodule
