// ---------------------------------------------------------------------------
// tmg_scl_leaf_ctrl.v : shared control of the per-path leaf units
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_leaf_ctrl #(
    parameter integer PES     = 64,
    parameter integer FAST    = 32,
    parameter integer LEVEL_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    // capture of a step window
    input  wire               capture,
    input  wire [LEVEL_W-1:0] capture_level,
    input  wire               capture_first,
    input  wire               capture_last,
    input  wire [        3:0] capture_extract,
    input  wire               capture_update,
    // to the leaf units
    output wire [    PES-1:0] capture_mask,
    output wire               group_load,
    output wire               total_load,
    output wire               total_first,
    output wire               order_init,
    output wire [   FAST-1:0] order_init_removed,
    output wire               order_reduce,
    output wire               order_pick,
    output wire [        2:0] order_index,
    // status
    output wire               cost_valid,
    output wire               cost_update,
    output wire [        3:0] order_count
);

  // ===========================================================================
  // Lanes of the captured leaf
  // ===========================================================================
  // The mask is decoded from the level ahead of the capture, and each leaf
  // unit registers it beside its LLRs, to keep the decode and its fan-out off
  // the cost sums.
  assign capture_mask = (capture_level >= 4'd6) ? {PES{1'b1}} :
      ~({PES{1'b1}} << (7'd1 << capture_level[2:0]));

  // Positions past the leaf start out removed from the order
  assign order_init_removed = {FAST{1'b1}} << (6'd1 << capture_level[2:0]);
  assign order_init = capture && capture_last;

  // ===========================================================================
  // Cost pipeline: capture, group sums, totals
  // ===========================================================================
  reg sum_valid_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg sum_update_reg;
  reg group_valid_reg;
  reg group_first_reg;
  reg group_last_reg;
  reg group_update_reg;
  reg cost_valid_reg;
  reg cost_update_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      sum_valid_reg   <= 1'b0;
      group_valid_reg <= 1'b0;
      cost_valid_reg  <= 1'b0;
      cost_update_reg <= 1'b0;
    end else begin
      sum_valid_reg   <= capture;
      group_valid_reg <= sum_valid_reg;
      cost_valid_reg  <= group_valid_reg && group_last_reg;
      cost_update_reg <= group_valid_reg && group_last_reg && group_update_reg;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      sum_first_reg  <= capture_first;
      sum_last_reg   <= capture_last;
      sum_update_reg <= capture_update;
    end
    if (sum_valid_reg) begin
      group_first_reg  <= sum_first_reg;
      group_last_reg   <= sum_last_reg;
      group_update_reg <= sum_update_reg;
    end
  end

  assign group_load  = sum_valid_reg;
  assign total_load  = group_valid_reg;
  assign total_first = group_first_reg;
  assign cost_valid  = cost_valid_reg;
  assign cost_update = cost_update_reg;

  // ===========================================================================
  // Order extraction, one entry every two cycles
  // ===========================================================================
  reg  [3:0] wanted_reg;
  reg  [3:0] count_reg;
  reg        phase_reg;
  wire       running;

  assign running = (count_reg < wanted_reg);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      wanted_reg <= 4'd0;
      count_reg  <= 4'd0;
      phase_reg  <= 1'b0;
    end else if (capture && capture_last) begin
      wanted_reg <= capture_extract;
      count_reg  <= 4'd0;
      phase_reg  <= 1'b0;
    end else if (running) begin
      phase_reg <= !phase_reg;
      if (phase_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  assign order_reduce = running && !phase_reg;
  assign order_pick   = running && phase_reg;
  assign order_index  = count_reg[2:0];
  assign order_count  = count_reg;

endmodule

`default_nettype wire
