// ---------------------------------------------------------------------------
// tmg_crc_tb.v : CRC calculator and final check side by side
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_crc_tb #(
    parameter integer DATA_W    = 16,
    parameter integer COUNT_W   = 5,
    parameter integer PAYLOAD_W = 140,
    parameter integer LENGTH_W  = 8,
    parameter integer LATENCY   = 11
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 calc_valid,
    input  wire                 calc_start,
    input  wire                 calc_ones,
    input  wire [          1:0] calc_poly,
    input  wire [   DATA_W-1:0] calc_data,
    input  wire [  COUNT_W-1:0] calc_count,
    input  wire                 calc_last,
    output wire                 calc_out_valid,
    output wire [         23:0] calc_out_crc,
    input  wire                 check_valid,
    output wire                 check_ready,
    input  wire [PAYLOAD_W-1:0] check_payload,
    input  wire [ LENGTH_W-1:0] check_length,
    input  wire [         23:0] check_parity,
    input  wire [         15:0] check_rnti,
    input  wire                 check_ones,
    input  wire                 check_scramble,
    output wire                 check_out_valid,
    output wire                 check_out_pass
);

  tmg_crc_calc #(
      .DATA_W (DATA_W),
      .COUNT_W(COUNT_W),
      .LATENCY(1)
  ) u_calc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (calc_valid),
      .in_start (calc_start),
      .in_ones  (calc_ones),
      .in_poly  (calc_poly),
      .in_data  (calc_data),
      .in_count (calc_count),
      .in_last  (calc_last),
      .out_valid(calc_out_valid),
      .out_crc  (calc_out_crc)
  );

  tmg_crc_check #(
      .PAYLOAD_W(PAYLOAD_W),
      .LENGTH_W (LENGTH_W),
      .LATENCY  (LATENCY)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (check_valid),
      .in_ready   (check_ready),
      .in_payload (check_payload),
      .in_length  (check_length),
      .in_parity  (check_parity),
      .in_rnti    (check_rnti),
      .in_ones    (check_ones),
      .in_scramble(check_scramble),
      .out_valid  (check_out_valid),
      .out_pass   (check_out_pass)
  );

endmodule

`default_nettype wire
