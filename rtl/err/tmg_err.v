// ---------------------------------------------------------------------------
// tmg_err.v : SECDED statistics, first-error capture and injection
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_err (
    clk,
    rst_n,
    store_ecc_valid,
    store_ecc_uncorrectable,
    store_ecc_addr,
    store_ecc_syndrome,
    store_ecc_engine,
    cache_ecc_valid,
    cache_ecc_uncorrectable,
    cache_ecc_entry,
    cache_ecc_syndrome,
    internal_err_pulse,
    wdog_pulse,
    clear_corr_pulse,
    clear_uncorr_pulse,
    clear_first_pulse,
    clear_internal_pulse,
    clear_wdog_pulse,
    ecc_inject,
    inject_clear_pulse,
    store_inject_arm,
    cache_inject_arm,
    inject_double,
    inject_bit0,
    inject_bit1,
    store_inject_taken_pulse,
    cache_inject_taken_pulse,
    ecc_corr_count,
    ecc_uncorr_count,
    ecc_first,
    internal_err_count,
    wdog_count,
    event_pulse
);

  `include "tmg_defs.vh"

  localparam integer COUNT_W = 32;
  localparam integer SYNDROME_W = EF_SYNDROME_W;
  localparam integer INCREMENT_W = 3;

  input wire clk;
  input wire rst_n;

  // SECDED results
  input wire store_ecc_valid;
  input wire store_ecc_uncorrectable;
  input wire [STORE_ADDR_W-1:0] store_ecc_addr;
  input wire [SYNDROME_W-1:0] store_ecc_syndrome;
  input wire [EF_ENGINE_W-1:0] store_ecc_engine;
  input wire cache_ecc_valid;
  input wire cache_ecc_uncorrectable;
  input wire [OCC_W-1:0] cache_ecc_entry;
  input wire [SYNDROME_W-1:0] cache_ecc_syndrome;

  // Other error sources, one bit per ERR_SRC_*
  input wire [ERR_SRCS-1:0] internal_err_pulse;
  input wire [ERR_SRCS-1:0] wdog_pulse;

  // Register writes
  input wire clear_corr_pulse;
  input wire clear_uncorr_pulse;
  input wire clear_first_pulse;
  input wire clear_internal_pulse;
  input wire clear_wdog_pulse;
  input wire [31:0] ecc_inject;
  output wire inject_clear_pulse;

  // Injection into the memories
  output wire store_inject_arm;
  output wire cache_inject_arm;
  output wire inject_double;
  output wire [EI_BIT_W-1:0] inject_bit0;
  output wire [EI_BIT_W-1:0] inject_bit1;
  input wire store_inject_taken_pulse;
  input wire cache_inject_taken_pulse;

  // Register contents and interrupt causes
  output wire [COUNT_W-1:0] ecc_corr_count;
  output wire [COUNT_W-1:0] ecc_uncorr_count;
  output wire [31:0] ecc_first;
  output wire [COUNT_W-1:0] internal_err_count;
  output wire [COUNT_W-1:0] wdog_count;
  output wire [IRQ_W-1:0] event_pulse;

  // ===========================================================================
  // Event registers
  // ===========================================================================
  // Every source is registered once before it is counted, which keeps the
  // other units' logic off the counter adders. A clear pulse comes in the
  // access phase of its write, so the events of that cycle and of the setup
  // cycle before it are counted after the clear.
  reg                    store_valid_reg;
  reg                    store_uncorr_reg;
  reg [STORE_ADDR_W-1:0] store_addr_reg;
  reg [  SYNDROME_W-1:0] store_syndrome_reg;
  reg [ EF_ENGINE_W-1:0] store_engine_reg;
  reg                    cache_valid_reg;
  reg                    cache_uncorr_reg;
  reg [       OCC_W-1:0] cache_entry_reg;
  reg [  SYNDROME_W-1:0] cache_syndrome_reg;
  reg [    ERR_SRCS-1:0] internal_reg;
  reg [    ERR_SRCS-1:0] wdog_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_valid_reg  <= 1'b0;
      store_uncorr_reg <= 1'b0;
      cache_valid_reg  <= 1'b0;
      cache_uncorr_reg <= 1'b0;
      internal_reg     <= {ERR_SRCS{1'b0}};
      wdog_reg         <= {ERR_SRCS{1'b0}};
    end else begin
      store_valid_reg  <= store_ecc_valid;
      store_uncorr_reg <= store_ecc_valid && store_ecc_uncorrectable;
      cache_valid_reg  <= cache_ecc_valid;
      cache_uncorr_reg <= cache_ecc_valid && cache_ecc_uncorrectable;
      internal_reg     <= internal_err_pulse;
      wdog_reg         <= wdog_pulse;
    end
  end

  always @(posedge clk) begin
    store_addr_reg     <= store_ecc_addr;
    store_syndrome_reg <= store_ecc_syndrome;
    store_engine_reg   <= store_ecc_engine;
    cache_entry_reg    <= cache_ecc_entry;
    cache_syndrome_reg <= cache_ecc_syndrome;
  end

  // ===========================================================================
  // Increments per cycle
  // ===========================================================================
  // Sources pulsing in one cycle each count one
  wire                      store_corr;
  wire                      cache_corr;
  wire    [INCREMENT_W-1:0] corr_increment;
  wire    [INCREMENT_W-1:0] uncorr_increment;
  reg     [INCREMENT_W-1:0] internal_increment;
  reg     [INCREMENT_W-1:0] wdog_increment;
  integer                   source;

  assign store_corr = store_valid_reg && !store_uncorr_reg;
  assign cache_corr = cache_valid_reg && !cache_uncorr_reg;

  assign corr_increment = {{(INCREMENT_W - 1) {1'b0}}, store_corr} +
      {{(INCREMENT_W - 1) {1'b0}}, cache_corr};
  assign uncorr_increment = {{(INCREMENT_W - 1) {1'b0}}, store_uncorr_reg} +
      {{(INCREMENT_W - 1) {1'b0}}, cache_uncorr_reg};

  always @(*) begin
    internal_increment = {INCREMENT_W{1'b0}};
    wdog_increment     = {INCREMENT_W{1'b0}};
    for (source = 0; source < ERR_SRCS; source = source + 1) begin
      internal_increment = internal_increment + {{(INCREMENT_W - 1) {1'b0}}, internal_reg[source]};
      wdog_increment     = wdog_increment + {{(INCREMENT_W - 1) {1'b0}}, wdog_reg[source]};
    end
  end

  // ===========================================================================
  // Saturating counters
  // ===========================================================================
  reg [COUNT_W-1:0] corr_count_reg;
  reg [COUNT_W-1:0] uncorr_count_reg;
  reg [COUNT_W-1:0] internal_count_reg;
  reg [COUNT_W-1:0] wdog_count_reg;

  // A clear restarts the count from zero, so an event of the clearing cycle
  // is not added to the old value.
  function [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] count;
    input [INCREMENT_W-1:0] increment;
    input clear;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W + 1 - INCREMENT_W) {1'b0}}, increment};
      if (clear) begin
        count_next = {{(COUNT_W - INCREMENT_W) {1'b0}}, increment};
      end else if (sum[COUNT_W]) begin
        count_next = {COUNT_W{1'b1}};
      end else begin
        count_next = sum[COUNT_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg     <= {COUNT_W{1'b0}};
      uncorr_count_reg   <= {COUNT_W{1'b0}};
      internal_count_reg <= {COUNT_W{1'b0}};
      wdog_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      corr_count_reg <= count_next(corr_count_reg, corr_increment, clear_corr_pulse);
      uncorr_count_reg <= count_next(uncorr_count_reg, uncorr_increment, clear_uncorr_pulse);
      internal_count_reg <= count_next(
          internal_count_reg, internal_increment, clear_internal_pulse
      );
      wdog_count_reg <= count_next(wdog_count_reg, wdog_increment, clear_wdog_pulse);
    end
  end

  // ===========================================================================
  // First-error capture
  // ===========================================================================
  // When both memories report in the same cycle, the store's error is
  // captured and the cache's is only counted.
  reg  [31:0] first_reg;
  reg  [31:0] first_value;
  wire        first_open;

  assign first_open = !first_reg[EF_VALID_BIT] || clear_first_pulse;

  always @(*) begin
    first_value = 32'd0;
    first_value[EF_VALID_BIT] = 1'b1;
    if (store_valid_reg) begin
      first_value[EF_UNCORR_BIT] = store_uncorr_reg;
      first_value[EF_MEM_LSB+:2] = ECC_MEM_STORE;
      first_value[EF_SYNDROME_LSB+:SYNDROME_W] = store_syndrome_reg;
      first_value[EF_ENGINE_LSB+:EF_ENGINE_W] = store_engine_reg;
      first_value[EF_WHERE_LSB+:STORE_ADDR_W] = store_addr_reg;
    end else begin
      first_value[EF_UNCORR_BIT] = cache_uncorr_reg;
      first_value[EF_MEM_LSB+:2] = ECC_MEM_CACHE;
      first_value[EF_SYNDROME_LSB+:SYNDROME_W] = cache_syndrome_reg;
      first_value[EF_WHERE_LSB+:OCC_W] = cache_entry_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 32'd0;
    end else if (first_open) begin
      first_reg <= (store_valid_reg || cache_valid_reg) ? first_value : 32'd0;
    end
  end

  // ===========================================================================
  // Injection control
  // ===========================================================================
  // ARM falls in the cycle after a once-mode taken pulse. That pulse must come
  // before the memory's next write can sample its arm: the store pulses in the
  // cycle of the write, and a memory that pulses later must not write again
  // in between, or one injection reaches two writes.
  wire       inject_armed;
  wire       inject_persist;
  wire [1:0] inject_memory;

  assign inject_armed   = ecc_inject[EI_ARM_BIT];
  assign inject_persist = ecc_inject[EI_PERSIST_BIT];
  assign inject_memory  = ecc_inject[EI_MEM_LSB+:2];

  // A once-mode injection is spent in the cycle after its taken pulse, until
  // the register file has cleared ARM, so the next write is never injected
  // by the same arming.
  reg spent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spent_reg <= 1'b0;
    end else begin
      spent_reg <= inject_clear_pulse;
    end
  end

  assign store_inject_arm = inject_armed && !spent_reg && (inject_memory == ECC_MEM_STORE);
  assign cache_inject_arm = inject_armed && !spent_reg && (inject_memory == ECC_MEM_CACHE);
  assign inject_double = ecc_inject[EI_DOUBLE_BIT];
  assign inject_bit0 = ecc_inject[EI_BIT0_LSB+:EI_BIT_W];
  assign inject_bit1 = ecc_inject[EI_BIT1_LSB+:EI_BIT_W];

  assign inject_clear_pulse = !inject_persist && ((store_inject_arm && store_inject_taken_pulse) ||
                                                  (cache_inject_arm && cache_inject_taken_pulse));

  // ===========================================================================
  // Outputs
  // ===========================================================================
  reg [IRQ_W-1:0] events;

  always @(*) begin
    events = {IRQ_W{1'b0}};
    events[IRQ_ECC_CORR_BIT] = store_corr || cache_corr;
    events[IRQ_ECC_UNCORR_BIT] = store_uncorr_reg || cache_uncorr_reg;
    events[IRQ_WATCHDOG_BIT] = |wdog_reg;
    events[IRQ_INTERNAL_BIT] = |internal_reg;
  end

  assign event_pulse        = events;
  assign ecc_corr_count     = corr_count_reg;
  assign ecc_uncorr_count   = uncorr_count_reg;
  assign ecc_first          = first_reg;
  assign internal_err_count = internal_count_reg;
  assign wdog_count         = wdog_count_reg;

endmodule

`default_nettype wire
