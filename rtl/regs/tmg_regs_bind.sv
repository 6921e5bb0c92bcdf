// ---------------------------------------------------------------------------
// tmg_regs_bind.sv : checker binding of the register file
// ---------------------------------------------------------------------------
bind tmg_regs tmg_regs_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (s_apb_psel),
    .penable       (s_apb_penable),
    .pwrite        (s_apb_pwrite),
    .paddr         (s_apb_paddr),
    .pwdata        (s_apb_pwdata),
    .pstrb         (s_apb_pstrb),
    .pready        (s_apb_pready),
    .pslverr       (s_apb_pslverr),
    .irq           (irq),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .event_pulse   (event_pulse),
    .hp_enable     (hp_enable),
    .np_enable     (np_enable),
    .hp_abort_pulse(hp_abort_pulse),
    .np_abort_pulse(np_abort_pulse),
    .hp_setup_pulse(hp_setup_pulse),
    .np_setup_pulse(np_setup_pulse),
    .cq_setup_pulse(cq_setup_pulse),
    .hp_aborting   (hp_aborting),
    .np_aborting   (np_aborting),
    .hp_busy       (hp_busy),
    .np_busy       (np_busy)
);
