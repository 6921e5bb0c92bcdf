// ---------------------------------------------------------------------------
// tmg_codecon.v : code construction of the decode tables
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_codecon (
    clk,
    rst_n,
    cc_req_valid,
    cc_req_ready,
    cc_req_target,
    cc_req_type,
    cc_req_log2n,
    cc_req_k,
    cc_req_e,
    tbl_valid,
    tbl_target,
    tbl_sel,
    tbl_addr,
    tbl_data,
    cc_done_pulse
);

  `include "tmg_defs.vh"

  localparam integer GROUP_W = 3;
  localparam integer GROUP_COUNT_W = 4;
  localparam integer STEP_W = 8;
  localparam integer STEPS_PER_CYCLE = 8;
  localparam [CRC24_W-1:0] CRC24C_TAPS = 24'hB2B117;
  localparam [TBL_SEL_W-1:0] SEL_FROZEN = TBL_FROZEN[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_INFO = TBL_INFO[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_CONST = TBL_CONST[TBL_SEL_W-1:0];
  localparam [STEP_W-1:0] STEP_CHUNK = STEPS_PER_CYCLE[STEP_W-1:0];

  input wire clk;
  input wire rst_n;

  // Request
  input wire cc_req_valid;
  output wire cc_req_ready;
  input wire [1:0] cc_req_target;
  input wire [3:0] cc_req_type;
  input wire [LOG2N_W-1:0] cc_req_log2n;
  input wire [K_W-1:0] cc_req_k;
  input wire [E_W-1:0] cc_req_e;

  // Table writes
  output reg tbl_valid;
  output reg [1:0] tbl_target;
  output reg [TBL_SEL_W-1:0] tbl_sel;
  output reg [TBL_ADDR_W-1:0] tbl_addr;
  output reg [TBL_DATA_W-1:0] tbl_data;
  output reg cc_done_pulse;

  integer                     step;

  // ===========================================================================
  // Request
  // ===========================================================================
  // Only decode tables are built here. The UCI encoder's tables (PC bits,
  // CRC11 and CRC6 columns, no input interleaver, N up to 1024) join as a
  // further table source beside the info generator.
  reg                         busy_reg;
  reg     [              1:0] target_reg;
  reg     [GROUP_COUNT_W-1:0] group_total_reg;
  wire                        accept;

  // Gated by rst_n, because the registers see the reset one cycle late
  assign cc_req_ready = rst_n && !busy_reg;
  assign accept = cc_req_valid && cc_req_ready;

  always @(posedge clk) begin
    if (accept) begin
      target_reg <= cc_req_target;
      // N/64 groups of four frozen rows, and one for N = 32
      if (cc_req_log2n > 4'd6) begin
        group_total_reg <= {{(GROUP_COUNT_W - 1) {1'b0}}, 1'b1} << (cc_req_log2n - 4'd6);
      end else begin
        group_total_reg <= {{(GROUP_COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ===========================================================================
  // Table sources
  // ===========================================================================
  wire                          frozen_done;
  wire [TBL_LANES*ROW_LLRS-1:0] frozen_group;
  reg  [     GROUP_COUNT_W-1:0] groups_written_reg;
  wire                          info_done;
  wire                          info_valid;
  wire [        TBL_ADDR_W-1:0] info_group;
  wire [        TBL_DATA_W-1:0] info_data;

  tmg_codecon_frozen u_frozen (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (accept),
      .start_log2n (cc_req_log2n),
      .start_k     (cc_req_k),
      .start_e     (cc_req_e),
      .done        (frozen_done),
      .group       (groups_written_reg[GROUP_W-1:0]),
      .group_frozen(frozen_group)
  );

  tmg_codecon_info u_info (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .start_k    (cc_req_k),
      .done       (info_done),
      .entry_valid(info_valid),
      .entry_group(info_group),
      .entry_data (info_data)
  );

  // ===========================================================================
  // Parity constant
  // ===========================================================================
  // For DCI the constant is the parity of the 24 leading ones, which is
  // x^K (1 + x + ... + x^23) mod g. The register starts at all ones and is
  // multiplied by x K times, 8 steps a cycle. PBCH has no leading ones.
  reg [CRC24_W-1:0] constant_reg;
  reg [CRC24_W-1:0] constant_next;
  reg [ STEP_W-1:0] steps_reg;
  reg [CRC24_W-1:0] constant_column;

  always @(*) begin
    constant_next = constant_reg;
    for (step = 0; step < STEPS_PER_CYCLE; step = step + 1) begin
      if (step < steps_reg) begin
        constant_next = {constant_next[CRC24_W-2:0], 1'b0}
                      ^ (constant_next[CRC24_W-1] ? CRC24C_TAPS : {CRC24_W{1'b0}});
      end
    end
    for (step = 0; step < CRC24_W; step = step + 1) begin
      constant_column[step] = constant_reg[CRC24_W-1-step];
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      constant_reg <= (cc_req_type == JOB_DCI) ? {CRC24_W{1'b1}} : {CRC24_W{1'b0}};
      steps_reg    <= (cc_req_type == JOB_DCI) ? cc_req_k[STEP_W-1:0] : {STEP_W{1'b0}};
    end else begin
      constant_reg <= constant_next;
      if (steps_reg > STEP_CHUNK) begin
        steps_reg <= steps_reg - STEP_CHUNK;
      end else begin
        steps_reg <= {STEP_W{1'b0}};
      end
    end
  end

  // ===========================================================================
  // Write port
  // ===========================================================================
  // Info words take the port whenever one is ready, because their generator
  // has no back-pressure. The constant and the frozen groups fill the
  // remaining cycles, so the order of writes is free.
  reg  constant_written_reg;
  wire write_info;
  wire write_constant;
  wire write_frozen;
  wire all_written;

  assign write_info = busy_reg && info_valid;
  assign write_constant = busy_reg && !write_info && !constant_written_reg
                       && (steps_reg == {STEP_W{1'b0}});
  assign write_frozen = busy_reg && !write_info && !write_constant && frozen_done
                     && (groups_written_reg != group_total_reg);
  assign all_written = info_done && frozen_done && constant_written_reg
                    && (groups_written_reg == group_total_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg             <= 1'b0;
      constant_written_reg <= 1'b0;
      tbl_valid            <= 1'b0;
      cc_done_pulse        <= 1'b0;
    end else begin
      tbl_valid     <= write_info || write_constant || write_frozen;
      cc_done_pulse <= busy_reg && all_written;
      if (accept) begin
        busy_reg             <= 1'b1;
        constant_written_reg <= 1'b0;
      end else begin
        if (busy_reg && all_written) begin
          busy_reg <= 1'b0;
        end
        if (write_constant) begin
          constant_written_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      groups_written_reg <= {GROUP_COUNT_W{1'b0}};
    end else if (write_frozen) begin
      groups_written_reg <= groups_written_reg + 1'b1;
    end
  end

  // Frozen rows in the low 16 bits of each lane
  wire [TBL_DATA_W-1:0] frozen_data;
  genvar lane;

  generate
    for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin : g_frozen_lane
      assign frozen_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W] = {
        {(TBL_ENTRY_W - ROW_LLRS) {1'b0}}, frozen_group[lane*ROW_LLRS+:ROW_LLRS]
      };
    end
  endgenerate

  always @(posedge clk) begin
    tbl_target <= target_reg;
    if (write_info) begin
      tbl_sel  <= SEL_INFO;
      tbl_addr <= info_group;
      tbl_data <= info_data;
    end else if (write_constant) begin
      tbl_sel  <= SEL_CONST;
      tbl_addr <= {TBL_ADDR_W{1'b0}};
      tbl_data <= {{(TBL_DATA_W - CRC24_W) {1'b0}}, constant_column};
    end else begin
      tbl_sel  <= SEL_FROZEN;
      tbl_addr <= {{(TBL_ADDR_W - GROUP_COUNT_W) {1'b0}}, groups_written_reg};
      tbl_data <= frozen_data;
    end
  end

endmodule

`default_nettype wire
