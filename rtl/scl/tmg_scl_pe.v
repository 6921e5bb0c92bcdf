// ---------------------------------------------------------------------------
// tmg_scl_pe.v : one path lane of f and g processing elements
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_pe #(
    parameter integer PES   = 64,
    parameter integer LLR_W = 8
) (
    input  wire                 clk,
    input  wire                 load,
    input  wire                 load_g,
    input  wire [PES*LLR_W-1:0] load_first,
    input  wire [PES*LLR_W-1:0] load_second,
    input  wire [      PES-1:0] load_beta,
    output wire [PES*LLR_W-1:0] result
);

  localparam signed [LLR_W:0] LIMIT = (1 << (LLR_W - 1)) - 1;

  // ===========================================================================
  // Operand registers
  // ===========================================================================
  reg                 g_reg;
  reg [PES*LLR_W-1:0] first_reg;
  reg [PES*LLR_W-1:0] second_reg;
  reg [      PES-1:0] beta_reg;

  always @(posedge clk) begin
    if (load) begin
      g_reg      <= load_g;
      first_reg  <= load_first;
      second_reg <= load_second;
      beta_reg   <= load_beta;
    end
  end

  // ===========================================================================
  // f (min-sum) and g, saturated to the internal range
  // ===========================================================================
  genvar pe;

  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_pe
      wire signed [LLR_W-1:0] a;
      wire signed [LLR_W-1:0] b;
      wire        [LLR_W-1:0] magnitude_a;
      wire        [LLR_W-1:0] magnitude_b;
      wire        [LLR_W-1:0] magnitude;
      wire        [LLR_W-1:0] f_value;
      wire signed [  LLR_W:0] sum;
      wire        [LLR_W-1:0] g_value;

      assign a = first_reg[pe*LLR_W+:LLR_W];
      assign b = second_reg[pe*LLR_W+:LLR_W];
      assign magnitude_a = a[LLR_W-1] ? -a : a;
      assign magnitude_b = b[LLR_W-1] ? -b : b;
      assign magnitude = (magnitude_a < magnitude_b) ? magnitude_a : magnitude_b;
      assign f_value = (a[LLR_W-1] ^ b[LLR_W-1]) ? -magnitude : magnitude;

      assign sum = beta_reg[pe] ? ({b[LLR_W-1], b} - {a[LLR_W-1], a}) :
          ({b[LLR_W-1], b} + {a[LLR_W-1], a});
      assign g_value = (sum > LIMIT) ? LIMIT[LLR_W-1:0] :
          (sum < -LIMIT) ? -LIMIT[LLR_W-1:0] : sum[LLR_W-1:0];

      assign result[pe*LLR_W+:LLR_W] = g_reg ? g_value : f_value;
    end
  endgenerate

endmodule

`default_nettype wire
