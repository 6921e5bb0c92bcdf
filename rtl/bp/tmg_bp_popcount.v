// ---------------------------------------------------------------------------
// tmg_bp_popcount.v : balanced adder tree of small counts
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_popcount #(
    parameter integer INPUTS = 32,
    parameter integer IN_W   = 1,
    parameter integer OUT_W  = 6
) (
    input  wire [INPUTS*IN_W-1:0] values,
    output wire [      OUT_W-1:0] sum
);

  localparam integer LEVELS = $clog2(INPUTS);
  localparam integer PADDED = 1 << LEVELS;

  // Node m has children 2m and 2m + 1, and the leaves start at PADDED
  wire [2*PADDED*OUT_W-1:OUT_W] tree;
  genvar node;

  generate
    for (node = 0; node < PADDED; node = node + 1) begin : g_leaf
      if (node < INPUTS) begin : g_value
        if (OUT_W > IN_W) begin : g_wide
          assign tree[(PADDED+node)*OUT_W+:OUT_W] = {
            {(OUT_W - IN_W) {1'b0}}, values[node*IN_W+:IN_W]
          };
        end else begin : g_narrow
          assign tree[(PADDED+node)*OUT_W+:OUT_W] = values[node*IN_W+:OUT_W];
        end
      end else begin : g_pad
        assign tree[(PADDED+node)*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end
    for (node = 1; node < PADDED; node = node + 1) begin : g_node
      assign tree[node*OUT_W+:OUT_W] = tree[(2*node)*OUT_W+:OUT_W] + tree[(2*node+1)*OUT_W+:OUT_W];
    end
  endgenerate

  assign sum = tree[OUT_W+:OUT_W];

endmodule

`default_nettype wire
