// ---------------------------------------------------------------------------
// tmg_ratercv_acc.v : 16-bank saturating LLR accumulator
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ratercv_acc (
    clk,
    rst_n,
    clear,
    wide,
    row,
    add_en,
    add_llr,
    rd_llr,
    rd_written
);

  `include "tmg_defs.vh"

  localparam integer BANKS = ROW_LLRS;
  localparam integer ACC_ROWS = NMAX_DEC / ROW_LLRS;
  localparam integer ACC_ROW_W = 5;
  localparam integer SUM_W = ACC_W + 1;
  localparam signed [SUM_W-1:0] SUM_MAX = ACC_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] SUM_MIN = -SUM_MAX;
  localparam signed [SUM_W-1:0] NARROW_MAX = 11'sd31;
  localparam signed [SUM_W-1:0] NARROW_MIN = -11'sd31;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire wide;
  input wire [BANKS*ACC_ROW_W-1:0] row;
  input wire [BANKS-1:0] add_en;
  input wire [BANKS*IN_LLR_W-1:0] add_llr;
  output wire [BANKS*ACC_W-1:0] rd_llr;
  output wire [BANKS-1:0] rd_written;

  // Saturation bounds of the job, -511..511 in the adaptive mode
  wire signed [SUM_W-1:0] upper;
  wire signed [SUM_W-1:0] lower;

  assign upper = wide ? SUM_MAX : NARROW_MAX;
  assign lower = wide ? SUM_MIN : NARROW_MIN;

  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg         [    ACC_W-1:0] llr_mem      [0:ACC_ROWS-1];
      reg         [ ACC_ROWS-1:0] written_reg;
      reg         [ ACC_ROWS-1:0] written_next;
      reg         [    ACC_W-1:0] sum_llr;
      wire        [ACC_ROW_W-1:0] bank_row;
      wire        [    ACC_W-1:0] stored;
      wire                        written;
      wire        [    ACC_W-1:0] old_llr;
      wire        [ IN_LLR_W-1:0] new_llr;
      wire signed [    SUM_W-1:0] sum;

      assign bank_row = row[ACC_ROW_W*bank+:ACC_ROW_W];
      assign stored = llr_mem[bank_row];
      assign written = written_reg[bank_row];

      // Read port
      assign rd_llr[ACC_W*bank+:ACC_W] = stored;
      assign rd_written[bank] = written;

      // Saturating add, an unwritten position counts as 0
      assign old_llr = written ? stored : {ACC_W{1'b0}};
      assign new_llr = add_llr[IN_LLR_W*bank+:IN_LLR_W];
      assign sum = $signed(
          {old_llr[ACC_W-1], old_llr}
      ) + $signed(
          {{(SUM_W - IN_LLR_W) {new_llr[IN_LLR_W-1]}}, new_llr}
      );

      always @* begin
        if (sum > upper) begin
          sum_llr = upper[ACC_W-1:0];
        end else if (sum < lower) begin
          sum_llr = lower[ACC_W-1:0];
        end else begin
          sum_llr = sum[ACC_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (add_en[bank]) begin
          llr_mem[bank_row] <= sum_llr;
        end
      end

      // Written flags
      always @* begin
        written_next = written_reg;
        if (clear) begin
          written_next = {ACC_ROWS{1'b0}};
        end else if (add_en[bank]) begin
          written_next[bank_row] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg <= {ACC_ROWS{1'b0}};
        end else begin
          written_reg <= written_next;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
