// ---------------------------------------------------------------------------
// tmg_secded_enc.v : Hsiao (104,96) check-bit encoder
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_secded_enc #(
    parameter integer DATA_W  = 96,
    parameter integer CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  `include "tmg_secded_code.vh"

  genvar row;

  generate
    if (DATA_W != 96 || CHECK_W != 8) begin : g_unsupported
      // Elaboration stops here on purpose, because the code is defined for
      // 96 data bits and 8 check bits only.
      tmg_secded_enc_width_not_supported u_unsupported ();
    end

    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      localparam [DATA_W-1:0] ROW_MASK = secded_row(row);
      assign check[row] = ^(data & ROW_MASK);
    end
  endgenerate

endmodule

`default_nettype wire
