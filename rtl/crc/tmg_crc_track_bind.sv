// ---------------------------------------------------------------------------
// tmg_crc_track_bind.sv : binds the checker of the CRC tracker
// ---------------------------------------------------------------------------

bind tmg_crc_track tmg_crc_track_chk #(
    .PATHS(PATHS),
    .FAST (FAST),
    .RNTIS(RNTIS)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .start_constant  (start_constant),
    .start_scrambled (start_scrambled),
    .start_rnti_count(start_rnti_count),
    .fin_valid       (fin_valid),
    .fin_count       (fin_count),
    .kill_valid      (kill_valid),
    .alive           (alive),
    .accumulator     (accumulator_reg)
);
