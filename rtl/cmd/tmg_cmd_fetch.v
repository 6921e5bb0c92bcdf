// ---------------------------------------------------------------------------
// tmg_cmd_fetch.v : descriptor prefetch of one ring
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_fetch (
    clk,
    rst_n,
    enable,
    aborting,
    halted,
    base,
    size,
    pi,
    setup_pulse,
    stop,
    withdrawn,
    ci,
    start_taken,
    start_stale,
    rob_free,
    rob_reserve,
    rob_cancel,
    rob_accept,
    rob_accept_entry,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_bytes,
    rd_rsp_valid,
    rd_rsp_ready,
    rd_rsp_data,
    rd_rsp_last,
    rd_rsp_err,
    desc_valid,
    desc_ready,
    desc_words,
    desc_err,
    desc_entry,
    desc_index,
    desc_visible
);

  `include "tmg_defs.vh"

  parameter integer ENTRIES = ROB_HP_DEPTH;
  parameter integer HOLD_STARTS = 0;

  localparam integer WORDS_W = 12 * 32;
  localparam integer VISIBLE_W = 6;
  localparam integer TRACK_W = VISIBLE_W + RING_IDX_W;
  localparam integer LEVEL_W = $clog2(ENTRIES + 1);
  localparam [VISIBLE_W-1:0] VISIBLE_SAT = {VISIBLE_W{1'b1}};
  localparam integer HOLD_DEPTH = (ENTRIES > 1) ? ENTRIES : 2;
  localparam integer HOLD_W = $clog2(HOLD_DEPTH);
  localparam integer TRACK_PTR_W = $clog2(HOLD_DEPTH);

  input wire clk;
  input wire rst_n;

  // Ring state
  input wire enable;
  input wire aborting;
  input wire halted;
  input wire [ADDR_W-1:0] base;
  input wire [RING_SIZE_W-1:0] size;
  input wire [RING_IDX_W-1:0] pi;
  input wire setup_pulse;
  output wire [RING_IDX_W-1:0] ci;

  // Reads not yet offered on AR are withdrawn while stop is high, here and
  // in the read client, which reports its count a cycle later
  input wire stop;
  input wire [1:0] withdrawn;

  // Admission of a descriptor fetched with OCC_START, after its scan if any
  input wire start_taken;
  output wire start_stale;

  // Reorder buffer
  input wire rob_free;
  output wire rob_reserve;
  output wire [1:0] rob_cancel;
  output wire rob_accept;
  input wire [ROB_W-1:0] rob_accept_entry;

  // DMA read client
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [ADDR_W-1:0] rd_req_addr;
  output wire [BYTES_W-1:0] rd_req_bytes;
  input wire rd_rsp_valid;
  output wire rd_rsp_ready;
  input wire [AXI_DATA_W-1:0] rd_rsp_data;
  input wire rd_rsp_last;
  input wire [1:0] rd_rsp_err;

  // Fetched descriptor
  output wire desc_valid;
  input wire desc_ready;
  output wire [WORDS_W-1:0] desc_words;
  output wire [1:0] desc_err;
  output wire [ROB_W-1:0] desc_entry;
  output wire [RING_IDX_W-1:0] desc_index;
  output wire [VISIBLE_W-1:0] desc_visible;

  // ===========================================================================
  // Issue
  // ===========================================================================
  reg  [ RING_IDX_W-1:0] issue_index_reg;
  reg                    req_valid_reg;
  reg  [     ADDR_W-1:0] req_addr_reg;
  wire                   track_ready;
  wire [    TRACK_W-1:0] track_head;
  reg  [    LEVEL_W-1:0] track_level_reg;
  wire                   can_issue;
  wire                   issue;
  wire                   req_drop;
  wire [            1:0] cancel;
  wire [ RING_IDX_W-1:0] issue_index_next;
  wire [ RING_IDX_W-1:0] rewind_sum;
  wire [ RING_IDX_W-1:0] rewind_index;
  wire [  RING_SIZE_W:0] ahead;
  wire [  RING_SIZE_W:0] visible_full;
  wire [  VISIBLE_W-1:0] visible;

  assign can_issue = enable && !aborting && !halted && !stop && (withdrawn == 2'd0) &&
      (issue_index_reg != pi) && rob_free && track_ready;
  assign issue = can_issue && (!req_valid_reg || rd_req_ready);

  assign issue_index_next = ({1'b0, issue_index_reg} + 1'b1 == size) ?
      {RING_IDX_W{1'b0}} : issue_index_reg + 1'b1;

  // Withdrawn reads are the newest ones, so the issue index steps back over
  // them and they are read again once the ring runs.
  assign req_drop = stop && req_valid_reg;
  assign cancel = {1'b0, req_drop} + withdrawn;
  assign rewind_sum = issue_index_reg + size[RING_IDX_W-1:0] -
      {{(RING_IDX_W - 2) {1'b0}}, cancel};
  assign rewind_index = ({1'b0, issue_index_reg} >= {{(RING_SIZE_W - 2) {1'b0}}, cancel}) ?
      issue_index_reg - {{(RING_IDX_W - 2) {1'b0}}, cancel} : rewind_sum;

  // Descriptors visible at issue, this one included, saturated
  assign ahead = {2'b00, pi} - {2'b00, issue_index_reg};
  assign visible_full = ahead[RING_SIZE_W] ? ahead + {1'b0, size} : ahead;
  assign visible = (visible_full > {{(RING_SIZE_W + 1 - VISIBLE_W) {1'b0}}, VISIBLE_SAT}) ?
      VISIBLE_SAT : visible_full[VISIBLE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_index_reg <= {RING_IDX_W{1'b0}};
      req_valid_reg   <= 1'b0;
    end else begin
      if (setup_pulse) begin
        issue_index_reg <= {RING_IDX_W{1'b0}};
      end else if (issue) begin
        issue_index_reg <= issue_index_next;
      end else if (cancel != 2'd0) begin
        issue_index_reg <= rewind_index;
      end
      if (issue) begin
        req_valid_reg <= 1'b1;
      end else if (rd_req_ready || stop) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      req_addr_reg <= {
        base[ADDR_W-1:6] + {{(ADDR_W - 6 - RING_IDX_W) {1'b0}}, issue_index_reg}, 6'd0
      };
    end
  end

  // ===========================================================================
  // Reads in flight
  // ===========================================================================
  // Index and visible count of every issued read, oldest first. Responses
  // come back in issue order, and withdrawn reads leave from the tail.
  reg  [    TRACK_W-1:0] track_mem        [0:HOLD_DEPTH-1];
  reg  [TRACK_PTR_W-1:0] track_head_reg;
  reg  [TRACK_PTR_W-1:0] track_tail_reg;
  wire [    LEVEL_W-1:0] cancel_level;
  wire [    LEVEL_W-1:0] track_step;
  wire                   last_beat;
  wire                   rsp_take;
  wire                   unused_base;

  assign cancel_level = {{(LEVEL_W - 1) {1'b0}}, cancel[0]} +
      ({{(LEVEL_W - 1) {1'b0}}, cancel[1]} << 1);
  assign track_step = {{(LEVEL_W - 1) {1'b0}}, issue} - cancel_level;
  assign track_ready = (track_level_reg != ENTRIES[LEVEL_W-1:0]);
  assign track_head = track_mem[track_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      track_head_reg <= {TRACK_PTR_W{1'b0}};
      track_tail_reg <= {TRACK_PTR_W{1'b0}};
      track_level_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (last_beat) begin
        track_head_reg <= track_head_reg + 1'b1;
      end
      track_tail_reg  <= track_tail_reg + track_step[TRACK_PTR_W-1:0];
      track_level_reg <= track_level_reg + track_step - {{(LEVEL_W - 1) {1'b0}}, last_beat};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      track_mem[track_tail_reg] <= {visible, issue_index_reg};
    end
  end

  assign unused_base = ^base[5:0];

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  reg                  hold_valid_reg;
  reg [           1:0] beat_reg;
  reg [   WORDS_W-1:0] words_reg;
  reg [           1:0] err_reg;
  reg [     ROB_W-1:0] entry_reg;
  reg [RING_IDX_W-1:0] index_reg;
  reg [ VISIBLE_W-1:0] visible_reg;

  assign rsp_take  = rd_rsp_valid && !hold_valid_reg;
  assign last_beat = rsp_take && rd_rsp_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      beat_reg       <= 2'd0;
    end else begin
      if (last_beat) begin
        hold_valid_reg <= 1'b1;
      end else if (desc_ready) begin
        hold_valid_reg <= 1'b0;
      end
      if (last_beat) begin
        beat_reg <= 2'd0;
      end else if (rsp_take) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // Words 12 to 15 are reserved and dropped
  always @(posedge clk) begin
    if (rsp_take) begin
      case (beat_reg)
        2'd0:    words_reg[127:0] <= rd_rsp_data;
        2'd1:    words_reg[255:128] <= rd_rsp_data;
        2'd2:    words_reg[383:256] <= rd_rsp_data;
        default: ;
      endcase
    end
    if (last_beat) begin
      err_reg     <= rd_rsp_err;
      entry_reg   <= rob_accept_entry;
      index_reg   <= track_head[RING_IDX_W-1:0];
      visible_reg <= track_head[TRACK_W-1:RING_IDX_W];
    end
  end

  // ===========================================================================
  // Consumer index
  // ===========================================================================
  // Reads issued before a ring set-up still complete and are accepted, but
  // they do not move the new ring's consumer index.
  reg  [RING_IDX_W-1:0] ci_reg;
  reg  [   LEVEL_W-1:0] stale_reg;
  wire [RING_IDX_W-1:0] ci_next;

  assign ci_next = ({1'b0, ci_reg} + 1'b1 == size) ? {RING_IDX_W{1'b0}} : ci_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ci_reg    <= {RING_IDX_W{1'b0}};
      stale_reg <= {LEVEL_W{1'b0}};
    end else if (setup_pulse) begin
      ci_reg    <= {RING_IDX_W{1'b0}};
      stale_reg <= track_level_reg - {{(LEVEL_W - 1) {1'b0}}, last_beat} - cancel_level;
    end else if (last_beat) begin
      if (stale_reg != {LEVEL_W{1'b0}}) begin
        stale_reg <= stale_reg - 1'b1;
      end else begin
        ci_reg <= ci_next;
      end
    end
  end

  // ===========================================================================
  // Occasion holds
  // ===========================================================================
  // The scan reads an occasion's descriptors again after the fetch, so CI
  // stops at the oldest fetched OCC_START descriptor until the admission has
  // taken it. Firmware may reuse a slot once CI has passed it, and a scan of
  // a reused slot would group the wrong descriptor. Starts fetched before a
  // ring set-up are counted off as they are taken, hold nothing and are
  // admitted without a scan.
  reg     [RING_IDX_W-1:0] held_reg       [0:ENTRIES-1];
  reg     [    HOLD_W-1:0] held_head_reg;
  reg     [    HOLD_W-1:0] held_tail_reg;
  reg     [   LEVEL_W-1:0] held_count_reg;
  reg     [   LEVEL_W-1:0] skip_count_reg;
  reg     [RING_IDX_W-1:0] held_index;
  wire                     fetched_start;
  wire                     hold_push;
  wire                     skip_taken;
  wire                     hold_pop;
  wire                     hold_active;
  wire    [    HOLD_W-1:0] held_head_next;
  wire    [    HOLD_W-1:0] held_tail_next;
  integer                  held_slot;

  assign fetched_start = (HOLD_STARTS != 0) && last_beat &&
      ((beat_reg == 2'd0) ? rd_rsp_data[D_OCC_START_BIT] : words_reg[D_OCC_START_BIT]);
  assign hold_push = fetched_start && !setup_pulse && (stale_reg == {LEVEL_W{1'b0}});
  assign skip_taken = start_taken && (skip_count_reg != {LEVEL_W{1'b0}});
  assign hold_pop = start_taken && !skip_taken && !setup_pulse;
  assign held_head_next = ({1'b0, held_head_reg} + 1'b1 == HOLD_DEPTH[HOLD_W:0]) ?
      {HOLD_W{1'b0}} : held_head_reg + 1'b1;
  assign held_tail_next = ({1'b0, held_tail_reg} + 1'b1 == HOLD_DEPTH[HOLD_W:0]) ?
      {HOLD_W{1'b0}} : held_tail_reg + 1'b1;
  assign hold_active = (held_count_reg != {LEVEL_W{1'b0}});

  // Starts are taken in fetch order, so the next one was fetched before a
  // set-up while any such start is left
  assign start_stale = (skip_count_reg != {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      held_head_reg  <= {HOLD_W{1'b0}};
      held_tail_reg  <= {HOLD_W{1'b0}};
      held_count_reg <= {LEVEL_W{1'b0}};
      skip_count_reg <= {LEVEL_W{1'b0}};
    end else if (setup_pulse) begin
      held_head_reg <= {HOLD_W{1'b0}};
      held_tail_reg <= {HOLD_W{1'b0}};
      held_count_reg <= {LEVEL_W{1'b0}};
      skip_count_reg <= skip_count_reg + held_count_reg +
          {{(LEVEL_W - 1) {1'b0}}, fetched_start} - {{(LEVEL_W - 1) {1'b0}}, start_taken};
    end else begin
      if (hold_push) begin
        held_tail_reg <= held_tail_next;
      end
      if (hold_pop) begin
        held_head_reg <= held_head_next;
      end
      held_count_reg <= held_count_reg + {{(LEVEL_W - 1) {1'b0}}, hold_push} -
          {{(LEVEL_W - 1) {1'b0}}, hold_pop};
      skip_count_reg <= skip_count_reg + {{(LEVEL_W - 1) {1'b0}}, fetched_start && !hold_push} -
          {{(LEVEL_W - 1) {1'b0}}, skip_taken};
    end
  end

  always @(posedge clk) begin
    if (hold_push) begin
      held_reg[held_tail_reg] <= track_head[RING_IDX_W-1:0];
    end
  end

  // Read mux over the entries that exist
  always @(*) begin
    held_index = held_reg[0];
    for (held_slot = 1; held_slot < ENTRIES; held_slot = held_slot + 1) begin
      if (held_head_reg == held_slot[HOLD_W-1:0]) begin
        held_index = held_reg[held_slot];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rd_req_valid = req_valid_reg && !stop;
  assign rd_req_addr  = req_addr_reg;
  assign rd_req_bytes = DESC_BYTES[BYTES_W-1:0];
  assign rd_rsp_ready = !hold_valid_reg;
  assign rob_reserve  = issue;
  assign rob_cancel   = cancel;
  assign rob_accept   = last_beat;
  assign ci           = hold_active ? held_index : ci_reg;
  assign desc_valid   = hold_valid_reg;
  assign desc_words   = words_reg;
  assign desc_err     = err_reg;
  assign desc_entry   = entry_reg;
  assign desc_index   = index_reg;
  assign desc_visible = visible_reg;

endmodule

`default_nettype wire
