// ---------------------------------------------------------------------------
// tmg_secded_dec.v : pipelined Hsiao (104,96) decoder
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_secded_dec #(
    parameter integer DATA_W  = 96,
    parameter integer CHECK_W = 8,
    parameter integer LATENCY = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [ DATA_W-1:0] in_data,
    input  wire [CHECK_W-1:0] in_check,
    output wire               out_valid,
    output wire [ DATA_W-1:0] out_data,
    output wire               out_corrected,
    output wire               out_uncorrectable,
    output wire [CHECK_W-1:0] out_syndrome
);

  `include "tmg_secded_code.vh"

  localparam integer CODE_W = DATA_W + CHECK_W;

  generate
    if (DATA_W != 96 || CHECK_W != 8) begin : g_unsupported_width
      // Elaboration stops here on purpose, because the code is defined for
      // 96 data bits and 8 check bits only.
      tmg_secded_dec_width_not_supported u_unsupported ();
    end
    if (LATENCY != 2) begin : g_unsupported_latency
      // The instantiating unit states the latency that it was built for.
      tmg_secded_dec_latency_is_two u_unsupported ();
    end
  endgenerate

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg               in_valid_reg;
  reg [ DATA_W-1:0] data_reg;
  reg [CHECK_W-1:0] check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      data_reg  <= in_data;
      check_reg <= in_check;
    end
  end

  // ===========================================================================
  // Syndrome and error location
  // ===========================================================================
  wire [CHECK_W-1:0] syndrome;
  wire [ CODE_W-1:0] error_at;
  wire               single_error;
  wire               multiple_error;
  genvar row;
  genvar position;

  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_syndrome
      localparam [DATA_W-1:0] ROW_MASK = secded_row(row);
      assign syndrome[row] = ^(data_reg & ROW_MASK) ^ check_reg[row];
    end

    for (position = 0; position < CODE_W; position = position + 1) begin : g_locate
      localparam [CHECK_W-1:0] COLUMN = secded_column(position);
      assign error_at[position] = (syndrome == COLUMN);
    end
  endgenerate

  assign single_error   = |error_at;
  assign multiple_error = (syndrome != {CHECK_W{1'b0}}) && !single_error;

  // ===========================================================================
  // Output register
  // ===========================================================================
  reg               out_valid_reg;
  reg [ DATA_W-1:0] out_data_reg;
  reg               out_corrected_reg;
  reg               out_uncorrectable_reg;
  reg [CHECK_W-1:0] out_syndrome_reg;

  // Flags are low whenever out_valid is low, so they can drive counters.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg         <= 1'b0;
      out_corrected_reg     <= 1'b0;
      out_uncorrectable_reg <= 1'b0;
    end else begin
      out_valid_reg         <= in_valid_reg;
      out_corrected_reg     <= in_valid_reg && single_error;
      out_uncorrectable_reg <= in_valid_reg && multiple_error;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      out_data_reg     <= data_reg ^ error_at[DATA_W-1:0];
      out_syndrome_reg <= syndrome;
    end
  end

  assign out_valid         = out_valid_reg;
  assign out_data          = out_data_reg;
  assign out_corrected     = out_corrected_reg;
  assign out_uncorrectable = out_uncorrectable_reg;
  assign out_syndrome      = out_syndrome_reg;

endmodule

`default_nettype wire
