// ---------------------------------------------------------------------------
// tmg_scl_bits.v : decided information bits of every path
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_bits #(
    parameter integer PATHS  = 8,
    parameter integer PATH_W = 3,
    parameter integer FAST   = 32,
    parameter integer INFO   = 164
) (
    input  wire                    clk,
    input  wire                    fin_valid,
    input  wire [PATHS*PATH_W-1:0] fin_origin,
    input  wire [  PATHS*FAST-1:0] fin_info,
    input  wire [             7:0] fin_base,
    input  wire [             5:0] fin_count,
    input  wire [      PATH_W-1:0] rd_path,
    output wire [        INFO-1:0] rd_bits
);

  reg  [INFO-1:0] bits_reg[0:PATHS-1];
  wire [INFO-1:0] window;
  genvar path;

  assign window = ~({INFO{1'b1}} << fin_count) << fin_base;

  // ===========================================================================
  // Copy from the origin and write the leaf's window
  // ===========================================================================
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      wire [PATH_W-1:0] origin;
      wire [  INFO-1:0] placed;

      assign origin = fin_origin[path*PATH_W+:PATH_W];
      assign placed = {{(INFO - FAST) {1'b0}}, fin_info[path*FAST+:FAST]} << fin_base;

      always @(posedge clk) begin
        if (fin_valid) begin
          bits_reg[path] <= (bits_reg[origin] & ~window) | (placed & window);
        end
      end
    end
  endgenerate

  assign rd_bits = bits_reg[rd_path];

endmodule

`default_nettype wire
