// ---------------------------------------------------------------------------
// sorter_order.sv : selection proof harness of the path sorter
// ---------------------------------------------------------------------------
`default_nettype none

module sorter_order #(
    parameter int LANES    = 16,
    parameter int OUTPUTS  = 8,
    parameter int METRIC_W = 10,
    parameter int INDEX_W  = 4,
    parameter int LIST_W   = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic [LANES*METRIC_W-1:0] in_metric,
    input logic [         LANES-1:0] in_mask,
    input logic [        LIST_W-1:0] in_list_log2
);

  localparam int KEY_W = METRIC_W + INDEX_W;
  localparam int COUNT_W = $clog2(LANES + OUTPUTS + 1);

  logic                        out_valid;
  logic [ OUTPUTS*INDEX_W-1:0] out_index;
  logic [OUTPUTS*METRIC_W-1:0] out_metric;
  logic [         OUTPUTS-1:0] out_mask;

  tmg_sorter #(
      .LANES   (LANES),
      .OUTPUTS (OUTPUTS),
      .METRIC_W(METRIC_W),
      .INDEX_W (INDEX_W),
      .LIST_W  (LIST_W),
      .LATENCY (2)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_metric   (in_metric),
      .in_mask     (in_mask),
      .in_list_log2(in_list_log2),
      .out_valid   (out_valid),
      .out_index   (out_index),
      .out_metric  (out_metric),
      .out_mask    (out_mask)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Reset is applied in the first cycle and is free afterwards
  logic first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (first) assume (!rst_n);
  end

  // ===========================================================================
  // Inputs of two cycles ago
  // ===========================================================================
  logic [1:0]                     valid_delay;
  logic [1:0][LANES*METRIC_W-1:0] metric_delay;
  logic [1:0][         LANES-1:0] mask_delay;
  logic [1:0][        LIST_W-1:0] list_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[0], in_valid};
    end
    metric_delay <= {metric_delay[0], in_metric};
    mask_delay   <= {mask_delay[0], in_mask};
    list_delay   <= {list_delay[0], in_list_log2};
  end

  // ===========================================================================
  // Reference rules
  // ===========================================================================
  // Keys are (metric, lane index), so equal metrics go to the lower lane
  logic [LANES*METRIC_W-1:0] metric;
  logic [         LANES-1:0] mask;
  logic [       COUNT_W-1:0] valid_lanes;
  logic [       COUNT_W-1:0] expected_count;
  logic [         OUTPUTS:0] expected_mask;
  logic [       COUNT_W-1:0] output_count;
  logic [ OUTPUTS*KEY_W-1:0] output_key;
  logic [         LANES-1:0] taken;
  logic                      members_ok;
  logic                      order_ok;
  logic                      smallest_ok;

  assign metric = metric_delay[1];
  assign mask   = mask_delay[1];

  always_comb begin
    valid_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) valid_lanes = valid_lanes + COUNT_W'(mask[lane]);
    expected_count = (valid_lanes < COUNT_W'(1 << list_delay[1])) ?
        valid_lanes : COUNT_W'(1 << list_delay[1]);
    expected_mask = ((OUTPUTS + 1)'(1) << expected_count) - 1'b1;

    output_count = '0;
    for (int slot = 0; slot < OUTPUTS; slot++) begin
      output_count = output_count + COUNT_W'(out_mask[slot]);
      output_key[slot*KEY_W+:KEY_W] = {
        out_metric[slot*METRIC_W+:METRIC_W], out_index[slot*INDEX_W+:INDEX_W]
      };
    end

    // Every output names a valid lane and carries its metric
    members_ok = 1'b1;
    taken = '0;
    for (int slot = 0; slot < OUTPUTS; slot++) begin
      if (out_mask[slot]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_index[slot*INDEX_W+:INDEX_W] == INDEX_W'(lane)) begin
            taken[lane] = 1'b1;
            if (!mask[lane] || metric[lane*METRIC_W+:METRIC_W] != out_metric[slot*METRIC_W+:METRIC_W])
              members_ok = 1'b0;
          end
        end
      end
    end

    // Outputs rise strictly by key
    order_ok = 1'b1;
    for (int slot = 1; slot < OUTPUTS; slot++) begin
      if (out_mask[slot] && output_key[(slot-1)*KEY_W+:KEY_W] >= output_key[slot*KEY_W+:KEY_W])
        order_ok = 1'b0;
    end

    // No valid lane left out has a key below any output
    smallest_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < OUTPUTS; slot++) begin
        if (mask[lane] && !taken[lane] && out_mask[slot] &&
            {metric[lane*METRIC_W+:METRIC_W], INDEX_W'(lane)} < output_key[slot*KEY_W+:KEY_W])
          smallest_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @* begin
    if (!first) begin
      a_latency : assert (out_valid == valid_delay[1]);
      a_mask_quiet : assert (out_valid || out_mask == '0);
`ifndef STAGE_ONLY
      a_count : assert (!out_valid || out_mask == expected_mask[OUTPUTS-1:0]);
      a_members : assert (!out_valid || members_ok);
      a_order : assert (!out_valid || order_ok);
      a_keeps_smallest : assert (!out_valid || smallest_ok);
`endif
    end
  end

  // Induction strengthening: the first stage holds the inputs of one cycle
  // ago and their pairwise order by key
  logic [LANES-1:0][LANES-1:0] key_first;
  logic                        stage_ok;

  always_comb begin
    stage_ok = (dut.metric_reg == metric_delay[0]) && (dut.mask_reg == mask_delay[0]) &&
               (dut.list_log2_reg == list_delay[0]);
    for (int lower = 0; lower < LANES; lower++) begin
      for (int upper = 0; upper < LANES; upper++) begin
        key_first[lower][upper] = mask_delay[0][lower] && (!mask_delay[0][upper] ||
            metric_delay[0][lower*METRIC_W+:METRIC_W] <= metric_delay[0][upper*METRIC_W+:METRIC_W]);
        if (lower < upper &&
            dut.precede_reg[lower*LANES-(lower*(lower+1))/2+(upper-lower-1)] != key_first[lower][upper])
          stage_ok = 1'b0;
      end
    end
  end

  always @* begin
    if (!first) begin
      s_stage_valid : assert (dut.compared_valid_reg == valid_delay[0]);
      s_stage : assert (!valid_delay[0] || stage_ok);
    end
  end

  // Reachability: a full list of 8 with tied metrics
  always @* begin
    if (!first) begin
      c_full_tie :
      cover (out_valid && out_mask == '1 &&
                          out_metric[0+:METRIC_W] == out_metric[METRIC_W+:METRIC_W]);
      c_short :
      cover (out_valid && valid_lanes == 3 && list_delay[1] == 2'd3 && out_mask == 8'b111);
    end
  end

endmodule

`default_nettype wire
