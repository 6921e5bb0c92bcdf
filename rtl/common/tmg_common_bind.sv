// ---------------------------------------------------------------------------
// tmg_common_bind.sv : binds the checkers of the common modules
// ---------------------------------------------------------------------------

bind tmg_ram_sp tmg_ram_sp_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .rdata(rdata)
);

bind tmg_ram_1r1w tmg_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata),
    .we   (we),
    .waddr(waddr)
);

bind tmg_fifo tmg_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .full   (full),
    .empty  (empty),
    .level  (level)
);

bind tmg_secded_enc tmg_secded_enc_chk #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_chk (
    .data (data),
    .check(check)
);

bind tmg_secded_dec tmg_secded_dec_chk #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W),
    .LATENCY(LATENCY)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_data          (in_data),
    .out_valid        (out_valid),
    .out_data         (out_data),
    .out_corrected    (out_corrected),
    .out_uncorrectable(out_uncorrectable),
    .out_syndrome     (out_syndrome)
);

bind tmg_stream_arb tmg_stream_arb_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
