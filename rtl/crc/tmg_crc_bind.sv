// ---------------------------------------------------------------------------
// tmg_crc_bind.sv : binds the checkers of the CRC unit
// ---------------------------------------------------------------------------

bind tmg_crc_calc tmg_crc_calc_chk #(
    .DATA_W (DATA_W),
    .COUNT_W(COUNT_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_start (in_start),
    .in_poly  (in_poly),
    .in_count (in_count),
    .in_last  (in_last),
    .poly_reg (poly_reg),
    .out_valid(out_valid),
    .out_crc  (out_crc)
);

bind tmg_crc_check tmg_crc_check_chk #(
    .PAYLOAD_W(PAYLOAD_W),
    .LENGTH_W (LENGTH_W),
    .LATENCY  (LATENCY)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_payload    (in_payload),
    .in_length     (in_length),
    .in_parity     (in_parity),
    .in_rnti       (in_rnti),
    .in_ones       (in_ones),
    .in_scramble   (in_scramble),
    .out_valid     (out_valid),
    .out_pass      (out_pass),
    .busy_reg      (busy_reg),
    .remaining_reg (remaining_reg),
    .beat_last_reg (beat_last_reg),
    .beat_count_reg(beat_count_reg)
);
