// ---------------------------------------------------------------------------
// tmg_bsched_queue.v : slot age order, queue heads and commit priority
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bsched_queue (
    clk,
    rst_n,
    alloc_pulse,
    alloc_one_hot,
    dispatch_ready,
    dispatch_oldest,
    enter_one_hot,
    age_order,
    hp_ready,
    np_ready,
    commit_choice,
    commit_fire,
    bp_hp_ready,
    bp_np_ready,
    bp_commit_choice,
    bp_commit_fire
);

  `include "tmg_defs.vh"

  localparam integer SKIP_W = 4;
  localparam [SKIP_W-1:0] SKIP_LIMIT = 4'd8;

  input wire clk;
  input wire rst_n;

  // Slots
  input wire alloc_pulse;
  input wire [SLOTS-1:0] alloc_one_hot;
  input wire [SLOTS-1:0] dispatch_ready;
  output reg [SLOTS-1:0] dispatch_oldest;
  input wire [SLOTS-1:0] enter_one_hot;
  output wire [SLOTS*SLOTS-1:0] age_order;

  // SCL queues, one commit a cycle to either engine
  input wire [SLOTS-1:0] hp_ready;
  input wire [SLOTS-1:0] np_ready;
  output wire [SLOTS-1:0] commit_choice;
  input wire commit_fire;

  // BP queues
  input wire [SLOTS-1:0] bp_hp_ready;
  input wire [SLOTS-1:0] bp_np_ready;
  output wire [SLOTS-1:0] bp_commit_choice;
  input wire bp_commit_fire;

  integer                   slot;
  reg     [      SLOTS-1:0] hp_head;
  reg     [      SLOTS-1:0] np_head;
  reg     [      SLOTS-1:0] bp_hp_head;
  reg     [      SLOTS-1:0] bp_np_head;
  wire                      commit_np;
  wire                      bp_commit_np;

  // ===========================================================================
  // Age order
  // ===========================================================================
  // older_reg[i][j] is set when slot i was allocated before slot j. The oldest
  // member of a set is the one with no older member, so the engine queues of
  // each ring and the dispatch order are kept without moving entries.
  reg     [      SLOTS-1:0] older_reg    [0:SLOTS-1];
  reg     [SLOTS*SLOTS-1:0] older_flat;

  function automatic [SLOTS-1:0] oldest;
    input [SLOTS-1:0] members;
    input [SLOTS*SLOTS-1:0] age_flat;
    integer row;
    integer column;
    reg blocked;
    begin
      for (column = 0; column < SLOTS; column = column + 1) begin
        blocked = 1'b0;
        for (row = 0; row < SLOTS; row = row + 1) begin
          if ((row != column) && members[row] && age_flat[row*SLOTS+column]) begin
            blocked = 1'b1;
          end
        end
        oldest[column] = members[column] && !blocked;
      end
    end
  endfunction

  function automatic [SLOT_W-1:0] encode;
    input [SLOTS-1:0] one_hot;
    integer bit_index;
    begin
      encode = {SLOT_W{1'b0}};
      for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) begin
          encode = encode | bit_index[SLOT_W-1:0];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        older_reg[slot] <= {SLOTS{1'b0}};
      end
    end else if (alloc_pulse) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (alloc_one_hot[slot]) begin
          older_reg[slot] <= {SLOTS{1'b0}};
        end else begin
          older_reg[slot] <= older_reg[slot] | alloc_one_hot;
        end
      end
    end
  end

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      older_flat[slot*SLOTS+:SLOTS] = older_reg[slot];
    end
    dispatch_oldest = oldest(dispatch_ready, older_flat);
    hp_head = oldest(hp_ready, older_flat);
    np_head = oldest(np_ready, older_flat);
    bp_hp_head = oldest(bp_hp_ready, older_flat);
    bp_np_head = oldest(bp_np_ready, older_flat);
  end

  assign age_order = older_flat;

  // ===========================================================================
  // Commit priority
  // ===========================================================================
  // High-priority jobs are committed first, but a normal job at the head of
  // its queue is committed once 8 high-priority commits have passed it. It
  // counts the high-priority commits of its engine that pass it while it is
  // the head, from the time it enters the queue. The SCL commits of both SCL
  // engines count together. A slot is in one queue at a time, so one counter
  // serves BP and SCL.
  reg  [SKIP_W-1:0] passes_reg   [0:SLOTS-1];
  wire [SKIP_W-1:0] np_passes;
  wire [SKIP_W-1:0] bp_np_passes;

  assign np_passes = passes_reg[encode(np_head)];
  assign commit_np = (np_head != {SLOTS{1'b0}})
                  && ((hp_head == {SLOTS{1'b0}}) || (np_passes >= SKIP_LIMIT));
  assign commit_choice = commit_np ? np_head : hp_head;

  assign bp_np_passes = passes_reg[encode(bp_np_head)];
  assign bp_commit_np = (bp_np_head != {SLOTS{1'b0}})
                     && ((bp_hp_head == {SLOTS{1'b0}}) || (bp_np_passes >= SKIP_LIMIT));
  assign bp_commit_choice = bp_commit_np ? bp_np_head : bp_hp_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        passes_reg[slot] <= {SKIP_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (enter_one_hot[slot]) begin
          passes_reg[slot] <= {SKIP_W{1'b0}};
        end else if (((commit_fire && !commit_np && np_head[slot])
                      || (bp_commit_fire && !bp_commit_np && bp_np_head[slot]))
                     && (passes_reg[slot] < SKIP_LIMIT)) begin
          passes_reg[slot] <= passes_reg[slot] + 1'b1;
        end
      end
    end
  end

endmodule

`default_nettype wire
