// ---------------------------------------------------------------------------
// tmg_secded_cache_dec.v : pipelined Hsiao (256,247) decoder
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_secded_cache_dec (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_check,
    out_valid,
    out_data,
    out_corrected,
    out_uncorrectable,
    out_syndrome
);

  `include "tmg_secded_cache_code.vh"

  parameter integer LATENCY = 2;

  localparam integer DATA_W = CACHE_SECDED_DATA_W;
  localparam integer CHECK_W = CACHE_SECDED_CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DATA_W-1:0] in_data;
  input wire [CHECK_W-1:0] in_check;
  output wire out_valid;
  output wire [DATA_W-1:0] out_data;
  output wire out_corrected;
  output wire out_uncorrectable;
  output wire [CHECK_W-1:0] out_syndrome;

  generate
    if (LATENCY != 2) begin : g_unsupported_latency
      // The instantiating unit states the latency that it was built for.
      tmg_secded_cache_dec_latency_is_two u_unsupported ();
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
  // Every odd-weight syndrome is a column, so a syndrome of odd weight is
  // taken as a single error and one of even weight as uncorrectable.
  wire [CHECK_W-1:0] syndrome;
  wire [ DATA_W-1:0] error_at;
  wire               odd_weight;
  genvar row;
  genvar position;

  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_syndrome
      localparam [DATA_W-1:0] ROW_MASK = CACHE_SECDED_ROWS[row*DATA_W+:DATA_W];
      assign syndrome[row] = ^(data_reg & ROW_MASK) ^ check_reg[row];
    end

    for (position = 0; position < DATA_W; position = position + 1) begin : g_locate
      localparam [CHECK_W-1:0] COLUMN = CACHE_SECDED_COLUMNS[position*CHECK_W+:CHECK_W];
      assign error_at[position] = (syndrome == COLUMN);
    end
  endgenerate

  assign odd_weight = ^syndrome;

  // ===========================================================================
  // Output register
  // ===========================================================================
  reg               out_valid_reg;
  reg [ DATA_W-1:0] out_data_reg;
  reg               out_corrected_reg;
  reg               out_uncorrectable_reg;
  reg [CHECK_W-1:0] out_syndrome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg         <= 1'b0;
      out_corrected_reg     <= 1'b0;
      out_uncorrectable_reg <= 1'b0;
    end else begin
      out_valid_reg         <= in_valid_reg;
      out_corrected_reg     <= in_valid_reg && odd_weight;
      out_uncorrectable_reg <= in_valid_reg && !odd_weight && (syndrome != {CHECK_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      out_data_reg     <= data_reg ^ error_at;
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
