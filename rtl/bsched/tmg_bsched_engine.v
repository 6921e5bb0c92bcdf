// ---------------------------------------------------------------------------
// tmg_bsched_engine.v : commit, offer and running job of one engine
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bsched_engine #(
    parameter integer WATCHDOG = 0
) (
    clk,
    rst_n,
    next_free,
    commit_open,
    choice,
    commit_fire,
    commit_valid,
    commit_slot,
    committed_ended,
    committed_ready,
    cc_want,
    cc_grant,
    cc_done,
    job_valid,
    job_ready,
    discard_pulse,
    run_valid,
    run_slot,
    res_valid,
    run_done,
    abort_seen,
    abort_pulse,
    wdog_limit,
    wdog_pulse,
    expired
);

  `include "tmg_defs.vh"

  localparam [WDOG_W-1:0] WDOG_SATURATED = {WDOG_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Commit
  input wire next_free;
  output wire commit_open;
  input wire [SLOTS-1:0] choice;
  input wire commit_fire;
  output reg commit_valid;
  output reg [SLOT_W-1:0] commit_slot;
  input wire committed_ended;
  input wire committed_ready;

  // Tables
  output wire cc_want;
  input wire cc_grant;
  input wire cc_done;

  // Engine
  output reg job_valid;
  input wire job_ready;
  output wire discard_pulse;
  output reg run_valid;
  output reg [SLOT_W-1:0] run_slot;
  input wire res_valid;
  input wire run_done;
  input wire abort_seen;
  output reg abort_pulse;
  input wire [WDOG_W-1:0] wdog_limit;
  output reg wdog_pulse;
  output reg expired;

  // ===========================================================================
  // Commit and offer
  // ===========================================================================
  // One job at a time owns the engine's next table set, from the table
  // request until the engine takes the job or the job is cancelled. A
  // cancelled job keeps the set until its build is done, so no later job can
  // be offered with a stale table. next_free is ignored in the cycle after a
  // job is taken, while the engine swaps its sets. The parent decides which
  // open engine takes the job at the head of the queues.
  reg  cc_sent_reg;
  reg  built_reg;
  reg  swap_guard_reg;
  wire job_fire;
  wire cancel;
  wire offer_set;

  function automatic [SLOT_W-1:0] encode;
    input [SLOTS-1:0] one_hot;
    integer bit_index;
    begin
      encode = {SLOT_W{1'b0}};
      for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) begin
          encode = encode | bit_index[SLOT_W-1:0];
        end
      end
    end
  endfunction

  assign commit_open = !commit_valid && !swap_guard_reg && next_free;
  assign job_fire = job_valid && job_ready;
  assign cancel = commit_valid && !job_valid && committed_ended && built_reg;
  assign discard_pulse = cancel;
  assign offer_set = commit_valid && !job_valid && built_reg && committed_ready && !run_valid;
  assign cc_want = commit_valid && !cc_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid   <= 1'b0;
      swap_guard_reg <= 1'b0;
      job_valid      <= 1'b0;
      cc_sent_reg    <= 1'b0;
      built_reg      <= 1'b0;
    end else begin
      swap_guard_reg <= job_fire || cancel;
      if (commit_fire) begin
        commit_valid <= 1'b1;
        cc_sent_reg  <= 1'b0;
        built_reg    <= 1'b0;
      end else if (job_fire || cancel) begin
        commit_valid <= 1'b0;
      end
      if (cc_grant) begin
        cc_sent_reg <= 1'b1;
      end
      if (cc_done) begin
        built_reg <= 1'b1;
      end
      if (offer_set) begin
        job_valid <= 1'b1;
      end else if (job_fire) begin
        job_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_fire) begin
      commit_slot <= encode(choice);
    end
    if (job_fire) begin
      run_slot <= commit_slot;
    end
  end

  // ===========================================================================
  // Running job
  // ===========================================================================
  // At most one job is in the engine, so its result belongs to run_slot. The
  // abort pulse goes out once, unless the result is already offered. The
  // watchdog expires by the same pulse, and whatever result follows it counts
  // as the expiry.
  reg  [WDOG_W-1:0] cycles_reg;
  reg               abort_sent_reg;
  wire              expiry;

  assign expiry = (WATCHDOG != 0) && run_valid && !abort_sent_reg && !res_valid && !abort_seen
               && (cycles_reg >= wdog_limit);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid      <= 1'b0;
      abort_sent_reg <= 1'b0;
      expired        <= 1'b0;
      cycles_reg     <= {WDOG_W{1'b0}};
      abort_pulse    <= 1'b0;
      wdog_pulse     <= 1'b0;
    end else begin
      abort_pulse <= 1'b0;
      wdog_pulse  <= 1'b0;
      if (job_fire) begin
        cycles_reg <= {WDOG_W{1'b0}};
      end else if (run_valid && (cycles_reg != WDOG_SATURATED)) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (job_fire) begin
        run_valid      <= 1'b1;
        abort_sent_reg <= 1'b0;
        expired        <= 1'b0;
      end else if (run_done) begin
        run_valid <= 1'b0;
      end else if (expiry) begin
        abort_pulse    <= 1'b1;
        wdog_pulse     <= 1'b1;
        abort_sent_reg <= 1'b1;
        expired        <= 1'b1;
      end else if (run_valid && !abort_sent_reg && !res_valid && abort_seen) begin
        abort_pulse    <= 1'b1;
        abort_sent_reg <= 1'b1;
      end
    end
  end

endmodule

`default_nettype wire
