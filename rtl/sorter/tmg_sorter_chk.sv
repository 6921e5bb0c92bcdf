// ---------------------------------------------------------------------------
// tmg_sorter_chk.sv : the sorter keeps the L smallest candidates in order
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_sorter_chk #(
    parameter int LANES    = 16,
    parameter int OUTPUTS  = 8,
    parameter int METRIC_W = 10,
    parameter int INDEX_W  = 4,
    parameter int LIST_W   = 2,
    parameter int LATENCY  = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic [  LANES*METRIC_W-1:0] in_metric,
    input logic [           LANES-1:0] in_mask,
    input logic [          LIST_W-1:0] in_list_log2,
    input logic                        out_valid,
    input logic [ OUTPUTS*INDEX_W-1:0] out_index,
    input logic [OUTPUTS*METRIC_W-1:0] out_metric,
    input logic [         OUTPUTS-1:0] out_mask
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam int KEY_W = METRIC_W + INDEX_W;

  // ===========================================================================
  // Reference rules
  // ===========================================================================
  function automatic int expected_count(logic [LANES-1:0] mask, logic [LIST_W-1:0] list_log2);
    int valid_lanes;
    int list_size;
    valid_lanes = $countones(mask);
    list_size   = 1 << list_log2;
    return (valid_lanes < list_size) ? valid_lanes : list_size;
  endfunction

  // Functions take every signal as an argument, so assertions pass them
  // sampled values.
  function automatic logic [KEY_W-1:0] output_key(logic [OUTPUTS*INDEX_W-1:0] index,
                                                  logic [OUTPUTS*METRIC_W-1:0] metric, int slot);
    return {metric[slot*METRIC_W+:METRIC_W], index[slot*INDEX_W+:INDEX_W]};
  endfunction

  // Every output names a valid lane and carries that lane's metric
  function automatic logic members_ok(
      logic [LANES*METRIC_W-1:0] metric, logic [LANES-1:0] mask, logic [OUTPUTS*INDEX_W-1:0] index,
      logic [OUTPUTS*METRIC_W-1:0] sorted, logic [OUTPUTS-1:0] valid);
    int lane;
    for (int slot = 0; slot < $countones(valid); slot++) begin
      lane = int'(index[slot*INDEX_W+:INDEX_W]);
      if (!mask[lane] || metric[lane*METRIC_W+:METRIC_W] != sorted[slot*METRIC_W+:METRIC_W])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Outputs rise strictly by (metric, lane index)
  function automatic logic order_ok(logic [OUTPUTS*INDEX_W-1:0] index,
                                    logic [OUTPUTS*METRIC_W-1:0] sorted, logic [OUTPUTS-1:0] valid);
    for (int slot = 1; slot < $countones(valid); slot++) begin
      if (output_key(index, sorted, slot - 1) >= output_key(index, sorted, slot)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // No valid lane left out comes before the last output
  function automatic logic smallest_ok(
      logic [LANES*METRIC_W-1:0] metric, logic [LANES-1:0] mask, logic [OUTPUTS*INDEX_W-1:0] index,
      logic [OUTPUTS*METRIC_W-1:0] sorted, logic [OUTPUTS-1:0] valid);
    int               count;
    logic [LANES-1:0] taken;
    logic [KEY_W-1:0] lane_key;
    count = $countones(valid);
    taken = '0;
    if (count == 0) return 1'b1;
    for (int slot = 0; slot < count; slot++) taken[index[slot*INDEX_W+:INDEX_W]] = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_key = {metric[lane*METRIC_W+:METRIC_W], INDEX_W'(lane)};
      if (mask[lane] && !taken[lane] && lane_key < output_key(index, sorted, count - 1))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_latency :
  assert property (@(posedge clk) in_valid |-> ##LATENCY out_valid)
  else $error("input valid not followed by output valid");

  a_no_spurious_output :
  assert property (@(posedge clk) out_valid |-> $past(in_valid, LATENCY))
  else $error("output valid without an input");

  a_mask_quiet :
  assert property (@(posedge clk) !out_valid |-> out_mask == '0)
  else $error("output mask set without output valid");

  a_count :
  assert property (@(posedge clk)
                   out_valid |-> out_mask == (OUTPUTS'(1) << expected_count(
      $past(in_mask, LATENCY), $past(in_list_log2, LATENCY)
  )) - 1'b1)
  else
    $error(
        "output mask %b, expected %0d outputs",
        $sampled(
            out_mask
        ),
        expected_count(
            $past(in_mask, LATENCY), $past(in_list_log2, LATENCY)
        )
    );

  a_members :
  assert property (@(posedge clk) out_valid |-> members_ok(
      $past(in_metric, LATENCY), $past(in_mask, LATENCY), out_index, out_metric, out_mask
  ))
  else $error("an output is not a valid lane with its own metric");

  a_order :
  assert property (@(posedge clk) out_valid |-> order_ok(
      out_index, out_metric, out_mask
  ))
  else $error("outputs out of order");

  a_keeps_smallest :
  assert property (@(posedge clk) out_valid |-> smallest_ok(
      $past(in_metric, LATENCY), $past(in_mask, LATENCY), out_index, out_metric, out_mask
  ))
  else $error("a smaller valid lane was left out");

endmodule
