// ---------------------------------------------------------------------------
// tmg_bp_core_bank.v : one BP message bank in registers
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_core_bank #(
    parameter integer PAIR_STAGE = 1,
    parameter integer POSITIONS  = 512,
    parameter integer PES        = 128,
    parameter integer PASSES     = 2,
    parameter integer MSG_W      = 7
) (
    input  wire                       clk,
    input  wire [         PASSES-1:0] wr_en,
    input  wire [      PES*MSG_W-1:0] wr_first,
    input  wire [      PES*MSG_W-1:0] wr_second,
    output reg  [POSITIONS*MSG_W-1:0] bank_reg
);

  // Position i is written by the element of stage PAIR_STAGE that holds it,
  // so the write wiring is fixed and only the pass selects the element.
  localparam integer HALF = 1 << (PAIR_STAGE - 1);

  // Element pair of a position: its index with bit PAIR_STAGE - 1 taken out
  function integer pair_of;
    input integer position_index;
    begin
      pair_of = ((position_index >> PAIR_STAGE) << (PAIR_STAGE - 1)) |
          (position_index & (HALF - 1));
    end
  endfunction

  integer position;

  always @(posedge clk) begin
    for (position = 0; position < POSITIONS; position = position + 1) begin
      if (wr_en[pair_of(position)/PES]) begin
        if ((position & HALF) != 0) begin
          bank_reg[position*MSG_W+:MSG_W] <= wr_second[(pair_of(position)%PES)*MSG_W+:MSG_W];
        end else begin
          bank_reg[position*MSG_W+:MSG_W] <= wr_first[(pair_of(position)%PES)*MSG_W+:MSG_W];
        end
      end
    end
  end

endmodule

`default_nettype wire
