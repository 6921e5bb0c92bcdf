// ---------------------------------------------------------------------------
// tmg_cmd_rob.v : reorder buffer of one descriptor ring
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_rob (
    clk,
    rst_n,
    reserve,
    cancel,
    free,
    empty,
    accept,
    accept_entry,
    busy,
    dispatch,
    dispatch_entry,
    dispatch_wait,
    dispatch_tag,
    dispatch_status,
    abort_pulse,
    release_valid,
    release_entry,
    release_abort,
    resend_valid,
    resend_entry,
    result_valid,
    result_entry,
    result_data,
    head_valid,
    head_index,
    head_seq,
    head_tag,
    head_status,
    head_use_result,
    head_result,
    retire
);

  `include "tmg_defs.vh"

  parameter integer DEPTH = ROB_HP_DEPTH;

  localparam integer ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = ENTRY_W + 1;
  localparam integer RESULT_DATA_W = RESULT_W - Q_STATUS_LSB;
  localparam integer META_W = TAG_W + R_STATUS_W;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Reservation at fetch issue, acceptance when the descriptor is read
  input wire reserve;
  input wire [1:0] cancel;
  output wire free;
  output wire empty;
  input wire accept;
  output wire [ROB_W-1:0] accept_entry;
  output wire busy;

  // Checked descriptor
  input wire dispatch;
  input wire [ROB_W-1:0] dispatch_entry;
  input wire dispatch_wait;
  input wire [TAG_W-1:0] dispatch_tag;
  input wire [R_STATUS_W-1:0] dispatch_status;
  input wire abort_pulse;

  // Entries that leave the waiting state without a result, and entries that
  // wait again
  input wire release_valid;
  input wire [ENTRY_W-1:0] release_entry;
  input wire release_abort;
  input wire resend_valid;
  input wire [ENTRY_W-1:0] resend_entry;

  // Job result
  input wire result_valid;
  input wire [ROB_W-1:0] result_entry;
  input wire [RESULT_DATA_W-1:0] result_data;

  // Oldest entry, for the completion writer
  output wire head_valid;
  output wire [ENTRY_W-1:0] head_index;
  output wire [SEQ_W-1:0] head_seq;
  output wire [TAG_W-1:0] head_tag;
  output wire [R_STATUS_W-1:0] head_status;
  output wire head_use_result;
  output wire [RESULT_DATA_W-1:0] head_result;
  input wire retire;

  // ===========================================================================
  // Counts
  // ===========================================================================
  // Entries are taken in fetch order, so the entry of a descriptor is its
  // sequence number modulo DEPTH.
  reg  [COUNT_W-1:0] reserve_count_reg;
  reg  [  SEQ_W-1:0] accept_count_reg;
  reg  [  SEQ_W-1:0] retire_count_reg;
  wire [COUNT_W-1:0] occupancy;
  wire [ENTRY_W-1:0] head_entry;
  wire [COUNT_W-1:0] cancel_count;

  assign cancel_count = {{(COUNT_W - 1) {1'b0}}, cancel[0]} +
      ({{(COUNT_W - 1) {1'b0}}, cancel[1]} << 1);

  assign occupancy  = reserve_count_reg - retire_count_reg[COUNT_W-1:0];
  assign head_entry = retire_count_reg[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_count_reg <= {COUNT_W{1'b0}};
      accept_count_reg  <= {SEQ_W{1'b0}};
      retire_count_reg  <= {SEQ_W{1'b0}};
    end else begin
      // Reservations of withdrawn reads are the newest and are given back
      reserve_count_reg <= reserve_count_reg + {{(COUNT_W - 1) {1'b0}}, reserve} - cancel_count;
      if (accept) begin
        accept_count_reg <= accept_count_reg + 1'b1;
      end
      if (retire) begin
        retire_count_reg <= retire_count_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================
  // An entry waits from dispatch to a job until its result returns. An
  // abort marks the waiting entries, and their results are dropped when they
  // arrive. No job is dispatched in the cycle of an abort request, because
  // the command processor completes it locally as aborted.
  reg     [  DEPTH-1:0] dispatched_reg;
  reg     [  DEPTH-1:0] waiting_reg;
  reg     [  DEPTH-1:0] aborted_reg;
  reg     [  DEPTH-1:0] local_reg;
  wire    [ENTRY_W-1:0] dispatch_index;
  wire    [ENTRY_W-1:0] result_index;
  wire                  unused_entries;
  integer               entry;

  assign dispatch_index = dispatch_entry[ENTRY_W-1:0];
  assign result_index   = result_entry[ENTRY_W-1:0];
  assign unused_entries = ^{dispatch_entry, result_entry};

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg <= {DEPTH{1'b0}};
      waiting_reg    <= {DEPTH{1'b0}};
      aborted_reg    <= {DEPTH{1'b0}};
      local_reg      <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (retire && head_entry == entry[ENTRY_W-1:0]) begin
          dispatched_reg[entry] <= 1'b0;
          aborted_reg[entry]    <= 1'b0;
          local_reg[entry]      <= 1'b0;
        end
        if (dispatch && dispatch_index == entry[ENTRY_W-1:0]) begin
          dispatched_reg[entry] <= 1'b1;
          waiting_reg[entry]    <= dispatch_wait;
          local_reg[entry]      <= !dispatch_wait;
        end
        if (result_valid && result_index == entry[ENTRY_W-1:0]) begin
          waiting_reg[entry] <= 1'b0;
        end else if (abort_pulse && waiting_reg[entry]) begin
          aborted_reg[entry] <= 1'b1;
        end
        if (release_valid && release_entry == entry[ENTRY_W-1:0]) begin
          waiting_reg[entry] <= 1'b0;
          if (release_abort) begin
            aborted_reg[entry] <= 1'b1;
          end
        end
        if (resend_valid && resend_entry == entry[ENTRY_W-1:0]) begin
          waiting_reg[entry] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Both arrays are read at the head every cycle. The head is offered only
  // when its flags show it complete, one cycle after the last write, so the
  // registered read holds that write by the time the writer takes it.
  wire [       META_W-1:0] meta_rdata;
  wire [RESULT_DATA_W-1:0] result_rdata;

  tmg_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (META_W),
      .ADDR_W(ENTRY_W)
  ) u_meta (
      .clk  (clk),
      .re   (1'b1),
      .raddr(head_entry),
      .rdata(meta_rdata),
      .we   (dispatch),
      .waddr(dispatch_index),
      .wdata({dispatch_tag, dispatch_status})
  );

  tmg_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (RESULT_DATA_W),
      .ADDR_W(ENTRY_W)
  ) u_result (
      .clk  (clk),
      .re   (1'b1),
      .raddr(head_entry),
      .rdata(result_rdata),
      .we   (result_valid),
      .waddr(result_index),
      .wdata(result_data)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  wire head_aborted;
  wire head_local;

  assign head_aborted = aborted_reg[head_entry];
  assign head_local = local_reg[head_entry];

  assign free = (occupancy != COUNT_FULL);
  assign empty = (occupancy == {COUNT_W{1'b0}});
  assign busy = (accept_count_reg != retire_count_reg);
  assign accept_entry = {{(ROB_W - ENTRY_W) {1'b0}}, accept_count_reg[ENTRY_W-1:0]};
  assign head_valid = dispatched_reg[head_entry] && !waiting_reg[head_entry];
  assign head_index = head_entry;
  assign head_seq = retire_count_reg;
  assign head_tag = meta_rdata[META_W-1:R_STATUS_W];
  assign head_status     = head_aborted ? ST_ABORTED :
                           head_local ? meta_rdata[R_STATUS_W-1:0] :
                           result_rdata[R_STATUS_W-1:0];
  assign head_use_result = !head_aborted && !head_local;
  assign head_result = result_rdata;

endmodule

`default_nettype wire
