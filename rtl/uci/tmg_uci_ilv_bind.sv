// ---------------------------------------------------------------------------
// tmg_uci_ilv_bind.sv : binds the interleaver checker
// ---------------------------------------------------------------------------
bind tmg_uci_ilv tmg_uci_ilv_chk u_uci_ilv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .start     (start),
    .block_busy(block_busy),
    .out_beats (out_beats),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat_data (beat_data),
    .beat_strb (beat_strb),
    .beat_last (beat_last),
    .done      (done),
    .fill_reg  (fill_reg),
    .beats_reg (beats_reg)
);
