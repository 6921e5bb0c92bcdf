// ---------------------------------------------------------------------------
// tmg_ratercv_acc.v : 16-bank saturating LLR accumulator
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ratercv_acc (
    clk,
    rst_n,
    clear,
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
  localparam integer SUM_W = CH_LLR_W + 1;
  localparam signed [SUM_W-1:0] SUM_MAX = 7'sd31;
  localparam signed [SUM_W-1:0] SUM_MIN = -7'sd31;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [BANKS*ACC_ROW_W-1:0] row;
  input wire [BANKS-1:0] add_en;
  input wire [BANKS*CH_LLR_W-1:0] add_llr;
  output wire [BANKS*CH_LLR_W-1:0] rd_llr;
  output wire [BANKS-1:0] rd_written;

  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg         [ CH_LLR_W-1:0] llr_mem      [0:ACC_ROWS-1];
      reg         [ ACC_ROWS-1:0] written_reg;
      reg         [ ACC_ROWS-1:0] written_next;
      reg         [ CH_LLR_W-1:0] sum_llr;
      wire        [ACC_ROW_W-1:0] bank_row;
      wire        [ CH_LLR_W-1:0] stored;
      wire                        written;
      wire        [ CH_LLR_W-1:0] old_llr;
      wire signed [    SUM_W-1:0] sum;

      assign bank_row = row[ACC_ROW_W*bank+:ACC_ROW_W];
      assign stored = llr_mem[bank_row];
      assign written = written_reg[bank_row];

      // Read port
      assign rd_llr[CH_LLR_W*bank+:CH_LLR_W] = stored;
      assign rd_written[bank] = written;

      // Saturating add, an unwritten position counts as 0
      assign old_llr = written ? stored : {CH_LLR_W{1'b0}};
      assign sum = $signed(
          {old_llr[CH_LLR_W-1], old_llr}
      ) + $signed(
          {add_llr[CH_LLR_W*bank+CH_LLR_W-1], add_llr[CH_LLR_W*bank+:CH_LLR_W]}
      );

      always @* begin
        if (sum > SUM_MAX) begin
          sum_llr = SUM_MAX[CH_LLR_W-1:0];
        end else if (sum < SUM_MIN) begin
          sum_llr = SUM_MIN[CH_LLR_W-1:0];
        end else begin
          sum_llr = sum[CH_LLR_W-1:0];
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
