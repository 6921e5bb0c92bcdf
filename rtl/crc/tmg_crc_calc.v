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

  assign poly = in_start ? in_poly : poly_reg;

  // The update is linear, so the held remainder and the beat are advanced
  // apart and added. The beat's count bits enter as zeros ahead of its data
  // (the data right-aligned in a full-width shift from a zero state), which
  // leaves the data path free of the count. The remainder is advanced by
  // every count at once and the count picks one, and a message start only
  // picks between constants, late.
  generate
    for (poly_index = 0; poly_index < POLYS; poly_index = poly_index + 1) begin : g_poly
      localparam [23:0] TERMS = poly_terms(poly_index);
      localparam [23:0] KEEP = poly_keep(poly_index);
      localparam [23:0] ONES_STATE = crc_after_ones(TERMS);

      reg     [         23:0] held;
      reg     [2*DATA_W-1:0] wide;
      reg     [         23:0] data_part;
      reg     [         23:0] held_part;
      reg     [         23:0] ones_part;
      reg     [         23:0] chain;
      integer                 count;

      always @(*) begin
        // Beat data
        wide      = {in_data, {DATA_W{1'b0}}} >> in_count;
        data_part = crc_shift(24'd0, wide[DATA_W-1:0], DATA_W, TERMS);

        // Remainder and start state by count
        held      = crc_reg & KEEP;
        held_part = 24'd0;
        ones_part = 24'd0;
        for (count = 0; count <= DATA_W; count = count + 1) begin
          held_part = held_part |
              ({24{in_count == count}} & crc_shift(held, {DATA_W{1'b0}}, count, TERMS));
          ones_part = ones_part |
              ({24{in_count == count}} & crc_shift(ONES_STATE, {DATA_W{1'b0}}, count, TERMS));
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
