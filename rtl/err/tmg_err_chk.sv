// ---------------------------------------------------------------------------
// tmg_err_chk.sv : counter, capture and injection checks of the error unit
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_err_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        store_ecc_valid,
    input logic        store_ecc_uncorrectable,
    input logic [ 1:0] store_ecc_engine,
    input logic        cache_ecc_valid,
    input logic        cache_ecc_uncorrectable,
    input logic [ 3:0] internal_err_pulse,
    input logic [ 3:0] wdog_pulse,
    input logic        clear_corr_pulse,
    input logic        clear_uncorr_pulse,
    input logic        clear_first_pulse,
    input logic        clear_internal_pulse,
    input logic        clear_wdog_pulse,
    input logic [31:0] ecc_inject,
    input logic        inject_clear_pulse,
    input logic        store_inject_arm,
    input logic        cache_inject_arm,
    input logic        store_inject_taken_pulse,
    input logic        cache_inject_taken_pulse,
    input logic [31:0] ecc_corr_count,
    input logic [31:0] ecc_uncorr_count,
    input logic [31:0] ecc_first,
    input logic [31:0] internal_err_count,
    input logic [31:0] wdog_count,
    input logic [ 7:0] event_pulse
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam logic [31:0] SATURATED = 32'hFFFF_FFFF;
  localparam int ARM_BIT = 0;
  localparam int PERSIST_BIT = 2;
  localparam int MEM_LSB = 4;
  localparam int VALID_BIT = 31;
  localparam int UNCORR_BIT = 30;
  localparam int MEM_FIELD_LSB = 28;
  localparam int ENGINE_LSB = 12;
  localparam logic [1:0] ENGINE_BP = 2'd1;
  localparam int IRQ_ECC_UNCORR = 4;
  localparam int IRQ_ECC_CORR = 5;
  localparam int IRQ_WATCHDOG = 6;
  localparam int IRQ_INTERNAL = 7;

  // ===========================================================================
  // Events as the counters see them, one cycle after the ports
  // ===========================================================================
  logic [1:0] corr_seen;
  logic [1:0] uncorr_seen;
  logic [2:0] internal_seen;
  logic [2:0] wdog_seen;
  logic [1:0] store_engine_seen;
  logic       store_seen;
  logic       store_uncorr_seen;
  logic       cache_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_seen <= 2'd0;
      uncorr_seen <= 2'd0;
      internal_seen <= 3'd0;
      wdog_seen <= 3'd0;
      store_seen <= 1'b0;
      store_uncorr_seen <= 1'b0;
      cache_seen <= 1'b0;
    end else begin
      corr_seen <= 2'(store_ecc_valid && !store_ecc_uncorrectable) +
          2'(cache_ecc_valid && !cache_ecc_uncorrectable);
      uncorr_seen <= 2'(store_ecc_valid && store_ecc_uncorrectable) +
          2'(cache_ecc_valid && cache_ecc_uncorrectable);
      internal_seen <= 3'($countones(internal_err_pulse));
      wdog_seen <= 3'($countones(wdog_pulse));
      store_seen <= store_ecc_valid;
      store_uncorr_seen <= store_ecc_valid && store_ecc_uncorrectable;
      cache_seen <= cache_ecc_valid;
    end
  end

  always_ff @(posedge clk) begin
    store_engine_seen <= store_ecc_engine;
  end

  // Saturating sum of a count and an increment
  function automatic logic [31:0] add_saturated(logic [31:0] count, logic [2:0] increment);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(increment);
    return sum[32] ? SATURATED : sum[31:0];
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Each count moves only by the events of the cycle, saturates, and goes
  // down only through its clear pulse. Events of the clearing cycle are
  // counted after the clear.
  a_corr_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> ecc_corr_count == ($past(
      clear_corr_pulse
  ) ? 32'($past(
      corr_seen
  )) : add_saturated(
      $past(ecc_corr_count), $past(corr_seen)
  )))
  else $error("ECC_CORR moved from %0d to %0d", $past(ecc_corr_count), ecc_corr_count);

  a_uncorr_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> ecc_uncorr_count == ($past(
      clear_uncorr_pulse
  ) ? 32'($past(
      uncorr_seen
  )) : add_saturated(
      $past(ecc_uncorr_count), $past(uncorr_seen)
  )))
  else $error("ECC_UNCORR moved from %0d to %0d", $past(ecc_uncorr_count), ecc_uncorr_count);

  a_internal_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> internal_err_count == ($past(
      clear_internal_pulse
  ) ? 32'($past(
      internal_seen
  )) : add_saturated(
      $past(internal_err_count), $past(internal_seen)
  )))
  else $error("INTERNAL_ERR moved from %0d to %0d", $past(internal_err_count), internal_err_count);

  a_wdog_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> wdog_count == ($past(
      clear_wdog_pulse
  ) ? 32'($past(
      wdog_seen
  )) : add_saturated(
      $past(wdog_count), $past(wdog_seen)
  )))
  else $error("WDOG_EXP moved from %0d to %0d", $past(wdog_count), wdog_count);

  a_no_decrease :
  assert property (@(posedge clk)
                   !clear_corr_pulse && !clear_uncorr_pulse && !clear_internal_pulse &&
                   !clear_wdog_pulse |=>
                   ecc_corr_count >= $past(
      ecc_corr_count
  ) && ecc_uncorr_count >= $past(
      ecc_uncorr_count
  ) && internal_err_count >= $past(
      internal_err_count
  ) && wdog_count >= $past(
      wdog_count
  ))
  else $error("a count went down without a clear");

  a_saturated_holds :
  assert property (@(posedge clk) ecc_corr_count == SATURATED && !clear_corr_pulse |=>
                   ecc_corr_count == SATURATED)
  else $error("ECC_CORR left saturation without a clear");

  a_counts_reset :
  assert property (@(posedge clk) $past(
      !rst_n
  ) |-> ecc_corr_count == 0 && ecc_uncorr_count == 0 && internal_err_count == 0 &&
      wdog_count == 0 && ecc_first == 0)
  else $error("error state not cleared by reset");

  // ===========================================================================
  // First-error capture
  // ===========================================================================
  a_capture_holds :
  assert property (@(posedge clk) ecc_first[VALID_BIT] && !clear_first_pulse |=> $stable(ecc_first))
  else $error("ECC_FIRST changed while it held a capture");

  a_capture_taken :
  assert property (@(posedge clk)
                   (store_seen || cache_seen) && (!ecc_first[VALID_BIT] || clear_first_pulse) |=>
                   ecc_first[VALID_BIT] &&
                   ecc_first[MEM_FIELD_LSB+:2] == ($past(
      store_seen
  ) ? 2'd0 : 2'd1))
  else $error("error not captured, or captured from the wrong memory");

  // A store error names the loading engine (BP, SCL0 or SCL1), a cache
  // error no engine
  a_capture_engine :
  assert property (@(posedge clk)
                   (store_seen || cache_seen) && (!ecc_first[VALID_BIT] || clear_first_pulse) |=>
                   ecc_first[ENGINE_LSB+:2] == ($past(
      store_seen
  ) ? $past(
      store_engine_seen
  ) : 2'd0))
  else $error("captured error names the wrong engine");

  a_store_engine_code :
  assert property (@(posedge clk) store_ecc_valid |-> store_ecc_engine >= ENGINE_BP)
  else $error("store error without a loading engine");

  a_capture_kind :
  assert property (@(posedge clk)
                   store_seen && (!ecc_first[VALID_BIT] || clear_first_pulse) |=>
                   ecc_first[UNCORR_BIT] == $past(
      store_uncorr_seen
  ))
  else $error("captured store error has the wrong kind");

  a_clear_empties :
  assert property (@(posedge clk) clear_first_pulse && !store_seen && !cache_seen |=>
                   ecc_first == 0)
  else $error("ECC_FIRST not emptied by its clear");

  a_capture_needs_event :
  assert property (@(posedge clk) !ecc_first[VALID_BIT] && !store_seen && !cache_seen |=>
                   !ecc_first[VALID_BIT])
  else $error("capture without an error");

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================
  a_events :
  assert property (@(posedge clk)
                   event_pulse[IRQ_ECC_CORR] == (corr_seen != 0) &&
                   event_pulse[IRQ_ECC_UNCORR] == (uncorr_seen != 0) &&
                   event_pulse[IRQ_WATCHDOG] == (wdog_seen != 0) &&
                   event_pulse[IRQ_INTERNAL] == (internal_seen != 0) &&
                   event_pulse[3:0] == 4'd0)
  else $error("interrupt causes do not match the counted events");

  // ===========================================================================
  // Injection
  // ===========================================================================
  // A memory takes an injection only while armed, and every once-mode take
  // clears ARM through the register file, which then reads 0 in the next
  // cycle unless software rewrites it in that cycle (the register file's own
  // checker holds that half).
  // The cycle after a once-mode take is spent, whatever ARM reads then.
  a_arm_decode :
  assert property (@(posedge clk)
                   store_inject_arm == (ecc_inject[ARM_BIT] && ecc_inject[MEM_LSB+:2] == 2'd0 &&
                                        !$past(inject_clear_pulse)) &&
                   cache_inject_arm == (ecc_inject[ARM_BIT] && ecc_inject[MEM_LSB+:2] == 2'd1 &&
                                        !$past(inject_clear_pulse)))
  else $error("arm outputs do not follow ECC_INJECT");

  a_store_taken_armed :
  assert property (@(posedge clk) store_inject_taken_pulse |-> store_inject_arm)
  else $error("store injection taken without arm");

  // The cache reports its take one cycle after the write that sampled the arm
  a_cache_taken_armed :
  assert property (@(posedge clk) cache_inject_taken_pulse |-> cache_inject_arm || $past(
      cache_inject_arm
  ))
  else $error("cache injection taken without arm");

  a_once_clears :
  assert property (@(posedge clk)
                   (store_inject_taken_pulse || cache_inject_taken_pulse) &&
                   !ecc_inject[PERSIST_BIT] |-> inject_clear_pulse)
  else $error("once-mode injection left ARM set");

  a_clear_only_once_mode :
  assert property (@(posedge clk)
                   inject_clear_pulse |-> !ecc_inject[PERSIST_BIT] &&
                   (store_inject_taken_pulse || cache_inject_taken_pulse))
  else $error("ARM cleared without a once-mode injection");

endmodule
