// ---------------------------------------------------------------------------
// m41_fresh.sv : no SCL list sort between a reset and the next job start
// ---------------------------------------------------------------------------
`default_nettype none

module m41_fresh (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic leaf_go,
    input logic sorted
);

  // Set by a reset, cleared by the first job start after it
  logic fresh_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) fresh_reg <= 1'b1;
    else if (start) fresh_reg <= 1'b0;
  end

  always_comb begin
    if (fresh_reg) begin
      assert (!leaf_go);
      assert (!sorted);
    end
  end

  // A sort after a reset and a job start, so the checks are not vacuous
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_reg <= 1'b0;
    else if (fresh_reg && start) started_reg <= 1'b1;
  end

  always_comb begin
    cover (started_reg && sorted);
  end

endmodule

// The engine's job start is also the list's start, and its sequencer drives
// the list's leaf_go, so both checks sit in the engine's scope.
bind tmg_scl m41_fresh u_m41_fresh (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (start_reg),
    .leaf_go(leaf_go),
    .sorted (u_list.sorted)
);

`default_nettype wire
