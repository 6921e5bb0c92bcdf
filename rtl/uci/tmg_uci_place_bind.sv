// ---------------------------------------------------------------------------
// tmg_uci_place_bind.sv : binds the placement checker
// ---------------------------------------------------------------------------
bind tmg_uci_place tmg_uci_place_chk u_uci_place_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .start         (start),
    .busy          (busy),
    .u_valid       (u_valid),
    .u_take        (u_take),
    .u_bits        (u_bits),
    .mask_valid_reg(mask_valid_reg),
    .fill_reg      (fill_reg),
    .mask_count_reg(mask_count_reg)
);
