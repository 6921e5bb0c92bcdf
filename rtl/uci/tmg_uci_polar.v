// ---------------------------------------------------------------------------
// tmg_uci_polar.v : polar transform and sub-block interleaver
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_uci_polar (
    clk,
    rst_n,
    clear,
    log2n,
    u_valid,
    u_bits,
    y_valid,
    y_bits
);

  `include "tmg_defs.vh"

  localparam integer N = NMAX_ENC;
  localparam integer STAGES = 10;
  localparam integer HALF_STAGES = 5;
  localparam integer BLOCKS = 32;
  localparam integer SIZES = LOG2N_MAX_ENC - LOG2N_MIN + 1;

  // Sub-block pattern P(i) of TS 38.212 table 5.4.1.1-1, five bits per entry
  localparam [BLOCKS*5-1:0] PATTERN = {
    5'd31,
    5'd30,
    5'd29,
    5'd27,
    5'd28,
    5'd26,
    5'd25,
    5'd24,
    5'd23,
    5'd15,
    5'd22,
    5'd14,
    5'd21,
    5'd13,
    5'd20,
    5'd12,
    5'd19,
    5'd11,
    5'd18,
    5'd10,
    5'd17,
    5'd9,
    5'd16,
    5'd8,
    5'd7,
    5'd6,
    5'd5,
    5'd3,
    5'd4,
    5'd2,
    5'd1,
    5'd0
  };

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [LOG2N_W-1:0] log2n;

  // Placed block in, interleaved codeword out
  input wire u_valid;
  input wire [N-1:0] u_bits;
  output wire y_valid;
  output wire [N-1:0] y_bits;

  integer         stage;
  integer         position;

  // ===========================================================================
  // Butterflies
  // ===========================================================================
  // x = u G_N for N = 1024. With u zero at and above N, the first N bits of
  // x are the transform of a shorter code, so one network serves every N.
  reg     [N-1:0] low_stages;
  reg     [N-1:0] high_stages;
  reg     [N-1:0] middle_reg;
  reg     [N-1:0] y_reg;
  reg             middle_valid_reg;
  reg             y_valid_reg;

  always @(*) begin
    low_stages = u_bits;
    for (stage = 0; stage < HALF_STAGES; stage = stage + 1) begin
      for (position = 0; position < N; position = position + 1) begin
        if (((position >> stage) & 1) == 0) begin
          low_stages[position] = low_stages[position] ^ low_stages[position+(1<<stage)];
        end
      end
    end
    high_stages = middle_reg;
    for (stage = HALF_STAGES; stage < STAGES; stage = stage + 1) begin
      for (position = 0; position < N; position = position + 1) begin
        if (((position >> stage) & 1) == 0) begin
          high_stages[position] = high_stages[position] ^ high_stages[position+(1<<stage)];
        end
      end
    end
  end

  // ===========================================================================
  // Sub-block interleaver
  // ===========================================================================
  // y_q = d_J(q) with J(q) = P(q / B) B + q mod B and B = N/32, wired for
  // each N and selected by LOG2N.
  wire [SIZES*N-1:0] permuted;
  reg  [      N-1:0] interleaved;

  genvar size;
  genvar bit_index;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin : g_bit
        if (bit_index < (BLOCKS << size)) begin : g_used
          assign permuted[size*N+bit_index] = high_stages[
              PATTERN[(bit_index>>size)*5+:5]*(1<<size)+(bit_index%(1<<size))];
        end else begin : g_unused
          assign permuted[size*N+bit_index] = 1'b0;
        end
      end
    end
  endgenerate

  always @(*) begin
    case (log2n)
      4'd5: interleaved = permuted[0*N+:N];
      4'd6: interleaved = permuted[1*N+:N];
      4'd7: interleaved = permuted[2*N+:N];
      4'd8: interleaved = permuted[3*N+:N];
      4'd9: interleaved = permuted[4*N+:N];
      default: interleaved = permuted[5*N+:N];
    endcase
  end

  // ===========================================================================
  // Pipeline
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      middle_valid_reg <= 1'b0;
      y_valid_reg      <= 1'b0;
    end else begin
      middle_valid_reg <= u_valid;
      y_valid_reg      <= middle_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (u_valid) begin
      middle_reg <= low_stages;
    end
    if (middle_valid_reg) begin
      y_reg <= interleaved;
    end
  end

  assign y_valid = y_valid_reg;
  assign y_bits  = y_reg;

endmodule

`default_nettype wire
