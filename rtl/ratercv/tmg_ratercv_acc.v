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

  // ===========================================================================
  // Write stage of every bank
  // ===========================================================================
  // An add reads its row in the cycle it arrives and writes the sum in the
  // next one. The sum written in that cycle is forwarded to an add of the
  // same row that follows directly, because the read of that add could not
  // see it yet.
  reg                           write_wide_reg;
  reg     [          BANKS-1:0] write_en_reg;
  reg     [BANKS*ACC_ROW_W-1:0] write_row_reg;
  reg     [ BANKS*IN_LLR_W-1:0] write_llr_reg;
  reg     [    BANKS*ACC_W-1:0] forward_llr_reg;
  wire    [    BANKS*ACC_W-1:0] write_sum;
  integer                       bank_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_en_reg <= {BANKS{1'b0}};
    end else begin
      write_en_reg <= add_en;
    end
  end

  always @(posedge clk) begin
    write_wide_reg <= wide;
    write_row_reg  <= row;
    write_llr_reg  <= add_llr;
  end

  always @(posedge clk) begin
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      if (write_en_reg[bank_index]) begin
        forward_llr_reg[ACC_W*bank_index+:ACC_W] <= write_sum[ACC_W*bank_index+:ACC_W];
      end
    end
  end

  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg         [    ACC_W-1:0] llr_mem            [0:ACC_ROWS-1];
      reg         [ ACC_ROWS-1:0] written_reg;
      reg         [ ACC_ROWS-1:0] written_next;
      reg         [ ACC_ROWS-1:0] select_reg;
      reg         [    ACC_W-1:0] stored_reg;
      reg                         stored_written_reg;
      reg                         forward_reg;
      reg         [    ACC_W-1:0] sum_llr;
      wire        [ACC_ROW_W-1:0] bank_row;
      wire        [ACC_ROW_W-1:0] write_row;
      wire        [    ACC_W-1:0] stored;
      wire                        written;
      wire        [    ACC_W-1:0] old_llr;
      wire        [ IN_LLR_W-1:0] new_llr;
      wire signed [    SUM_W-1:0] sum;
      wire                        above;
      wire                        below;
      integer                     index;

      assign bank_row  = row[ACC_ROW_W*bank+:ACC_ROW_W];
      assign write_row = write_row_reg[ACC_ROW_W*bank+:ACC_ROW_W];
      assign stored    = llr_mem[bank_row];
      assign written   = written_reg[bank_row];

      // Read port
      assign rd_llr[ACC_W*bank+:ACC_W] = stored;
      assign rd_written[bank] = written;

      // Read stage
      always @(posedge clk) begin
        stored_reg         <= stored;
        stored_written_reg <= written;
        forward_reg        <= write_en_reg[bank] && (write_row == bank_row);
        for (index = 0; index < ACC_ROWS; index = index + 1) begin
          select_reg[index] <= (bank_row == index[ACC_ROW_W-1:0]);
        end
      end

      // Saturating add, an unwritten position counts as 0
      assign old_llr = forward_reg ? forward_llr_reg[ACC_W*bank+:ACC_W] :
          stored_written_reg ? stored_reg : {ACC_W{1'b0}};
      assign new_llr = write_llr_reg[IN_LLR_W*bank+:IN_LLR_W];
      assign sum = $signed(
          {old_llr[ACC_W-1], old_llr}
      ) + $signed(
          {{(SUM_W - IN_LLR_W) {new_llr[IN_LLR_W-1]}}, new_llr}
      );

      assign above = write_wide_reg ? (sum > SUM_MAX) : (sum > NARROW_MAX);
      assign below = write_wide_reg ? (sum < SUM_MIN) : (sum < NARROW_MIN);

      always @* begin
        if (above) begin
          sum_llr = write_wide_reg ? SUM_MAX[ACC_W-1:0] : NARROW_MAX[ACC_W-1:0];
        end else if (below) begin
          sum_llr = write_wide_reg ? SUM_MIN[ACC_W-1:0] : NARROW_MIN[ACC_W-1:0];
        end else begin
          sum_llr = sum[ACC_W-1:0];
        end
      end

      assign write_sum[ACC_W*bank+:ACC_W] = sum_llr;

      always @(posedge clk) begin
        for (index = 0; index < ACC_ROWS; index = index + 1) begin
          if (write_en_reg[bank] && select_reg[index]) begin
            llr_mem[index] <= sum_llr;
          end
        end
      end

      // Written flags
      always @* begin
        written_next = written_reg;
        if (clear) begin
          written_next = {ACC_ROWS{1'b0}};
        end else if (write_en_reg[bank]) begin
          written_next = written_reg | select_reg;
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
