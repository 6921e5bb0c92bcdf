// ---------------------------------------------------------------------------
// tmg_secded_tb.v : SECDED encoder and decoder side by side
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_secded_tb #(
    parameter integer DATA_W  = 96,
    parameter integer CHECK_W = 8,
    parameter integer LATENCY = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [ DATA_W-1:0] enc_data,
    output wire [CHECK_W-1:0] enc_check,
    input  wire               in_valid,
    input  wire [ DATA_W-1:0] in_data,
    input  wire [CHECK_W-1:0] in_check,
    output wire               out_valid,
    output wire [ DATA_W-1:0] out_data,
    output wire               out_corrected,
    output wire               out_uncorrectable,
    output wire [CHECK_W-1:0] out_syndrome
);

  tmg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  tmg_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W),
      .LATENCY(LATENCY)
  ) u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .in_check         (in_check),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_corrected    (out_corrected),
      .out_uncorrectable(out_uncorrectable),
      .out_syndrome     (out_syndrome)
  );

endmodule

`default_nettype wire
