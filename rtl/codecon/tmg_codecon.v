// ---------------------------------------------------------------------------
// tmg_codecon.v : code construction of the decode and UCI tables
// ---------------------------------------------------------------------------
// UCI builds (CC_TARGET_UCI) write the frozen rows for N up to 1024, with
// K_r + n_PC unfrozen positions, and one TBL_PC word at group 0. Lanes 0 to 2
// of that word hold the PC positions in increasing order (bits 9:0, bit 32
// set); every lane is 0 when n_PC is 0. UCI builds write no info entries and
// no constant, and they end with uci_cc_done_pulse.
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
    uci_cc_req_valid,
    uci_cc_req_ready,
    uci_cc_req_log2n,
    uci_cc_req_k,
    uci_cc_req_e,
    uci_cc_req_npc,
    tbl_valid,
    tbl_target,
    tbl_sel,
    tbl_addr,
    tbl_data,
    cc_done_pulse,
    uci_cc_done_pulse
);

  `include "tmg_defs.vh"

  localparam integer GROUP_W = 4;
  localparam integer GROUP_COUNT_W = 5;
  localparam integer STEP_W = 8;
  localparam integer STEPS_PER_CYCLE = 8;
  localparam integer NPC_W = 2;
  localparam integer PC_MAX = 3;
  localparam integer POSITION_W = 10;
  localparam integer WM_GAP = 192;
  localparam [CRC24_W-1:0] CRC24C_TAPS = 24'hB2B117;
  localparam [TBL_SEL_W-1:0] SEL_FROZEN = TBL_FROZEN[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_INFO = TBL_INFO[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_CONST = TBL_CONST[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_PC = TBL_PC[TBL_SEL_W-1:0];
  localparam [STEP_W-1:0] STEP_CHUNK = STEPS_PER_CYCLE[STEP_W-1:0];

  input wire clk;
  input wire rst_n;

  // Scheduler request
  input wire cc_req_valid;
  output wire cc_req_ready;
  input wire [1:0] cc_req_target;
  input wire [3:0] cc_req_type;
  input wire [LOG2N_W-1:0] cc_req_log2n;
  input wire [K_W-1:0] cc_req_k;
  input wire [E_W-1:0] cc_req_e;

  // UCI encoder request
  input wire uci_cc_req_valid;
  output wire uci_cc_req_ready;
  input wire [LOG2N_W-1:0] uci_cc_req_log2n;
  input wire [K_W-1:0] uci_cc_req_k;
  input wire [E_W-1:0] uci_cc_req_e;
  input wire [NPC_W-1:0] uci_cc_req_npc;

  // Table writes
  output reg tbl_valid;
  output reg [1:0] tbl_target;
  output reg [TBL_SEL_W-1:0] tbl_sel;
  output reg [TBL_ADDR_W-1:0] tbl_addr;
  output reg [TBL_DATA_W-1:0] tbl_data;
  output reg cc_done_pulse;
  output reg uci_cc_done_pulse;

  integer step;

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // The scheduler offers SCL builds ahead of BP builds. A UCI request goes
  // after the offered build until four SCL builds, or two BP builds, have
  // been taken while it waits, and then before the next build of that kind.
  // A granted request is registered and the build starts in the next cycle.
  localparam [2:0] UCI_SCL_AGED = 3'd4;
  localparam [1:0] UCI_BP_AGED = 2'd2;

  reg busy_reg;
  reg start_reg;
  reg [2:0] uci_scl_builds_reg;
  reg [1:0] uci_bp_builds_reg;
  wire uci_scl_aged;
  wire uci_bp_aged;
  wire sched_bp;
  wire uci_aged;
  wire accept_sched;
  wire accept_uci;
  wire accept;

  assign uci_scl_aged = uci_scl_builds_reg == UCI_SCL_AGED;
  assign uci_bp_aged = uci_bp_builds_reg == UCI_BP_AGED;
  assign sched_bp = cc_req_target == CC_TARGET_BP;
  assign uci_aged = sched_bp ? uci_bp_aged : uci_scl_aged;

  // Gated by rst_n, because the registers see the reset one cycle late
  assign cc_req_ready = rst_n && !busy_reg && !(uci_cc_req_valid && uci_aged);
  assign uci_cc_req_ready = rst_n && !busy_reg && (!cc_req_valid || uci_aged);
  assign accept_sched = cc_req_valid && cc_req_ready;
  assign accept_uci = uci_cc_req_valid && uci_cc_req_ready;
  assign accept = accept_sched || accept_uci;

  // Builds taken while the UCI request waits
  always @(posedge clk) begin
    if (!rst_n || !uci_cc_req_valid || accept_uci) begin
      uci_scl_builds_reg <= 3'd0;
      uci_bp_builds_reg  <= 2'd0;
    end else if (accept_sched && sched_bp) begin
      uci_bp_builds_reg <= uci_bp_builds_reg + 2'd1;
    end else if (accept_sched) begin
      uci_scl_builds_reg <= uci_scl_builds_reg + 3'd1;
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================
  reg  [              1:0] target_reg;
  reg  [              3:0] type_reg;
  reg  [      LOG2N_W-1:0] log2n_reg;
  reg  [          K_W-1:0] k_reg;
  reg  [          K_W-1:0] k_mode_reg;
  reg  [          E_W-1:0] e_reg;
  reg                      uci_reg;
  reg  [        NPC_W-1:0] npc_reg;
  reg                      pc_wm_reg;
  reg  [GROUP_COUNT_W-1:0] group_total_reg;
  wire [      LOG2N_W-1:0] accept_log2n;
  wire [          K_W-1:0] uci_k_mode;
  wire [        E_W+1-1:0] uci_gap;

  assign accept_log2n = accept_uci ? uci_cc_req_log2n : cc_req_log2n;

  // K_r excludes the PC bits, and n_PC_wm is 1 when E_r - K_r + 3 > 192
  assign uci_k_mode = uci_cc_req_k - {{(K_W - NPC_W) {1'b0}}, uci_cc_req_npc};
  assign uci_gap = {1'b0, uci_cc_req_e} - {{(E_W + 1 - K_W) {1'b0}}, uci_k_mode}
      + {{(E_W - 1) {1'b0}}, 2'd3};

  always @(posedge clk) begin
    if (accept) begin
      target_reg <= accept_uci ? CC_TARGET_UCI : cc_req_target;
      type_reg <= accept_uci ? JOB_UCI : cc_req_type;
      log2n_reg <= accept_log2n;
      k_reg <= accept_uci ? uci_cc_req_k : cc_req_k;
      k_mode_reg <= accept_uci ? uci_k_mode : cc_req_k;
      e_reg <= accept_uci ? uci_cc_req_e : cc_req_e;
      uci_reg <= accept_uci;
      npc_reg <= accept_uci ? uci_cc_req_npc : {NPC_W{1'b0}};
      pc_wm_reg  <= accept_uci && (uci_cc_req_npc != {NPC_W{1'b0}})
                 && !uci_gap[E_W] && (uci_gap > WM_GAP[E_W:0]);
      // N/64 groups of four frozen rows, and one for N = 32
      if (accept_log2n > 4'd6) begin
        group_total_reg <= {{(GROUP_COUNT_W - 1) {1'b0}}, 1'b1} << (accept_log2n - 4'd6);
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
  wire [ PC_MAX*POSITION_W-1:0] pc_positions;
  reg  [     GROUP_COUNT_W-1:0] groups_written_reg;
  wire                          info_done;
  wire                          info_valid;
  wire [        TBL_ADDR_W-1:0] info_group;
  wire [        TBL_DATA_W-1:0] info_data;
  wire                          info_start;

  assign info_start = start_reg && !uci_reg;

  tmg_codecon_frozen u_frozen (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start_reg),
      .start_log2n (log2n_reg),
      .start_k     (k_reg),
      .start_k_mode(k_mode_reg),
      .start_e     (e_reg),
      .start_npc   (npc_reg),
      .start_pc_wm (pc_wm_reg),
      .done        (frozen_done),
      .group       (groups_written_reg[GROUP_W-1:0]),
      .group_frozen(frozen_group),
      .pc_positions(pc_positions)
  );

  tmg_codecon_info u_info (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (info_start),
      .start_k    (k_reg),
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
    if (start_reg) begin
      constant_reg <= (type_reg == JOB_DCI) ? {CRC24_W{1'b1}} : {CRC24_W{1'b0}};
      steps_reg    <= (type_reg == JOB_DCI) ? k_reg[STEP_W-1:0] : {STEP_W{1'b0}};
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
  // remaining cycles, so the order of writes is free. A UCI build writes its
  // frozen groups and then the PC word.
  reg  constant_written_reg;
  reg  pc_written_reg;
  wire frozen_complete;
  wire write_info;
  wire write_constant;
  wire write_frozen;
  wire write_pc;
  wire all_written;

  assign frozen_complete = frozen_done && (groups_written_reg == group_total_reg);
  assign write_info = busy_reg && !start_reg && !uci_reg && info_valid;
  assign write_constant = busy_reg && !start_reg && !uci_reg && !write_info
                       && !constant_written_reg && (steps_reg == {STEP_W{1'b0}});
  assign write_frozen = busy_reg && !start_reg && !write_info && !write_constant && frozen_done
                     && (groups_written_reg != group_total_reg);
  assign write_pc = busy_reg && !start_reg && uci_reg && frozen_complete && !pc_written_reg;
  assign all_written = !start_reg && frozen_complete
                    && (uci_reg ? pc_written_reg : (info_done && constant_written_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg             <= 1'b0;
      start_reg            <= 1'b0;
      constant_written_reg <= 1'b0;
      pc_written_reg       <= 1'b0;
      tbl_valid            <= 1'b0;
      cc_done_pulse        <= 1'b0;
      uci_cc_done_pulse    <= 1'b0;
    end else begin
      start_reg         <= accept;
      tbl_valid         <= write_info || write_constant || write_frozen || write_pc;
      cc_done_pulse     <= busy_reg && all_written && !uci_reg;
      uci_cc_done_pulse <= busy_reg && all_written && uci_reg;
      if (accept) begin
        busy_reg             <= 1'b1;
        constant_written_reg <= 1'b0;
        pc_written_reg       <= 1'b0;
      end else begin
        if (busy_reg && all_written) begin
          busy_reg <= 1'b0;
        end
        if (write_constant) begin
          constant_written_reg <= 1'b1;
        end
        if (write_pc) begin
          pc_written_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start_reg) begin
      groups_written_reg <= {GROUP_COUNT_W{1'b0}};
    end else if (write_frozen) begin
      groups_written_reg <= groups_written_reg + 1'b1;
    end
  end

  // Frozen rows in the low 16 bits of each lane
  wire [TBL_DATA_W-1:0] frozen_data;
  wire [TBL_DATA_W-1:0] pc_data;
  genvar lane;

  generate
    for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin : g_frozen_lane
      assign frozen_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W] = {
        {(TBL_ENTRY_W - ROW_LLRS) {1'b0}}, frozen_group[lane*ROW_LLRS+:ROW_LLRS]
      };
      if (lane < PC_MAX) begin : g_pc_lane
        assign pc_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W] = (npc_reg == {NPC_W{1'b0}})
            ? {TBL_ENTRY_W{1'b0}}
            : {1'b1, {(TBL_ENTRY_W - 1 - POSITION_W) {1'b0}},
               pc_positions[lane*POSITION_W+:POSITION_W]};
      end else begin : g_pc_spare
        assign pc_data[lane*TBL_ENTRY_W+:TBL_ENTRY_W] = {TBL_ENTRY_W{1'b0}};
      end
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
    end else if (write_pc) begin
      tbl_sel  <= SEL_PC;
      tbl_addr <= {TBL_ADDR_W{1'b0}};
      tbl_data <= pc_data;
    end else begin
      tbl_sel  <= SEL_FROZEN;
      tbl_addr <= {{(TBL_ADDR_W - GROUP_COUNT_W) {1'b0}}, groups_written_reg};
      tbl_data <= frozen_data;
    end
  end

endmodule

`default_nettype wire
