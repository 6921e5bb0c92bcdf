// ---------------------------------------------------------------------------
// tmg_secded_code.vh : Hsiao (104,96) parity-check columns
// ---------------------------------------------------------------------------
// Included inside the bodies of the SECDED encoder and decoder.

// Orbit bases, data bits 8k to 8k + 7 rotate base k left by 0 to 7
localparam [95:0] SECDED_BASES = {
  8'h3D, 8'h3B, 8'h37, 8'h2F, 8'h1F, 8'h25, 8'h19, 8'h15, 8'h13, 8'h0D, 8'h0B, 8'h07
};

// The functions run at elaboration in the coder, so they carry no coverage
/* verilator coverage_off */

// Column of codeword bit (data bits 0 to 95, then check bits 0 to 7)
function [7:0] secded_column;
  input integer bit_index;
  reg [7:0] base;
  reg [2:0] rotation;
  begin
    if (bit_index >= 96) begin
      secded_column = 8'd1 << (bit_index - 96);
    end else begin
      base          = SECDED_BASES[(bit_index>>3)*8+:8];
      rotation      = bit_index[2:0];
      secded_column = (base << rotation) | (base >> (4'd8 - rotation));
    end
  end
endfunction

// Data bits that feed check bit (row) of the parity-check matrix
function [95:0] secded_row;
  input [2:0] check_index;
  integer bit_index;
  reg [7:0] column;
  reg [95:0] mask;
  begin
    mask = 96'd0;
    for (bit_index = 0; bit_index < 96; bit_index = bit_index + 1) begin
      column          = secded_column(bit_index);
      mask[bit_index] = column[check_index];
    end
    secded_row = mask;
  end
endfunction
/* verilator coverage_on */
