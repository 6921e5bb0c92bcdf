// ---------------------------------------------------------------------------
// tmg_bp_core_chk.sv : BP core control, schedule and iteration time
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_bp_core_chk #(
    parameter int NMAX      = 512,
    parameter int LOG2N_W   = 4,
    parameter int SCALE_W   = 5,
    parameter int LOG2N_MIN = 5,
    parameter int LOG2N_MAX = 9,
    parameter int SCALE_MAX = 16,
    parameter int STAGES    = 9,
    parameter int PASSES    = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start_pulse,
    input logic                         stop_pulse,
    input logic [          LOG2N_W-1:0] log2n,
    input logic [          SCALE_W-1:0] scale,
    input logic [             NMAX-1:0] frozen,
    input logic                         ch_wr_valid,
    input logic                         iter_valid,
    input logic [             NMAX-1:0] iter_u,
    input logic                         busy,
    // schedule inside the core
    input logic [(STAGES-1)*PASSES-1:0] sel_left,
    input logic [    STAGES*PASSES-1:0] sel_channel,
    input logic [(STAGES-1)*PASSES-1:0] sel_right,
    input logic [           PASSES-1:0] sel_prior,
    input logic [(STAGES-1)*PASSES-1:0] we_left,
    input logic [(STAGES-1)*PASSES-1:0] we_right,
    input logic [           PASSES-1:0] we_u,
    input logic [    STAGES*PASSES-1:0] we_x
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Iteration budget
  // ===========================================================================
  // 2n (ceil(N/256) + 3) cycles per iteration. The count starts at 0 in the
  // cycle after start_pulse and at 1 after iter_valid, so the first iteration
  // may also spend the start cycle. A build with fewer elements takes
  // ceil(N/(2 PES)) passes a stage, which is PASSES at the largest N.
  int unsigned budget_reg;
  int unsigned waited_reg;

  function automatic int unsigned passes_of(int unsigned stages);
    int unsigned passes;
    passes = PASSES >> (LOG2N_MAX - stages);
    return (passes > 1) ? passes : 1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_reg <= 0;
      waited_reg <= 0;
    end else begin
      if (start_pulse) begin
        budget_reg <= 2 * int'(log2n) * (passes_of(int'(log2n)) + 3);
      end
      if (start_pulse) begin
        waited_reg <= 0;
      end else if (iter_valid) begin
        waited_reg <= 1;
      end else if (busy) begin
        waited_reg <= waited_reg + 1;
      end
    end
  end

  a_iteration_time :
  assert property (busy && !start_pulse |-> waited_reg <= budget_reg)
  else $error("iteration longer than %0d cycles", budget_reg);

  // ===========================================================================
  // Control
  // ===========================================================================
  a_start_stop_apart :
  assert property (!(start_pulse && stop_pulse))
  else $error("start_pulse and stop_pulse together");

  a_start_size :
  assert property (start_pulse |-> log2n >= LOG2N_MIN && log2n <= LOG2N_MAX)
  else $error("start with log2n %0d", log2n);

  a_start_scale :
  assert property (start_pulse |-> scale >= 1 && scale <= SCALE_MAX)
  else $error("start with scale %0d", scale);

  a_start_runs :
  assert property (start_pulse |=> busy)
  else $error("busy low after start_pulse");

  a_stop_idles :
  assert property (stop_pulse |-> ##[1:4] !busy)
  else $error("busy four cycles after stop_pulse");

  a_channel_before_start :
  assert property (ch_wr_valid |-> !busy)
  else $error("channel written during a job");

  a_frozen_held :
  assert property (busy && !start_pulse && !stop_pulse |-> $stable(frozen))
  else $error("frozen changed during a job");

  a_iter_while_busy :
  assert property (iter_valid |-> busy)
  else $error("iter_valid while idle");

  a_u_frozen_zero :
  assert property (iter_valid |-> (iter_u & frozen) == '0)
  else $error("u set at a frozen position");

  a_known :
  assert property (!$isunknown({busy, iter_valid}))
  else $error("busy or iter_valid unknown");

  // ===========================================================================
  // Schedule
  // ===========================================================================
  a_left_operand_onehot :
  assert property ($onehot0({sel_left, sel_channel}))
  else $error("two L sources selected");

  a_right_operand_onehot :
  assert property ($onehot0({sel_right, sel_prior}))
  else $error("two R sources selected");

  a_write_onehot :
  assert property ($onehot0({we_left, we_right, we_u, we_x}))
  else $error("two banks written in one cycle");

  a_idle_quiet :
  assert property (!busy |-> {we_left, we_right, we_u, we_x} == '0)
  else $error("bank written while idle");

  c_iteration_512 :
  cover property (iter_valid && budget_reg == 90);

endmodule
