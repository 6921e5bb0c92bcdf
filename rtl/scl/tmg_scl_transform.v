// ---------------------------------------------------------------------------
// tmg_scl_transform.v : polar transform of a leaf bit vector
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_transform #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] bits,
    output wire [WIDTH-1:0] result
);

  localparam integer LEVELS = $clog2(WIDTH);

  // Each level folds the right half of every block onto its left half
  wire [WIDTH-1:0] level_bits[0:LEVELS];
  genvar level;
  genvar position;

  assign level_bits[0] = bits;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer HALF = 1 << level;
      for (position = 0; position < WIDTH; position = position + 1) begin : g_position
        if ((position & HALF) == 0) begin : g_left
          assign level_bits[level+1][position] = level_bits[level][position] ^
              level_bits[level][position+HALF];
        end else begin : g_right
          assign level_bits[level+1][position] = level_bits[level][position];
        end
      end
    end
  endgenerate

  assign result = level_bits[LEVELS];

endmodule

`default_nettype wire
