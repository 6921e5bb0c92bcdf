// ---------------------------------------------------------------------------
// tmg_secded_cache_enc.v : Hsiao (256,247) check-bit encoder
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_secded_cache_enc (
    data,
    check
);

  `include "tmg_secded_cache_code.vh"

  input wire [CACHE_SECDED_DATA_W-1:0] data;
  output wire [CACHE_SECDED_CHECK_W-1:0] check;

  genvar row;

  generate
    for (row = 0; row < CACHE_SECDED_CHECK_W; row = row + 1) begin : g_check
      localparam [CACHE_SECDED_DATA_W-1:0] ROW_MASK =
          CACHE_SECDED_ROWS[row*CACHE_SECDED_DATA_W+:CACHE_SECDED_DATA_W];
      assign check[row] = ^(data & ROW_MASK);
    end
  endgenerate

endmodule

`default_nettype wire
