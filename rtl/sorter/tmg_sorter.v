// ---------------------------------------------------------------------------
// tmg_sorter.v : pipelined 16-to-8 path selection network
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_sorter #(
    parameter integer LANES    = 16,
    parameter integer OUTPUTS  = 8,
    parameter integer METRIC_W = 10,
    parameter integer INDEX_W  = 4,
    parameter integer LIST_W   = 2,
    parameter integer LATENCY  = 2
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire [  LANES*METRIC_W-1:0] in_metric,
    input  wire [           LANES-1:0] in_mask,
    input  wire [          LIST_W-1:0] in_list_log2,
    output wire                        out_valid,
    output wire [ OUTPUTS*INDEX_W-1:0] out_index,
    output wire [OUTPUTS*METRIC_W-1:0] out_metric,
    output wire [         OUTPUTS-1:0] out_mask
);

  localparam integer PAIRS = LANES * (LANES - 1) / 2;
  localparam integer RANK_W = INDEX_W + 1;

  generate
    if (LATENCY != 2) begin : g_unsupported_latency
      // The instantiating unit states the latency that it was built for.
      tmg_sorter_latency_is_two u_unsupported ();
    end
    if ((1 << INDEX_W) < LANES || (1 << ((1 << LIST_W) - 1)) > OUTPUTS) begin : g_unsupported_size
      tmg_sorter_size_not_supported u_unsupported ();
    end
  endgenerate

  // Position of lane pair (first, second), first < second, in the pair vector
  function integer pair_index;
    input integer lower;
    input integer upper;
    begin
      pair_index = lower * LANES - (lower * (lower + 1)) / 2 + (upper - lower - 1);
    end
  endfunction

  // ===========================================================================
  // Stage 1: pairwise comparison
  // ===========================================================================
  // Lane a precedes lane b (a < b) when a is valid and b is not, or when both
  // are valid and a's metric is not larger. Equal metrics go to the lower lane.
  wire [PAIRS-1:0] precede;
  genvar first;
  genvar second;

  generate
    for (first = 0; first < LANES; first = first + 1) begin : g_first
      for (second = first + 1; second < LANES; second = second + 1) begin : g_second
        localparam integer PAIR = pair_index(first, second);

        wire [METRIC_W-1:0] first_metric;
        wire [METRIC_W-1:0] second_metric;

        assign first_metric = in_metric[first*METRIC_W+:METRIC_W];
        assign second_metric = in_metric[second*METRIC_W+:METRIC_W];
        assign precede[PAIR] = in_mask[first] && (!in_mask[second] || first_metric <= second_metric);
      end
    end
  endgenerate

  reg                      compared_valid_reg;
  reg [         PAIRS-1:0] precede_reg;
  reg [LANES*METRIC_W-1:0] metric_reg;
  reg [         LANES-1:0] mask_reg;
  reg [        LIST_W-1:0] list_log2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      compared_valid_reg <= 1'b0;
    end else begin
      compared_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      precede_reg   <= precede;
      metric_reg    <= in_metric;
      mask_reg      <= in_mask;
      list_log2_reg <= in_list_log2;
    end
  end

  // ===========================================================================
  // Stage 2: rank count and one-hot selection
  // ===========================================================================
  reg     [    LANES*RANK_W-1:0] rank;
  reg     [         OUTPUTS-1:0] list_allows;
  reg     [   OUTPUTS*LANES-1:0] select;
  reg     [OUTPUTS*METRIC_W-1:0] selected_metric;
  reg     [ OUTPUTS*INDEX_W-1:0] selected_index;
  reg     [         OUTPUTS-1:0] selected_mask;
  integer                        rank_lane;
  integer                        other;
  integer                        allow_slot;
  integer                        lane;
  integer                        slot;

  // Rank of a lane is the number of lanes that precede it
  always @(*) begin
    rank = {(LANES * RANK_W) {1'b0}};
    for (rank_lane = 0; rank_lane < LANES; rank_lane = rank_lane + 1) begin
      for (other = 0; other < LANES; other = other + 1) begin
        if (other < rank_lane) begin
          rank[rank_lane*RANK_W+:RANK_W] = rank[rank_lane*RANK_W+:RANK_W] +
              {{(RANK_W - 1) {1'b0}}, precede_reg[pair_index(other, rank_lane)]};
        end else if (other > rank_lane) begin
          rank[rank_lane*RANK_W+:RANK_W] = rank[rank_lane*RANK_W+:RANK_W] +
              {{(RANK_W - 1) {1'b0}}, !precede_reg[pair_index(rank_lane, other)]};
        end
      end
    end
  end

  // Outputs below the list size
  always @(*) begin
    for (allow_slot = 0; allow_slot < OUTPUTS; allow_slot = allow_slot + 1) begin
      list_allows[allow_slot] = (allow_slot < (1 << list_log2_reg));
    end
  end

  always @(*) begin
    select          = {(OUTPUTS * LANES) {1'b0}};
    selected_metric = {(OUTPUTS * METRIC_W) {1'b0}};
    selected_index  = {(OUTPUTS * INDEX_W) {1'b0}};
    selected_mask   = {OUTPUTS{1'b0}};
    for (slot = 0; slot < OUTPUTS; slot = slot + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        select[slot*LANES+lane] = mask_reg[lane] && list_allows[slot] &&
            (rank[lane*RANK_W+:RANK_W] == slot[RANK_W-1:0]);
        selected_metric[slot*METRIC_W+:METRIC_W] = selected_metric[slot*METRIC_W+:METRIC_W] |
            ({METRIC_W{select[slot*LANES+lane]}} & metric_reg[lane*METRIC_W+:METRIC_W]);
        selected_index[slot*INDEX_W+:INDEX_W] = selected_index[slot*INDEX_W+:INDEX_W] |
            ({INDEX_W{select[slot*LANES+lane]}} & lane[INDEX_W-1:0]);
      end
      selected_mask[slot] = |select[slot*LANES+:LANES];
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  reg                        out_valid_reg;
  reg [         OUTPUTS-1:0] out_mask_reg;
  reg [OUTPUTS*METRIC_W-1:0] out_metric_reg;
  reg [ OUTPUTS*INDEX_W-1:0] out_index_reg;

  // The mask is low whenever out_valid is low
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_mask_reg  <= {OUTPUTS{1'b0}};
    end else begin
      out_valid_reg <= compared_valid_reg;
      out_mask_reg  <= compared_valid_reg ? selected_mask : {OUTPUTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (compared_valid_reg) begin
      out_metric_reg <= selected_metric;
      out_index_reg  <= selected_index;
    end
  end

  assign out_valid  = out_valid_reg;
  assign out_mask   = out_mask_reg;
  assign out_metric = out_metric_reg;
  assign out_index  = out_index_reg;

endmodule

`default_nettype wire
