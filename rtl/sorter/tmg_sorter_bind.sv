// ---------------------------------------------------------------------------
// tmg_sorter_bind.sv : binds the sorter checker
// ---------------------------------------------------------------------------

bind tmg_sorter tmg_sorter_chk #(
    .LANES   (LANES),
    .OUTPUTS (OUTPUTS),
    .METRIC_W(METRIC_W),
    .INDEX_W (INDEX_W),
    .LIST_W  (LIST_W),
    .LATENCY (LATENCY)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_metric   (in_metric),
    .in_mask     (in_mask),
    .in_list_log2(in_list_log2),
    .out_valid   (out_valid),
    .out_index   (out_index),
    .out_metric  (out_metric),
    .out_mask    (out_mask)
);
