// ---------------------------------------------------------------------------
// tmg_crc_calc.v : CRC24C, CRC11 and CRC6 over message beats
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_crc_calc #(
    parameter integer DATA_W  = 16,
    parameter integer COUNT_W = $clog2(DATA_W + 1),
    parameter integer LATENCY = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire               in_start,
    input  wire               in_ones,
    input  wire [        1:0] in_poly,
    input  wire [ DATA_W-1:0] in_data,
    input  wire [COUNT_W-1:0] in_count,
    input  wire               in_last,
    output wire               out_valid,
    output wire [       23:0] out_crc
);

  // Polynomial select codes, 0 for CRC24C and 3 reserved
  localparam [1:0] POLY_CRC11 = 2'd1;
  localparam [1:0] POLY_CRC6 = 2'd2;

  // Generator terms below the leading power, left-aligned in the 24-bit
  // remainder register so that one shift direction serves every length
  localparam [23:0] TERMS_CRC24C = 24'hB2B117;
  localparam [23:0] TERMS_CRC11 = 24'hC42000;
  localparam [23:0] TERMS_CRC6 = 24'h840000;
  localparam [23:0] KEEP_CRC24C = 24'hFFFFFF;
  localparam [23:0] KEEP_CRC11 = 24'hFFE000;
  localparam [23:0] KEEP_CRC6 = 24'hFC0000;
  localparam integer LEADING_ONES = 24;
  localparam integer POLYS = 3;

  generate
    if (LATENCY != 1) begin : g_unsupported_latency
      // The instantiating unit states the latency that it was built for.
      tmg_crc_calc_latency_is_one u_unsupported ();
    end
  endgenerate

  // ===========================================================================
  // Shift functions
  // ===========================================================================
  // Feeds data[0] first, then data[1] and so on, for the given number of bits
  function automatic [23:0] crc_shift;
    input [23:0] state;
    input [DATA_W-1:0] data;
    input integer bits;
    input [23:0] terms;
    integer position;
    reg     feedback;
    begin
      crc_shift = state;
      for (position = 0; position < DATA_W; position = position + 1) begin
        if (position < bits) begin
          feedback  = crc_shift[23] ^ data[position];
          crc_shift = {crc_shift[22:0], 1'b0} ^ (feedback ? terms : 24'd0);
        end
      end
    end
  endfunction

  // The functions below run at elaboration only, so they carry no coverage
  /* verilator coverage_off */
  function [23:0] crc_after_ones;
    input [23:0] terms;
    integer position;
    begin
      crc_after_ones = 24'd0;
      for (position = 0; position < LEADING_ONES; position = position + 1) begin
        crc_after_ones = {crc_after_ones[22:0], 1'b0} ^ (crc_after_ones[23] ? 24'd0 : terms);
      end
    end
  endfunction

  function [23:0] poly_terms;
    input integer select;
    begin
      case (select)
        1:       poly_terms = TERMS_CRC11;
        2:       poly_terms = TERMS_CRC6;
        default: poly_terms = TERMS_CRC24C;
      endcase
    end
  endfunction

  function [23:0] poly_keep;
    input integer select;
    begin
      case (select)
        1:       poly_keep = KEEP_CRC11;
        2:       poly_keep = KEEP_CRC6;
        default: poly_keep = KEEP_CRC24C;
      endcase
    end
  endfunction
  // Remainder bit out_bit after count shifts of a remainder with only
  // bit in_bit set, or of a zero remainder fed with only data bit in_bit
  function [23:0] held_mask;
    input [4:0] out_bit;
    input integer count;
    input [23:0] terms;
    integer in_bit;
    reg [23:0] state;
    begin
      held_mask = 24'd0;
      for (in_bit = 0; in_bit < 24; in_bit = in_bit + 1) begin
        state = crc_shift(24'd1 << in_bit, {DATA_W{1'b0}}, count, terms);
        held_mask[in_bit] = state[out_bit];
      end
    end
  endfunction

  function [DATA_W-1:0] data_mask;
    input [4:0] out_bit;
    input integer count;
    input [23:0] terms;
    integer in_bit;
    reg [23:0] state;
    reg [DATA_W-1:0] data;
    begin
      data_mask = {DATA_W{1'b0}};
      for (in_bit = 0; in_bit < DATA_W; in_bit = in_bit + 1) begin
        data = {DATA_W{1'b0}};
        data[in_bit] = 1'b1;
        state = crc_shift(24'd0, data, count, terms);
        data_mask[in_bit] = state[out_bit];
      end
    end
  endfunction

  function ones_bit;
    input [4:0] out_bit;
    input integer count;
    input [23:0] ones_state;
    input [23:0] terms;
    reg [23:0] state;
    begin
      state = crc_shift(ones_state, {DATA_W{1'b0}}, count, terms);
      ones_bit = state[out_bit];
    end
  endfunction
  /* verilator coverage_on */

  // ===========================================================================
  // Beat update
  // ===========================================================================
  reg  [        23:0] crc_reg;
  reg  [         1:0] poly_reg;
  wire [         1:0] poly;
  wire [POLYS*24-1:0] advanced;
  reg  [        23:0] crc_next;
  genvar poly_index;
  genvar shift_count;
  genvar bit_index;

  assign poly = in_start ? in_poly : poly_reg;

  // The update is linear, so every remainder bit is an XOR of held
  // remainder bits and beat bits, chosen by the count alone. The count picks
  // constant masks, and each bit is one flat XOR of the masked inputs, so no
  // input passes through a chain of shift steps. A message start only picks
  // a constant per count, late.
  generate
    for (poly_index = 0; poly_index < POLYS; poly_index = poly_index + 1) begin : g_poly
      localparam [23:0] TERMS = poly_terms(poly_index);
      localparam [23:0] KEEP = poly_keep(poly_index);
      localparam [23:0] ONES_STATE = crc_after_ones(TERMS);

      wire [23:0] held;
      wire [23:0] held_pick [0:DATA_W];
      wire [23:0] ones_pick [0:DATA_W];
      wire [DATA_W-1:0] data_pick [0:DATA_W][0:23];
      reg  [23:0] chain;

      assign held = crc_reg & KEEP;

      // Masks of each count
      for (shift_count = 0; shift_count <= DATA_W; shift_count = shift_count + 1) begin : g_count
        wire hit;
        assign hit = (in_count == shift_count);
        for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin : g_bit
          localparam [23:0] HELD_MASK = held_mask(bit_index, shift_count, TERMS);
          localparam [DATA_W-1:0] DATA_MASK = data_mask(bit_index, shift_count, TERMS);
          localparam ONES_BIT = ones_bit(bit_index, shift_count, ONES_STATE, TERMS);
          assign held_pick[shift_count][bit_index] = hit & (^(held & HELD_MASK));
          assign data_pick[shift_count][bit_index] = {DATA_W{hit}} & DATA_MASK;
          assign ones_pick[shift_count][bit_index] = hit & ONES_BIT;
        end
      end

      integer pick;
      integer out_bit;
      reg [23:0] held_part;
      reg [23:0] ones_part;
      reg [DATA_W-1:0] data_select;
      reg [23:0] data_part;

      always @(*) begin
        held_part = 24'd0;
        ones_part = 24'd0;
        for (pick = 0; pick <= DATA_W; pick = pick + 1) begin
          held_part = held_part | held_pick[pick];
          ones_part = ones_part | ones_pick[pick];
        end
        for (out_bit = 0; out_bit < 24; out_bit = out_bit + 1) begin
          data_select = {DATA_W{1'b0}};
          for (pick = 0; pick <= DATA_W; pick = pick + 1) begin
            data_select = data_select | data_pick[pick][out_bit];
          end
          data_part[out_bit] = ^(in_data & data_select);
        end
        chain = data_part ^ (in_start ? (in_ones ? ones_part : 24'd0) : held_part);
      end

      assign advanced[poly_index*24+:24] = chain;
    end
  endgenerate

  always @(*) begin
    case (poly)
      POLY_CRC11: crc_next = advanced[1*24+:24];
      POLY_CRC6:  crc_next = advanced[2*24+:24];
      default:    crc_next = advanced[0*24+:24];
    endcase
  end

  always @(posedge clk) begin
    if (in_valid) begin
      crc_reg <= crc_next;
    end
    if (in_valid && in_start) begin
      poly_reg <= in_poly;
    end
  end

  // ===========================================================================
  // Remainder
  // ===========================================================================
  reg out_valid_reg;
  genvar parity;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= in_valid && in_last;
    end
  end

  // Bit k of out_crc is parity bit p_k, the coefficient of the highest power
  // first. Unused high bits are zero because the register is left-aligned.
  generate
    for (parity = 0; parity < 24; parity = parity + 1) begin : g_parity
      assign out_crc[parity] = crc_reg[23-parity];
    end
  endgenerate

  assign out_valid = out_valid_reg;

endmodule

`default_nettype wire
