// ---------------------------------------------------------------------------
// tmg_scl_leaf.v : leaf LLRs, costs and reliability order of one path
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_leaf #(
    parameter integer PES   = 64,
    parameter integer LLR_W = 8,
    parameter integer FAST  = 32,
    parameter integer PM_W  = 10,
    parameter integer LIST  = 8
) (
    input  wire                 clk,
    // capture of a step window that produced leaf LLRs
    input  wire                 capture,
    input  wire [PES*LLR_W-1:0] capture_data,
    input  wire [      PES-1:0] capture_mask,
    // cost pipeline
    input  wire                 group_load,
    input  wire                 total_load,
    input  wire                 total_first,
    // reliability order
    input  wire                 order_init,
    input  wire [     FAST-1:0] order_init_removed,
    input  wire                 order_reduce,
    input  wire                 order_pick,
    input  wire [          2:0] order_index,
    // decisions and costs
    output wire                 parity,
    output wire [     PM_W-1:0] cost_zero,
    output wire [     PM_W-1:0] cost_one,
    // entry t-1 is the t-th least reliable position
    output wire [   LIST*5-1:0] order_position,
    output wire [   LIST*7-1:0] order_magnitude,
    output wire [   LIST*8-1:0] order_sum,
    output wire [   LIST*7-1:0] order_difference
);

  localparam integer GROUPS = PES / 8;
  localparam integer GROUP_W = 10;
  localparam integer TOTAL_W = GROUP_W + 4;
  localparam [TOTAL_W-1:0] COST_MAX = {{(TOTAL_W - PM_W) {1'b0}}, {PM_W{1'b1}}};
  localparam [7:0] KEY_REMOVED = 8'hFF;

  // ===========================================================================
  // Capture and hard decisions
  // ===========================================================================
  // The mask is applied at capture into a negative and a positive flag per
  // lane. The mask is the same for every path, so a register of the mask
  // alone would be shared by all paths and its fan-out would slow the costs.
  // Each lane keeps |a| in place of a, because the costs and the order read
  // only the size and the flags carry the sign. The negation then sits on
  // the capture path, which has time, and not ahead of the sums and compares.
  reg  [PES*LLR_W-1:0] absolute_reg;
  reg  [      PES-1:0] negative_reg;
  reg  [      PES-1:0] positive_reg;
  wire [PES*LLR_W-1:0] capture_absolute;
  wire [      PES-1:0] capture_sign;
  genvar lane;

  generate
    for (lane = 0; lane < PES; lane = lane + 1) begin : g_sign
      wire [LLR_W-1:0] llr;

      assign llr = capture_data[lane*LLR_W+:LLR_W];
      assign capture_sign[lane] = llr[LLR_W-1];
      assign capture_absolute[lane*LLR_W+:LLR_W] = llr[LLR_W-1] ? -llr : llr;
    end
  endgenerate

  always @(posedge clk) begin
    if (capture) begin
      absolute_reg <= capture_absolute;
      negative_reg <= capture_mask & capture_sign;
      positive_reg <= capture_mask & ~capture_sign;
    end
  end

  // The parity of the hard decisions is registered a cycle after the
  // capture. The list reads it only in a split step, which comes later.
  reg parity_reg;

  always @(posedge clk) begin
    parity_reg <= ^negative_reg[FAST-1:0];
  end

  assign parity = parity_reg;

  // ===========================================================================
  // Costs: sum of |a| over a < 0 and of a over a > 0
  // ===========================================================================
  reg     [GROUPS*GROUP_W-1:0] zero_group_reg;
  reg     [GROUPS*GROUP_W-1:0] one_group_reg;
  reg     [GROUPS*GROUP_W-1:0] zero_group;
  reg     [GROUPS*GROUP_W-1:0] one_group;
  wire    [   PES*GROUP_W-1:0] zero_term;
  wire    [   PES*GROUP_W-1:0] one_term;
  integer                      index;

  // Each lane's term is selected first, so that a group is a plain sum of
  // eight terms and can be built as an adder tree
  generate
    for (lane = 0; lane < PES; lane = lane + 1) begin : g_term
      wire [GROUP_W-1:0] absolute;

      assign absolute = {{(GROUP_W - LLR_W) {1'b0}}, absolute_reg[lane*LLR_W+:LLR_W]};
      assign zero_term[lane*GROUP_W+:GROUP_W] = negative_reg[lane] ? absolute : {GROUP_W{1'b0}};
      assign one_term[lane*GROUP_W+:GROUP_W] = positive_reg[lane] ? absolute : {GROUP_W{1'b0}};
    end
  endgenerate

  always @(*) begin
    zero_group = {(GROUPS * GROUP_W) {1'b0}};
    one_group  = {(GROUPS * GROUP_W) {1'b0}};
    for (index = 0; index < PES; index = index + 1) begin
      zero_group[(index>>3)*GROUP_W+:GROUP_W] = zero_group[(index>>3)*GROUP_W+:GROUP_W] +
          zero_term[index*GROUP_W+:GROUP_W];
      one_group[(index>>3)*GROUP_W+:GROUP_W] = one_group[(index>>3)*GROUP_W+:GROUP_W] +
          one_term[index*GROUP_W+:GROUP_W];
    end
  end

  always @(posedge clk) begin
    if (group_load) begin
      zero_group_reg <= zero_group;
      one_group_reg  <= one_group;
    end
  end

  // Totals saturate at the metric limit, which is all that a metric add uses
  reg [   PM_W-1:0] zero_total_reg;
  reg [   PM_W-1:0] one_total_reg;
  reg [TOTAL_W-1:0] zero_sum;
  reg [TOTAL_W-1:0] one_sum;
  integer group;

  always @(*) begin
    zero_sum = total_first ? {TOTAL_W{1'b0}} : {{(TOTAL_W - PM_W) {1'b0}}, zero_total_reg};
    one_sum  = total_first ? {TOTAL_W{1'b0}} : {{(TOTAL_W - PM_W) {1'b0}}, one_total_reg};
    for (group = 0; group < GROUPS; group = group + 1) begin
      zero_sum = zero_sum + {4'd0, zero_group_reg[group*GROUP_W+:GROUP_W]};
      one_sum  = one_sum + {4'd0, one_group_reg[group*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (total_load) begin
      zero_total_reg <= (zero_sum > COST_MAX) ? COST_MAX[PM_W-1:0] : zero_sum[PM_W-1:0];
      one_total_reg  <= (one_sum > COST_MAX) ? COST_MAX[PM_W-1:0] : one_sum[PM_W-1:0];
    end
  end

  assign cost_zero = zero_total_reg;
  assign cost_one  = one_total_reg;

  // ===========================================================================
  // Reliability order
  // ===========================================================================
  // One extraction every two cycles: the reduce cycle takes the 32 keys down
  // to four, the pick cycle chooses the winner and removes it for the next
  // round. A key ties to the lower position.
  reg  [  FAST-1:0] removed_reg;
  reg  [  4*13-1:0] quarter_reg;
  reg  [LIST*5-1:0] position_reg;
  reg  [LIST*7-1:0] magnitude_reg;
  reg  [LIST*8-1:0] sum_reg;
  reg  [LIST*7-1:0] difference_reg;
  wire [ 32*13-1:0] level0;
  wire [ 16*13-1:0] level1;
  wire [  8*13-1:0] level2;
  wire [  4*13-1:0] level3;
  wire [  2*13-1:0] level4;
  wire [    13-1:0] level5;
  genvar node;

  // A node is {key, position}; the right input wins only when strictly smaller
  function automatic [12:0] pick;
    input [12:0] left;
    input [12:0] right;
    begin
      pick = (right[12:5] < left[12:5]) ? right : left;
    end
  endfunction

  generate
    for (node = 0; node < FAST; node = node + 1) begin : g_key
      localparam [4:0] POSITION = node;
      wire [6:0] magnitude;

      // The key is |a| modulo 128, so -128 reads as 0
      assign magnitude = absolute_reg[node*LLR_W+:7];
      assign level0[node*13+:13] = {
        (removed_reg[node] ? KEY_REMOVED : {1'b0, magnitude}), POSITION
      };
    end
    for (node = 0; node < 16; node = node + 1) begin : g_level1
      assign level1[node*13+:13] = pick(level0[(2*node)*13+:13], level0[(2*node+1)*13+:13]);
    end
    for (node = 0; node < 8; node = node + 1) begin : g_level2
      assign level2[node*13+:13] = pick(level1[(2*node)*13+:13], level1[(2*node+1)*13+:13]);
    end
    for (node = 0; node < 4; node = node + 1) begin : g_level3
      assign level3[node*13+:13] = pick(level2[(2*node)*13+:13], level2[(2*node+1)*13+:13]);
    end
    for (node = 0; node < 2; node = node + 1) begin : g_level4
      assign level4[node*13+:13] = pick(
          quarter_reg[(2*node)*13+:13], quarter_reg[(2*node+1)*13+:13]
      );
    end
  endgenerate

  assign level5 = pick(level4[0+:13], level4[13+:13]);

  wire       winner_found;
  wire [4:0] winner_position;
  wire [6:0] winner_magnitude;
  wire       first_entry;
  wire [7:0] sum_with_first;
  wire [6:0] difference_to_first;

  // The order never asks for more entries than the leaf has positions, so a
  // removed key wins only if that rule is broken; it is then not recorded.
  assign winner_found        = !level5[12];
  assign winner_position     = level5[4:0];
  assign winner_magnitude    = level5[11:5];
  // Entry 0 is its own first entry, so its sum is twice its magnitude and its
  // difference is zero. The adds take the stored first magnitude alone, and
  // the choice follows them.
  assign first_entry         = (order_index == 3'd0);
  assign sum_with_first      = {1'b0, winner_magnitude} + {1'b0, magnitude_reg[6:0]};
  assign difference_to_first = winner_magnitude - magnitude_reg[6:0];

  always @(posedge clk) begin
    if (order_init) begin
      removed_reg <= order_init_removed;
    end else if (order_pick && winner_found) begin
      removed_reg[winner_position] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (order_reduce) begin
      quarter_reg <= level3;
    end
  end

  always @(posedge clk) begin
    if (order_pick && winner_found) begin
      position_reg[order_index*5+:5]   <= winner_position;
      magnitude_reg[order_index*7+:7]  <= winner_magnitude;
      sum_reg[order_index*8+:8]        <= first_entry ? {winner_magnitude, 1'b0} : sum_with_first;
      difference_reg[order_index*7+:7] <= first_entry ? 7'd0 : difference_to_first;
    end
  end

  assign order_position   = position_reg;
  assign order_magnitude  = magnitude_reg;
  assign order_sum        = sum_reg;
  assign order_difference = difference_reg;

endmodule

`default_nettype wire
