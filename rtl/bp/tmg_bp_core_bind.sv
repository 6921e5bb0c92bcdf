// ---------------------------------------------------------------------------
// tmg_bp_core_bind.sv : binds the BP core checker
// ---------------------------------------------------------------------------

bind tmg_bp_core tmg_bp_core_chk #(
    .NMAX     (NMAX_DEC),
    .LOG2N_W  (LOG2N_W),
    .SCALE_W  (BP_SCALE_W),
    .LOG2N_MIN(LOG2N_MIN),
    .LOG2N_MAX(LOG2N_MAX_DEC),
    .SCALE_MAX(1 << (BP_SCALE_W - 1)),
    .STAGES   (STAGES),
    .PASSES   (PASSES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_pulse(start_pulse),
    .stop_pulse (stop_pulse),
    .log2n      (log2n),
    .scale      (scale),
    .frozen     (frozen),
    .ch_wr_valid(ch_wr_valid),
    .iter_valid (iter_valid),
    .iter_u     (iter_u),
    .busy       (busy),
    .sel_left   (sel_left),
    .sel_channel(sel_channel),
    .sel_right  (sel_right),
    .sel_prior  (sel_prior),
    .we_left    (we_left),
    .we_right   (we_right),
    .we_u       (we_u),
    .we_x       (we_x)
);
