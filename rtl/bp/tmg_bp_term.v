// ---------------------------------------------------------------------------
// tmg_bp_term.v : BP termination rules and iteration trace
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_term (
    clk,
    rst_n,
    start,
    enable,
    term,
    iter_cap,
    stable_limit,
    osc_limit,
    noprog_limit,
    in_valid,
    in_iter,
    in_g_pass,
    in_crc_pass,
    in_flips,
    in_repeat,
    trace_valid,
    trace_iter,
    trace_flips,
    trace_g_pass,
    trace_crc_pass,
    traced,
    decide,
    decide_class,
    decide_rnti_idx,
    fewest
);

  `include "tmg_defs.vh"

  localparam integer ITER_W = BP_ITER_W + 1;

  input wire clk;
  input wire rst_n;
  // a job was accepted, its settings are valid from this cycle
  input wire start;
  // results are taken only while the job runs
  input wire enable;
  input wire [1:0] term;
  input wire [BP_ITER_W-1:0] iter_cap;
  input wire [BP_THRESH_W-1:0] stable_limit;
  input wire [BP_THRESH_W-1:0] osc_limit;
  input wire [BP_THRESH_W-1:0] noprog_limit;
  // results of one iteration
  input wire in_valid;
  input wire [ITER_W-1:0] in_iter;
  input wire in_g_pass;
  input wire [RNTI_MAX-1:0] in_crc_pass;
  input wire [BP_FLIPS_W-1:0] in_flips;
  input wire in_repeat;
  // one beat per taken iteration
  output wire trace_valid;
  output wire [BP_ITER_W-1:0] trace_iter;
  output wire [BP_FLIPS_W-1:0] trace_flips;
  output wire trace_g_pass;
  output wire [RNTI_MAX-1:0] trace_crc_pass;
  // iterations traced so far
  output wire [BP_ITER_W-1:0] traced;
  // the pass ends, with the beat of its last iteration
  output wire decide;
  output wire [BP_CLASS_W-1:0] decide_class;
  output wire [1:0] decide_rnti_idx;
  // smallest flip count of the pass, for the gate of another attempt
  output wire [BP_FLIPS_W-1:0] fewest;

  reg  [BP_THRESH_W-1:0] stable_reg;
  reg  [BP_THRESH_W-1:0] osc_reg;
  reg  [BP_THRESH_W-1:0] noprog_reg;
  reg  [ BP_FLIPS_W-1:0] fewest_reg;
  reg                    decided_reg;
  reg                    trace_valid_reg;
  reg  [  BP_ITER_W-1:0] trace_iter_reg;
  reg  [ BP_FLIPS_W-1:0] trace_flips_reg;
  reg                    trace_g_pass_reg;
  reg  [   RNTI_MAX-1:0] trace_crc_pass_reg;
  reg                    decide_reg;
  reg  [ BP_CLASS_W-1:0] decide_class_reg;
  reg  [            1:0] decide_rnti_idx_reg;
  wire                   take;

  assign take = in_valid && enable && !decided_reg;

  // ===========================================================================
  // Counts after this iteration
  // ===========================================================================
  wire [BP_THRESH_W-1:0] stable_next;
  wire [BP_THRESH_W-1:0] osc_next;
  wire [BP_THRESH_W-1:0] noprog_next;
  wire                   first;
  wire                   fewer;

  assign first = (in_iter == {{(ITER_W - 1) {1'b0}}, 1'b1});
  assign fewer = first || (in_flips < fewest_reg);
  assign stable_next = (in_flips == {BP_FLIPS_W{1'b0}}) ? stable_reg + 1'b1 : {BP_THRESH_W{1'b0}};
  assign osc_next    = (in_repeat && (in_flips != {BP_FLIPS_W{1'b0}})) ? osc_reg + 1'b1 :
      {BP_THRESH_W{1'b0}};
  assign noprog_next = fewer ? {BP_THRESH_W{1'b0}} : noprog_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      stable_reg <= {BP_THRESH_W{1'b0}};
      osc_reg    <= {BP_THRESH_W{1'b0}};
      noprog_reg <= {BP_THRESH_W{1'b0}};
    end else if (take) begin
      stable_reg <= stable_next;
      osc_reg    <= osc_next;
      noprog_reg <= noprog_next;
    end
  end

  always @(posedge clk) begin
    if (take && fewer) begin
      fewest_reg <= in_flips;
    end
  end

  // ===========================================================================
  // Rules, first match wins
  // ===========================================================================
  wire          unchanged;
  wire          crc_counted;
  wire          resolved;
  wire          converged;
  wire          oscillation;
  wire          unconverged;
  reg     [1:0] lowest;
  integer       index;

  always @(*) begin
    lowest = 2'd0;
    for (index = RNTI_MAX - 1; index >= 0; index = index - 1) begin
      if (in_crc_pass[index]) begin
        lowest = index[1:0];
      end
    end
  end

  // A CRC pass counts only for a word that also passed a second test, the
  // G-matrix test or a decision unchanged since the previous iteration, so
  // the CRC of a noise word is not tested in every mode of every iteration.
  assign unchanged = !first && (in_flips == {BP_FLIPS_W{1'b0}});
  assign crc_counted = (|in_crc_pass) && (in_g_pass || unchanged);
  assign resolved = (term == TERM_CRC) ? crc_counted : (crc_counted && in_g_pass);
  assign converged = ((term == TERM_G) && in_g_pass) ||
      ((stable_limit != {BP_THRESH_W{1'b0}}) && (stable_next >= stable_limit));
  assign oscillation = (osc_limit != {BP_THRESH_W{1'b0}}) && (osc_next >= osc_limit);
  assign unconverged = (in_iter >= {1'b0, iter_cap}) ||
      ((noprog_limit != {BP_THRESH_W{1'b0}}) && (noprog_next >= noprog_limit));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      decided_reg     <= 1'b0;
      decide_reg      <= 1'b0;
      trace_valid_reg <= 1'b0;
      trace_iter_reg  <= {BP_ITER_W{1'b0}};
    end else begin
      trace_valid_reg <= take;
      decide_reg      <= take && (resolved || converged || oscillation || unconverged);
      if (take) begin
        decided_reg    <= resolved || converged || oscillation || unconverged;
        trace_iter_reg <= in_iter[BP_ITER_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      trace_flips_reg     <= in_flips;
      trace_g_pass_reg    <= in_g_pass;
      trace_crc_pass_reg  <= in_crc_pass;
      decide_rnti_idx_reg <= lowest;
      if (resolved) begin
        decide_class_reg <= BPC_RESOLVED;
      end else if (converged) begin
        decide_class_reg <= BPC_CONVERGED;
      end else if (oscillation) begin
        decide_class_reg <= BPC_OSCILLATION;
      end else begin
        decide_class_reg <= BPC_UNCONVERGED;
      end
    end
  end

  assign trace_valid     = trace_valid_reg;
  assign trace_iter      = trace_iter_reg;
  assign trace_flips     = trace_flips_reg;
  assign trace_g_pass    = trace_g_pass_reg;
  assign trace_crc_pass  = trace_crc_pass_reg;
  assign traced          = trace_iter_reg;
  assign decide          = decide_reg;
  assign decide_class    = decide_class_reg;
  assign decide_rnti_idx = decide_rnti_idx_reg;
  assign fewest          = fewest_reg;

endmodule

`default_nettype wire
