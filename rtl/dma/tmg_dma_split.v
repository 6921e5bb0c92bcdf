// ---------------------------------------------------------------------------
// tmg_dma_split.v : splits one request into AXI bursts
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma_split #(
    parameter integer BEAT_ADDR_W = 36,
    parameter integer BEATS_W     = 11
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   load_valid,
    output wire                   load_ready,
    input  wire [BEAT_ADDR_W-1:0] load_addr,
    input  wire [    BEATS_W-1:0] load_beats,
    input  wire                   drop,
    output wire                   burst_valid,
    input  wire                   burst_ready,
    output wire [BEAT_ADDR_W-1:0] burst_addr,
    output wire [            4:0] burst_len,
    output wire [            3:0] burst_len_m1,
    output wire                   burst_last,
    output wire                   active
);

  localparam integer PAGE_LO_W = 8;
  localparam integer PAGE_HI_W = BEAT_ADDR_W - PAGE_LO_W;

  reg                    active_reg;
  reg                    active_next;
  reg                    sized_reg;
  reg                    sized_next;
  reg  [BEAT_ADDR_W-1:0] addr_reg;
  reg  [BEAT_ADDR_W-1:0] addr_next;
  reg  [    BEATS_W-1:0] remain_reg;
  reg  [    BEATS_W-1:0] remain_next;
  reg  [            4:0] len_reg;
  reg  [  PAGE_HI_W-1:0] addr_hi_inc_reg;
  reg  [    PAGE_LO_W:0] step_low_reg;
  reg  [    PAGE_LO_W:0] step_low_next;
  reg  [    BEATS_W-1:0] step_remain_reg;
  reg  [    BEATS_W-1:0] step_remain_next;
  reg  [            4:0] len_next;
  reg  [            3:0] len_m1_reg;
  reg  [            3:0] len_m1_next;
  reg                    last_reg;
  reg                    last_next;
  reg                    load_ready_reg;

  wire [BEAT_ADDR_W-1:0] step_addr;
  wire                   load;
  wire                   take;
  wire [            4:0] page_room;
  wire                   fits_page;
  wire [            4:0] len_calc;

  assign load = load_valid && load_ready_reg;
  assign take = burst_valid && burst_ready;

  // Burst size
  // A burst stops at 16 beats, at the end of the request, or at the 4 KB
  // page boundary, which is 256 beats.
  assign page_room = (addr_reg[7:4] == 4'hF) ? (5'd16 - {1'b0, addr_reg[3:0]}) : 5'd16;
  assign fits_page = (remain_reg <= {{(BEATS_W - 5) {1'b0}}, page_room});
  assign len_calc = fits_page ? remain_reg[4:0] : page_room;

  always @(*) begin
    active_next = active_reg;
    sized_next  = sized_reg;
    addr_next   = addr_reg;
    remain_next = remain_reg;
    len_next    = len_reg;
    step_low_next    = step_low_reg;
    step_remain_next = step_remain_reg;
    len_m1_next = len_m1_reg;
    last_next   = last_reg;
    if (drop) begin
      active_next = 1'b0;
      sized_next  = 1'b0;
    end else if (load) begin
      active_next = 1'b1;
      sized_next  = 1'b0;
      addr_next   = load_addr;
      remain_next = load_beats;
    end else if (active_reg && !sized_reg) begin
      sized_next  = 1'b1;
      len_next    = len_calc;
      len_m1_next = len_calc[3:0] - 4'd1;
      last_next   = fits_page;
      step_low_next    = {1'b0, addr_reg[PAGE_LO_W-1:0]} + {{(PAGE_LO_W - 4) {1'b0}}, len_calc};
      step_remain_next = remain_reg - {{(BEATS_W - 5) {1'b0}}, len_calc};
    end else if (take) begin
      sized_next  = 1'b0;
      addr_next   = step_addr;
      remain_next = step_remain_reg;
      if (last_reg) begin
        active_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      sized_reg      <= 1'b0;
      load_ready_reg <= 1'b0;
    end else begin
      active_reg     <= active_next;
      sized_reg      <= sized_next;
      load_ready_reg <= !active_next;
    end
  end

  // Next burst address
  // A burst never crosses a page, so the page number only increments on a
  // carry out of the low bits. The increment is taken from a register that
  // follows addr_reg, which keeps the wide add out of the sizing cycle.
  assign step_addr = {
    step_low_reg[PAGE_LO_W] ? addr_hi_inc_reg : addr_reg[BEAT_ADDR_W-1:PAGE_LO_W],
    step_low_reg[PAGE_LO_W-1:0]
  };

  always @(posedge clk) begin
    addr_hi_inc_reg <= addr_reg[BEAT_ADDR_W-1:PAGE_LO_W] + {{(PAGE_HI_W - 1) {1'b0}}, 1'b1};
  end

  // The next burst's address and remainder are formed while it is sized, so
  // that the handshake only selects them.
  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg        <= {BEAT_ADDR_W{1'b0}};
      remain_reg      <= {BEATS_W{1'b0}};
      len_reg         <= 5'd0;
      len_m1_reg      <= 4'd0;
      last_reg        <= 1'b0;
      step_low_reg    <= {(PAGE_LO_W + 1) {1'b0}};
      step_remain_reg <= {BEATS_W{1'b0}};
    end else begin
      addr_reg        <= addr_next;
      remain_reg      <= remain_next;
      len_reg         <= len_next;
      len_m1_reg      <= len_m1_next;
      last_reg        <= last_next;
      step_low_reg    <= step_low_next;
      step_remain_reg <= step_remain_next;
    end
  end

  assign load_ready   = load_ready_reg;
  assign burst_valid  = active_reg && sized_reg;
  assign burst_addr   = addr_reg;
  assign burst_len    = len_reg;
  assign burst_len_m1 = len_m1_reg;
  assign burst_last   = last_reg;
  assign active       = active_reg;

endmodule

`default_nettype wire
