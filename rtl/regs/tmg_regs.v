// ---------------------------------------------------------------------------
// tmg_regs.v : APB4 register file and interrupt
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_regs (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    hp_base,
    np_base,
    cq_base,
    hp_size,
    np_size,
    cq_size,
    hp_pi,
    np_pi,
    cq_ci,
    hp_enable,
    np_enable,
    hp_run,
    np_run,
    hp_setup_ahead,
    hp_abort_pulse,
    np_abort_pulse,
    hp_setup_pulse,
    np_setup_pulse,
    cq_setup_pulse,
    bp_shift,
    bp_stable,
    bp_osc,
    bp_noprog,
    bp_amp,
    bp_seed,
    bp_gate_flips,
    bp_gate_conv,
    bp_gate_osc,
    quant_m,
    wdog_bp,
    wdog_scl,
    wdog_uci,
    scl_enable,
    ecc_inject,
    clear_corr_pulse,
    clear_uncorr_pulse,
    clear_first_pulse,
    clear_internal_pulse,
    clear_wdog_pulse,
    irq,
    hp_ci,
    np_ci,
    cq_pi,
    hp_busy,
    np_busy,
    hp_drained,
    np_drained,
    hp_aborting,
    np_aborting,
    halted,
    fatal,
    cq_full,
    event_pulse,
    ecc_corr_count,
    ecc_uncorr_count,
    ecc_first,
    internal_err_count,
    wdog_count,
    inject_clear_pulse
);

  `include "tmg_defs.vh"

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // Ring set-up and control
  output wire [ADDR_W-1:0] hp_base;
  output wire [ADDR_W-1:0] np_base;
  output wire [ADDR_W-1:0] cq_base;
  output wire [RING_SIZE_W-1:0] hp_size;
  output wire [RING_SIZE_W-1:0] np_size;
  output wire [RING_SIZE_W-1:0] cq_size;
  output wire [RING_IDX_W-1:0] hp_pi;
  output wire [RING_IDX_W-1:0] np_pi;
  output wire [RING_IDX_W-1:0] cq_ci;
  output wire hp_enable;
  output wire np_enable;
  output wire hp_run;
  output wire np_run;
  output wire hp_setup_ahead;
  output wire hp_abort_pulse;
  output wire np_abort_pulse;
  output wire hp_setup_pulse;
  output wire np_setup_pulse;
  output wire cq_setup_pulse;

  // Engine, watchdog and error-unit settings
  output wire [1:0] bp_shift;
  output wire [5:0] bp_stable;
  output wire [5:0] bp_osc;
  output wire [5:0] bp_noprog;
  output wire [BP_AMP_W-1:0] bp_amp;
  output wire [BP_SEED_W-1:0] bp_seed;
  output wire [BP_FLIPS_W-1:0] bp_gate_flips;
  output wire bp_gate_conv;
  output wire bp_gate_osc;
  output wire [QUANT_M_W-1:0] quant_m;
  output wire [19:0] wdog_bp;
  output wire [19:0] wdog_scl;
  output wire [19:0] wdog_uci;
  output wire [SCL_EN_W-1:0] scl_enable;
  output wire [31:0] ecc_inject;
  output wire clear_corr_pulse;
  output wire clear_uncorr_pulse;
  output wire clear_first_pulse;
  output wire clear_internal_pulse;
  output wire clear_wdog_pulse;
  output wire irq;

  // Ring and block state
  input wire [RING_IDX_W-1:0] hp_ci;
  input wire [RING_IDX_W-1:0] np_ci;
  input wire [RING_IDX_W-1:0] cq_pi;
  input wire hp_busy;
  input wire np_busy;
  input wire hp_drained;
  input wire np_drained;
  input wire hp_aborting;
  input wire np_aborting;
  input wire halted;
  input wire fatal;
  input wire cq_full;
  input wire [IRQ_W-1:0] event_pulse;
  input wire [31:0] ecc_corr_count;
  input wire [31:0] ecc_uncorr_count;
  input wire [31:0] ecc_first;
  input wire [31:0] internal_err_count;
  input wire [31:0] wdog_count;
  input wire inject_clear_pulse;

  localparam integer HI_W = ADDR_W - 32;
  localparam [31:0] SIZE_MIN = RING_SIZE_MIN;
  localparam [31:0] SIZE_MAX = RING_SIZE_MAX;

  // Writable bits of ECC_INJECT
  localparam [31:0] INJECT_MASK = (32'd1 << EI_ARM_BIT) | (32'd1 << EI_DOUBLE_BIT) |
      (32'd1 << EI_PERSIST_BIT) | (32'd3 << EI_MEM_LSB) | (32'hFF << EI_BIT0_LSB) |
      (32'hFF << EI_BIT1_LSB);

  // Pulses to other units
  localparam integer PULSE_HP_ABORT = 0;
  localparam integer PULSE_NP_ABORT = 1;
  localparam integer PULSE_CLEAR_CORR = 2;
  localparam integer PULSE_CLEAR_UNCORR = 3;
  localparam integer PULSE_CLEAR_FIRST = 4;
  localparam integer PULSE_CLEAR_INTERNAL = 5;
  localparam integer PULSE_CLEAR_WDOG = 6;
  localparam integer PULSES = 7;

  // ===========================================================================
  // Access decode
  // ===========================================================================
  // The address, data and strobes are decoded in the setup phase, and the
  // read data and the error answer leave from registers in the access phase
  // that follows, with no wait state. PPROT is not checked.
  wire        access;
  wire        write_access;
  wire [31:0] byte_mask;
  wire        strobe_any;
  wire        aligned;
  wire        unused_pprot;

  assign access = s_apb_psel && s_apb_penable && rst_n;
  assign write_access = access && s_apb_pwrite;
  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign strobe_any = |s_apb_pstrb;
  assign aligned = (s_apb_paddr[1:0] == 2'b00);
  assign unused_pprot = ^s_apb_pprot;

  wire hit_id;
  wire hit_ctrl;
  wire hit_status;
  wire hit_irq_status;
  wire hit_irq_enable;
  wire hit_scl_en;
  wire hit_hp_base_lo;
  wire hit_hp_base_hi;
  wire hit_hp_size;
  wire hit_hp_pi;
  wire hit_hp_ci;
  wire hit_np_base_lo;
  wire hit_np_base_hi;
  wire hit_np_size;
  wire hit_np_pi;
  wire hit_np_ci;
  wire hit_cq_base_lo;
  wire hit_cq_base_hi;
  wire hit_cq_size;
  wire hit_cq_pi;
  wire hit_cq_ci;
  wire hit_bp_shift;
  wire hit_bp_stable;
  wire hit_bp_osc;
  wire hit_bp_noprog;
  wire hit_wdog_bp;
  wire hit_wdog_scl;
  wire hit_wdog_uci;
  wire hit_ecc_corr;
  wire hit_ecc_uncorr;
  wire hit_ecc_first;
  wire hit_ecc_inject;
  wire hit_internal_err;
  wire hit_wdog_exp;
  wire hit_bp_amp;
  wire hit_bp_seed;
  wire hit_bp_gate;
  wire hit_quant_m;
  wire mapped;

  assign hit_id = aligned && (s_apb_paddr == REG_ID);
  assign hit_ctrl = aligned && (s_apb_paddr == REG_CTRL);
  assign hit_status = aligned && (s_apb_paddr == REG_STATUS);
  assign hit_irq_status = aligned && (s_apb_paddr == REG_IRQ_STATUS);
  assign hit_irq_enable = aligned && (s_apb_paddr == REG_IRQ_ENABLE);
  assign hit_scl_en = aligned && (s_apb_paddr == REG_SCL_EN);
  assign hit_hp_base_lo = aligned && (s_apb_paddr == REG_HP_BASE_LO);
  assign hit_hp_base_hi = aligned && (s_apb_paddr == REG_HP_BASE_HI);
  assign hit_hp_size = aligned && (s_apb_paddr == REG_HP_SIZE);
  assign hit_hp_pi = aligned && (s_apb_paddr == REG_HP_PI);
  assign hit_hp_ci = aligned && (s_apb_paddr == REG_HP_CI);
  assign hit_np_base_lo = aligned && (s_apb_paddr == REG_NP_BASE_LO);
  assign hit_np_base_hi = aligned && (s_apb_paddr == REG_NP_BASE_HI);
  assign hit_np_size = aligned && (s_apb_paddr == REG_NP_SIZE);
  assign hit_np_pi = aligned && (s_apb_paddr == REG_NP_PI);
  assign hit_np_ci = aligned && (s_apb_paddr == REG_NP_CI);
  assign hit_cq_base_lo = aligned && (s_apb_paddr == REG_CQ_BASE_LO);
  assign hit_cq_base_hi = aligned && (s_apb_paddr == REG_CQ_BASE_HI);
  assign hit_cq_size = aligned && (s_apb_paddr == REG_CQ_SIZE);
  assign hit_cq_pi = aligned && (s_apb_paddr == REG_CQ_PI);
  assign hit_cq_ci = aligned && (s_apb_paddr == REG_CQ_CI);
  assign hit_bp_shift = aligned && (s_apb_paddr == REG_BP_SHIFT);
  assign hit_bp_stable = aligned && (s_apb_paddr == REG_BP_STABLE);
  assign hit_bp_osc = aligned && (s_apb_paddr == REG_BP_OSC);
  assign hit_bp_noprog = aligned && (s_apb_paddr == REG_BP_NOPROG);
  assign hit_wdog_bp = aligned && (s_apb_paddr == REG_WDOG_BP);
  assign hit_wdog_scl = aligned && (s_apb_paddr == REG_WDOG_SCL);
  assign hit_wdog_uci = aligned && (s_apb_paddr == REG_WDOG_UCI);
  assign hit_ecc_corr = aligned && (s_apb_paddr == REG_ECC_CORR);
  assign hit_ecc_uncorr = aligned && (s_apb_paddr == REG_ECC_UNCORR);
  assign hit_ecc_first = aligned && (s_apb_paddr == REG_ECC_FIRST);
  assign hit_ecc_inject = aligned && (s_apb_paddr == REG_ECC_INJECT);
  assign hit_internal_err = aligned && (s_apb_paddr == REG_INTERNAL_ERR);
  assign hit_wdog_exp = aligned && (s_apb_paddr == REG_WDOG_EXP);
  assign hit_bp_amp = aligned && (s_apb_paddr == REG_BP_AMP);
  assign hit_bp_seed = aligned && (s_apb_paddr == REG_BP_SEED);
  assign hit_bp_gate = aligned && (s_apb_paddr == REG_BP_GATE);
  assign hit_quant_m = aligned && (s_apb_paddr == REG_QUANT_M);

  assign mapped = hit_id || hit_ctrl || hit_status || hit_irq_status || hit_irq_enable ||
      hit_scl_en || hit_hp_base_lo || hit_hp_base_hi || hit_hp_size || hit_hp_pi || hit_hp_ci ||
      hit_np_base_lo || hit_np_base_hi || hit_np_size || hit_np_pi || hit_np_ci ||
      hit_cq_base_lo || hit_cq_base_hi || hit_cq_size || hit_cq_pi || hit_cq_ci ||
      hit_bp_shift || hit_bp_stable || hit_bp_osc || hit_bp_noprog || hit_wdog_bp ||
      hit_wdog_scl || hit_wdog_uci || hit_ecc_corr || hit_ecc_uncorr || hit_ecc_first ||
      hit_ecc_inject || hit_internal_err || hit_wdog_exp || hit_bp_amp || hit_bp_seed ||
      hit_bp_gate || hit_quant_m;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [            1:0] enable_reg;
  reg  [      IRQ_W-1:0] irq_status_reg;
  reg  [      IRQ_W-1:0] irq_enable_reg;
  reg                    irq_reg;
  reg  [           31:6] hp_base_lo_reg;
  reg  [           31:6] np_base_lo_reg;
  reg  [           31:5] cq_base_lo_reg;
  reg  [       HI_W-1:0] hp_base_hi_reg;
  reg  [       HI_W-1:0] np_base_hi_reg;
  reg  [       HI_W-1:0] cq_base_hi_reg;
  reg  [RING_SIZE_W-1:0] hp_size_reg;
  reg  [RING_SIZE_W-1:0] np_size_reg;
  reg  [RING_SIZE_W-1:0] cq_size_reg;
  reg  [ RING_IDX_W-1:0] hp_pi_reg;
  reg  [ RING_IDX_W-1:0] np_pi_reg;
  reg  [ RING_IDX_W-1:0] cq_ci_reg;
  reg  [            1:0] bp_shift_reg;
  reg  [            5:0] bp_stable_reg;
  reg  [            5:0] bp_osc_reg;
  reg  [            5:0] bp_noprog_reg;
  reg  [           19:0] wdog_bp_reg;
  reg  [           19:0] wdog_scl_reg;
  reg  [           19:0] wdog_uci_reg;
  reg  [           31:0] ecc_inject_reg;
  reg  [   BP_AMP_W-1:0] bp_amp_reg;
  reg  [  BP_SEED_W-1:0] bp_seed_reg;
  reg  [ BP_FLIPS_W-1:0] bp_gate_flips_reg;
  reg                    bp_gate_conv_reg;
  reg                    bp_gate_osc_reg;
  reg  [  QUANT_M_W-1:0] quant_m_reg;

  // ===========================================================================
  // Write values after the byte strobes
  // ===========================================================================
  wire [           31:0] write_data;
  wire [           31:0] hp_size_merged;
  wire [           31:0] np_size_merged;
  wire [           31:0] cq_size_merged;
  wire [           31:0] hp_pi_merged;
  wire [           31:0] np_pi_merged;
  wire [           31:0] cq_ci_merged;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  assign write_data     = s_apb_pwdata & byte_mask;
  assign hp_size_merged = merge({21'd0, hp_size_reg}, s_apb_pwdata, byte_mask);
  assign np_size_merged = merge({21'd0, np_size_reg}, s_apb_pwdata, byte_mask);
  assign cq_size_merged = merge({21'd0, cq_size_reg}, s_apb_pwdata, byte_mask);
  assign hp_pi_merged   = merge({22'd0, hp_pi_reg}, s_apb_pwdata, byte_mask);
  assign np_pi_merged   = merge({22'd0, np_pi_reg}, s_apb_pwdata, byte_mask);
  assign cq_ci_merged   = merge({22'd0, cq_ci_reg}, s_apb_pwdata, byte_mask);

  // ===========================================================================
  // Error answer
  // ===========================================================================
  // A ring counts as active while it is enabled or still aborting. The
  // completion ring is active while either descriptor ring is active or has
  // a job without a record.
  wire hp_active;
  wire np_active;
  wire cq_active;
  wire hp_setup_hit;
  wire np_setup_hit;
  wire cq_setup_hit;
  wire size_error;
  wire index_error;
  wire active_error;
  wire write_error;
  wire access_error;

  assign hp_active = enable_reg[0] || hp_aborting;
  assign np_active = enable_reg[1] || np_aborting;
  assign cq_active = hp_active || np_active || hp_busy || np_busy;

  assign hp_setup_hit = hit_hp_base_lo || hit_hp_base_hi || hit_hp_size;
  assign np_setup_hit = hit_np_base_lo || hit_np_base_hi || hit_np_size;
  assign cq_setup_hit = hit_cq_base_lo || hit_cq_base_hi || hit_cq_size;

  assign size_error = strobe_any && (
      (hit_hp_size && (hp_size_merged < SIZE_MIN || hp_size_merged > SIZE_MAX)) ||
      (hit_np_size && (np_size_merged < SIZE_MIN || np_size_merged > SIZE_MAX)) ||
      (hit_cq_size && (cq_size_merged < SIZE_MIN || cq_size_merged > SIZE_MAX)));

  assign index_error = strobe_any && (
      (hit_hp_pi && (hp_pi_merged >= {21'd0, hp_size_reg})) ||
      (hit_np_pi && (np_pi_merged >= {21'd0, np_size_reg})) ||
      (hit_cq_ci && (cq_ci_merged >= {21'd0, cq_size_reg})));

  assign active_error = (hp_setup_hit && hp_active) || (np_setup_hit && np_active) ||
      (cq_setup_hit && cq_active);

  assign write_error = size_error || index_error || active_error;
  assign access_error = !mapped || (s_apb_pwrite && write_error);

  // ===========================================================================
  // Write strobes
  // ===========================================================================
  reg  [31:0] prdata_reg;
  reg         error_reg;
  wire        write_ok;
  wire        write_change;

  assign write_ok     = write_access && !error_reg;
  assign write_change = write_ok && strobe_any;

  // Abort and clear pulses are decoded in the setup phase and leave from
  // flops in the access phase of their write, which keeps the APB address
  // decode off every path into another unit. CTRL and the counters have no
  // write error, so these skip the error decode.
  wire [PULSES-1:0] pulse_decode;
  reg  [PULSES-1:0] pulse_reg;

  assign pulse_decode[PULSE_HP_ABORT] = hit_ctrl && write_data[CTRL_HP_ABORT_BIT];
  assign pulse_decode[PULSE_NP_ABORT] = hit_ctrl && write_data[CTRL_NP_ABORT_BIT];
  assign pulse_decode[PULSE_CLEAR_CORR] = hit_ecc_corr && strobe_any;
  assign pulse_decode[PULSE_CLEAR_UNCORR] = hit_ecc_uncorr && strobe_any;
  assign pulse_decode[PULSE_CLEAR_FIRST] = hit_ecc_first && write_data[EF_VALID_BIT];
  assign pulse_decode[PULSE_CLEAR_INTERNAL] = hit_internal_err && strobe_any;
  assign pulse_decode[PULSE_CLEAR_WDOG] = hit_wdog_exp && strobe_any;

  // A write held in its access phase through a reset completes in the first
  // cycle after it, so the reset loads the decode of such a transfer.
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_reg <= (s_apb_psel && s_apb_pwrite) ? pulse_decode : {PULSES{1'b0}};
    end else begin
      pulse_reg <= (s_apb_psel && !s_apb_penable && s_apb_pwrite) ? pulse_decode : {PULSES{1'b0}};
    end
  end

  assign hp_abort_pulse = pulse_reg[PULSE_HP_ABORT];
  assign np_abort_pulse = pulse_reg[PULSE_NP_ABORT];
  assign clear_corr_pulse = pulse_reg[PULSE_CLEAR_CORR];
  assign clear_uncorr_pulse = pulse_reg[PULSE_CLEAR_UNCORR];
  assign clear_first_pulse = pulse_reg[PULSE_CLEAR_FIRST];
  assign clear_internal_pulse = pulse_reg[PULSE_CLEAR_INTERNAL];
  assign clear_wdog_pulse = pulse_reg[PULSE_CLEAR_WDOG];

  // Set-up pulses leave one cycle after the write to keep the APB inputs off
  // the paths into the command processor. The index that the pulse clears
  // reads 0 while the pulse is pending, because a read can take its answer
  // in that cycle.
  reg [2:0] setup_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg <= 3'b000;
    end else begin
      setup_reg <= {
        write_change && cq_setup_hit, write_change && np_setup_hit, write_change && hp_setup_hit
      };
    end
  end

  // A high-priority set-up that will take effect, flagged in its access
  // phase, so the scan that it ends stops handing reads to the bus a cycle
  // before the pulse.
  reg hp_setup_ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hp_setup_ahead_reg <= 1'b0;
    end else begin
      hp_setup_ahead_reg <= s_apb_psel && !s_apb_penable && s_apb_pwrite && strobe_any &&
          hp_setup_hit && !access_error;
    end
  end

  assign hp_setup_ahead = hp_setup_ahead_reg;
  assign hp_setup_pulse = setup_reg[0];
  assign np_setup_pulse = setup_reg[1];
  assign cq_setup_pulse = setup_reg[2];

  // ===========================================================================
  // Control and interrupt state
  // ===========================================================================
  reg  [      1:0] enable_next;
  reg  [IRQ_W-1:0] irq_status_next;
  wire [IRQ_W-1:0] irq_clear;

  assign irq_clear = (write_ok && hit_irq_status) ? write_data[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(*) begin
    enable_next = enable_reg;
    if (write_ok && hit_ctrl && s_apb_pstrb[0]) begin
      if (!hp_aborting) begin
        enable_next[0] = s_apb_pwdata[CTRL_HP_EN_BIT];
      end
      if (!np_aborting) begin
        enable_next[1] = s_apb_pwdata[CTRL_NP_EN_BIT];
      end
    end
    if (hp_abort_pulse) begin
      enable_next[0] = 1'b0;
    end
    if (np_abort_pulse) begin
      enable_next[1] = 1'b0;
    end

    // A new event wins over a clear of the same bit
    irq_status_next = (irq_status_reg & ~irq_clear) | event_pulse;
  end

  // Ring run state
  // The enable as the descriptor reads see it. It falls in the access phase
  // of a CTRL write that clears the enable or sets the abort, decoded in
  // the setup phase, so no read is handed to the bus in the cycle whose end
  // makes the stop take effect.
  reg  [1:0] run_reg;
  wire [1:0] stop_decode;

  assign stop_decode[0] = s_apb_psel && !s_apb_penable && s_apb_pwrite && hit_ctrl &&
      ((s_apb_pstrb[0] && !s_apb_pwdata[CTRL_HP_EN_BIT]) || write_data[CTRL_HP_ABORT_BIT]);
  assign stop_decode[1] = s_apb_psel && !s_apb_penable && s_apb_pwrite && hit_ctrl &&
      ((s_apb_pstrb[0] && !s_apb_pwdata[CTRL_NP_EN_BIT]) || write_data[CTRL_NP_ABORT_BIT]);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 2'b00;
    end else begin
      run_reg <= enable_next & ~stop_decode;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 2'b00;
      irq_status_reg <= 8'd0;
      irq_reg        <= 1'b0;
    end else begin
      enable_reg     <= enable_next;
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // ===========================================================================
  // SCL engine enables
  // ===========================================================================
  // A write that would clear both bits leaves SCL0 enabled, so the register
  // never holds 2'b00.
  reg [SCL_EN_W-1:0] scl_enable_reg;
  reg [SCL_EN_W-1:0] scl_enable_written;

  always @(*) begin
    scl_enable_written = s_apb_pwdata[SCL_EN_W-1:0];
    if (scl_enable_written == {SCL_EN_W{1'b0}}) begin
      scl_enable_written[SCL_EN_SCL0_BIT] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scl_enable_reg <= SCL_EN_RESET;
    end else if (write_ok && hit_scl_en && s_apb_pstrb[0]) begin
      scl_enable_reg <= scl_enable_written;
    end
  end

  // ===========================================================================
  // Read-write registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg    <= {IRQ_W{1'b0}};
      hp_base_lo_reg    <= 26'd0;
      np_base_lo_reg    <= 26'd0;
      cq_base_lo_reg    <= 27'd0;
      hp_base_hi_reg    <= {HI_W{1'b0}};
      np_base_hi_reg    <= {HI_W{1'b0}};
      cq_base_hi_reg    <= {HI_W{1'b0}};
      hp_size_reg       <= {RING_SIZE_W{1'b0}};
      np_size_reg       <= {RING_SIZE_W{1'b0}};
      cq_size_reg       <= {RING_SIZE_W{1'b0}};
      hp_pi_reg         <= {RING_IDX_W{1'b0}};
      np_pi_reg         <= {RING_IDX_W{1'b0}};
      cq_ci_reg         <= {RING_IDX_W{1'b0}};
      bp_shift_reg      <= 2'd0;
      bp_stable_reg     <= 6'd2;
      bp_osc_reg        <= 6'd2;
      bp_noprog_reg     <= 6'd5;
      wdog_bp_reg       <= 20'h02000;
      wdog_scl_reg      <= 20'h02000;
      wdog_uci_reg      <= 20'h10000;
      bp_amp_reg        <= BP_AMP_RESET;
      bp_seed_reg       <= BP_SEED_RESET;
      bp_gate_flips_reg <= BP_GATE_FLIPS_RESET;
      bp_gate_conv_reg  <= BP_GATE_CONV_RESET;
      bp_gate_osc_reg   <= BP_GATE_OSC_RESET;
      quant_m_reg       <= QUANT_M_RESET;
    end else if (write_change) begin
      if (hit_irq_enable) begin
        irq_enable_reg <= (irq_enable_reg & ~byte_mask[IRQ_W-1:0]) | (s_apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
      end

      // Ring bases and sizes
      if (hit_hp_base_lo) begin
        hp_base_lo_reg <= (hp_base_lo_reg & ~byte_mask[31:6]) | (s_apb_pwdata[31:6] & byte_mask[31:6]);
      end
      if (hit_hp_base_hi) begin
        hp_base_hi_reg <= (hp_base_hi_reg & ~byte_mask[HI_W-1:0]) | (s_apb_pwdata[HI_W-1:0] & byte_mask[HI_W-1:0]);
      end
      if (hit_hp_size) begin
        hp_size_reg <= hp_size_merged[RING_SIZE_W-1:0];
      end
      if (hit_np_base_lo) begin
        np_base_lo_reg <= (np_base_lo_reg & ~byte_mask[31:6]) | (s_apb_pwdata[31:6] & byte_mask[31:6]);
      end
      if (hit_np_base_hi) begin
        np_base_hi_reg <= (np_base_hi_reg & ~byte_mask[HI_W-1:0]) | (s_apb_pwdata[HI_W-1:0] & byte_mask[HI_W-1:0]);
      end
      if (hit_np_size) begin
        np_size_reg <= np_size_merged[RING_SIZE_W-1:0];
      end
      if (hit_cq_base_lo) begin
        cq_base_lo_reg <= (cq_base_lo_reg & ~byte_mask[31:5]) | (s_apb_pwdata[31:5] & byte_mask[31:5]);
      end
      if (hit_cq_base_hi) begin
        cq_base_hi_reg <= (cq_base_hi_reg & ~byte_mask[HI_W-1:0]) | (s_apb_pwdata[HI_W-1:0] & byte_mask[HI_W-1:0]);
      end
      if (hit_cq_size) begin
        cq_size_reg <= cq_size_merged[RING_SIZE_W-1:0];
      end

      // Indices, restarted by a base or size write
      if (hp_setup_hit) begin
        hp_pi_reg <= {RING_IDX_W{1'b0}};
      end else if (hit_hp_pi) begin
        hp_pi_reg <= hp_pi_merged[RING_IDX_W-1:0];
      end
      if (np_setup_hit) begin
        np_pi_reg <= {RING_IDX_W{1'b0}};
      end else if (hit_np_pi) begin
        np_pi_reg <= np_pi_merged[RING_IDX_W-1:0];
      end
      if (cq_setup_hit) begin
        cq_ci_reg <= {RING_IDX_W{1'b0}};
      end else if (hit_cq_ci) begin
        cq_ci_reg <= cq_ci_merged[RING_IDX_W-1:0];
      end

      // Engine, watchdog and error-unit settings
      if (hit_bp_shift) begin
        bp_shift_reg <= (bp_shift_reg & ~byte_mask[1:0]) | (s_apb_pwdata[1:0] & byte_mask[1:0]);
      end
      if (hit_bp_stable) begin
        bp_stable_reg <= (bp_stable_reg & ~byte_mask[5:0]) | (s_apb_pwdata[5:0] & byte_mask[5:0]);
      end
      if (hit_bp_osc) begin
        bp_osc_reg <= (bp_osc_reg & ~byte_mask[5:0]) | (s_apb_pwdata[5:0] & byte_mask[5:0]);
      end
      if (hit_bp_noprog) begin
        bp_noprog_reg <= (bp_noprog_reg & ~byte_mask[5:0]) | (s_apb_pwdata[5:0] & byte_mask[5:0]);
      end
      if (hit_wdog_bp) begin
        wdog_bp_reg <= (wdog_bp_reg & ~byte_mask[19:0]) | (s_apb_pwdata[19:0] & byte_mask[19:0]);
      end
      if (hit_wdog_scl) begin
        wdog_scl_reg <= (wdog_scl_reg & ~byte_mask[19:0]) | (s_apb_pwdata[19:0] & byte_mask[19:0]);
      end
      if (hit_wdog_uci) begin
        wdog_uci_reg <= (wdog_uci_reg & ~byte_mask[19:0]) | (s_apb_pwdata[19:0] & byte_mask[19:0]);
      end

      // List-mode perturbation and gate
      if (hit_bp_amp) begin
        bp_amp_reg <= (bp_amp_reg & ~byte_mask[BP_AMP_W-1:0]) |
            (s_apb_pwdata[BP_AMP_W-1:0] & byte_mask[BP_AMP_W-1:0]);
      end
      if (hit_bp_seed) begin
        bp_seed_reg <= (bp_seed_reg & ~byte_mask[BP_SEED_W-1:0]) |
            (s_apb_pwdata[BP_SEED_W-1:0] & byte_mask[BP_SEED_W-1:0]);
      end
      if (hit_bp_gate) begin
        bp_gate_flips_reg <= (bp_gate_flips_reg & ~byte_mask[BP_GATE_FLIPS_LSB+:BP_FLIPS_W]) |
            (s_apb_pwdata[BP_GATE_FLIPS_LSB+:BP_FLIPS_W] & byte_mask[BP_GATE_FLIPS_LSB+:BP_FLIPS_W]);
        if (byte_mask[BP_GATE_CONV_BIT]) begin
          bp_gate_conv_reg <= s_apb_pwdata[BP_GATE_CONV_BIT];
        end
        if (byte_mask[BP_GATE_OSC_BIT]) begin
          bp_gate_osc_reg <= s_apb_pwdata[BP_GATE_OSC_BIT];
        end
      end

      // Target magnitude of the adaptive mode
      if (hit_quant_m) begin
        quant_m_reg <= (quant_m_reg & ~byte_mask[QUANT_M_W-1:0]) |
            (s_apb_pwdata[QUANT_M_W-1:0] & byte_mask[QUANT_M_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Injection register
  // ===========================================================================
  // The error unit clears ARM after a once-mode injection. A write of the
  // byte holding ARM in the same cycle wins, so software can re-arm at once.
  wire [31:0] inject_write_mask;
  reg  [31:0] ecc_inject_next;

  assign inject_write_mask = (write_change && hit_ecc_inject) ? (byte_mask & INJECT_MASK) : 32'd0;

  always @(*) begin
    ecc_inject_next = (ecc_inject_reg & ~inject_write_mask) | (s_apb_pwdata & inject_write_mask);
    if (inject_clear_pulse && !inject_write_mask[EI_ARM_BIT]) begin
      ecc_inject_next[EI_ARM_BIT] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_inject_reg <= 32'd0;
    end else begin
      ecc_inject_reg <= ecc_inject_next;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    case (1'b1)
      hit_id:           read_data = ID_VALUE;
      hit_ctrl:         read_data = {30'd0, enable_reg};
      hit_status: begin
        read_data[STAT_HP_BUSY_BIT]     = hp_busy;
        read_data[STAT_NP_BUSY_BIT]     = np_busy;
        read_data[STAT_HP_DRAINED_BIT]  = hp_drained;
        read_data[STAT_NP_DRAINED_BIT]  = np_drained;
        read_data[STAT_HALTED_BIT]      = halted;
        read_data[STAT_FATAL_BIT]       = fatal;
        read_data[STAT_CQ_FULL_BIT]     = cq_full;
        read_data[STAT_HP_ABORTING_BIT] = hp_aborting;
        read_data[STAT_NP_ABORTING_BIT] = np_aborting;
      end
      hit_irq_status:   read_data = {24'd0, irq_status_reg};
      hit_irq_enable:   read_data = {24'd0, irq_enable_reg};
      hit_scl_en:       read_data = {{(32 - SCL_EN_W) {1'b0}}, scl_enable_reg};
      hit_hp_base_lo:   read_data = {hp_base_lo_reg, 6'd0};
      hit_hp_base_hi:   read_data = {{(32 - HI_W) {1'b0}}, hp_base_hi_reg};
      hit_hp_size:      read_data = {21'd0, hp_size_reg};
      hit_hp_pi:        read_data = {22'd0, hp_pi_reg};
      hit_hp_ci:        read_data = {22'd0, hp_ci};
      hit_np_base_lo:   read_data = {np_base_lo_reg, 6'd0};
      hit_np_base_hi:   read_data = {{(32 - HI_W) {1'b0}}, np_base_hi_reg};
      hit_np_size:      read_data = {21'd0, np_size_reg};
      hit_np_pi:        read_data = {22'd0, np_pi_reg};
      hit_np_ci:        read_data = {22'd0, np_ci};
      hit_cq_base_lo:   read_data = {cq_base_lo_reg, 5'd0};
      hit_cq_base_hi:   read_data = {{(32 - HI_W) {1'b0}}, cq_base_hi_reg};
      hit_cq_size:      read_data = {21'd0, cq_size_reg};
      hit_cq_pi:        read_data = {22'd0, cq_pi};
      hit_cq_ci:        read_data = {22'd0, cq_ci_reg};
      hit_bp_shift:     read_data = {30'd0, bp_shift_reg};
      hit_bp_stable:    read_data = {26'd0, bp_stable_reg};
      hit_bp_osc:       read_data = {26'd0, bp_osc_reg};
      hit_bp_noprog:    read_data = {26'd0, bp_noprog_reg};
      hit_wdog_bp:      read_data = {12'd0, wdog_bp_reg};
      hit_wdog_scl:     read_data = {12'd0, wdog_scl_reg};
      hit_wdog_uci:     read_data = {12'd0, wdog_uci_reg};
      hit_ecc_corr:     read_data = ecc_corr_count;
      hit_ecc_uncorr:   read_data = ecc_uncorr_count;
      hit_ecc_first:    read_data = ecc_first;
      hit_ecc_inject:   read_data = ecc_inject_reg;
      hit_internal_err: read_data = internal_err_count;
      hit_wdog_exp:     read_data = wdog_count;
      hit_bp_amp:       read_data = {{(32 - BP_AMP_W) {1'b0}}, bp_amp_reg};
      hit_bp_seed:      read_data = {{(32 - BP_SEED_W) {1'b0}}, bp_seed_reg};
      hit_bp_gate: begin
        read_data[BP_GATE_FLIPS_LSB+:BP_FLIPS_W] = bp_gate_flips_reg;
        read_data[BP_GATE_CONV_BIT]              = bp_gate_conv_reg;
        read_data[BP_GATE_OSC_BIT]               = bp_gate_osc_reg;
      end
      hit_quant_m:      read_data = {{(32 - QUANT_M_W) {1'b0}}, quant_m_reg};
      default:          read_data = 32'd0;
    endcase

    // Index cleared by a pending set-up
    if ((hit_hp_ci && hp_setup_pulse) || (hit_np_ci && np_setup_pulse) ||
        (hit_cq_pi && cq_setup_pulse)) begin
      read_data = 32'd0;
    end
  end

  // ===========================================================================
  // Answer registers
  // ===========================================================================
  // The answer is taken in the setup phase, and also in every reset cycle of
  // a transfer held in its access phase, so such a transfer completes after
  // the reset with the answer of the reset state.
  wire capture;

  assign capture = s_apb_psel && (!s_apb_penable || !rst_n);

  always @(posedge clk) begin
    if (capture) begin
      prdata_reg <= s_apb_pwrite ? 32'd0 : read_data;
      error_reg  <= access_error;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // PREADY and PSLVERR are gated by a register that follows rst_n, which
  // keeps the reset input off the APB answer paths. irq is still gated by
  // rst_n itself.
  reg out_of_reset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_reg <= 1'b0;
    end else begin
      out_of_reset_reg <= 1'b1;
    end
  end

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = out_of_reset_reg;
  assign s_apb_pslverr = s_apb_psel && s_apb_penable && out_of_reset_reg && error_reg;

  assign hp_base       = {hp_base_hi_reg, hp_base_lo_reg, 6'd0};
  assign np_base       = {np_base_hi_reg, np_base_lo_reg, 6'd0};
  assign cq_base       = {cq_base_hi_reg, cq_base_lo_reg, 5'd0};
  assign hp_size       = hp_size_reg;
  assign np_size       = np_size_reg;
  assign cq_size       = cq_size_reg;
  assign hp_pi         = hp_pi_reg;
  assign np_pi         = np_pi_reg;
  assign cq_ci         = cq_ci_reg;
  assign hp_enable     = enable_reg[0];
  assign np_enable     = enable_reg[1];
  assign hp_run        = run_reg[0];
  assign np_run        = run_reg[1];

  assign bp_shift      = bp_shift_reg;
  assign bp_stable     = bp_stable_reg;
  assign bp_osc        = bp_osc_reg;
  assign bp_noprog     = bp_noprog_reg;
  assign wdog_bp       = wdog_bp_reg;
  assign wdog_scl      = wdog_scl_reg;
  assign wdog_uci      = wdog_uci_reg;
  assign scl_enable    = scl_enable_reg;
  assign bp_amp        = bp_amp_reg;
  assign bp_seed       = bp_seed_reg;
  assign bp_gate_flips = bp_gate_flips_reg;
  assign bp_gate_conv  = bp_gate_conv_reg;
  assign bp_gate_osc   = bp_gate_osc_reg;
  assign quant_m       = quant_m_reg;
  assign ecc_inject    = ecc_inject_reg;
  assign irq           = irq_reg && rst_n;

endmodule

`default_nettype wire
