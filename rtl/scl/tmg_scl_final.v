// ---------------------------------------------------------------------------
// tmg_scl_final.v : best path, payload and final CRC recheck
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_final #(
    parameter integer PATHS  = 8,
    parameter integer PATH_W = 3,
    parameter integer PM_W   = 10,
    parameter integer RNTIS  = 4,
    parameter integer RNTI_W = 16,
    parameter integer INFO   = 164,
    parameter integer A_MAX  = 140,
    parameter integer K_W    = 11
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    go,
    input  wire                    abandon,
    input  wire [         K_W-1:0] k,
    input  wire                    scrambled,
    input  wire [RNTIS*RNTI_W-1:0] rnti,
    input  wire [       PATHS-1:0] slot_valid,
    input  wire [  PATHS*PM_W-1:0] slot_metric,
    input  wire [        PM_W-1:0] metric_offset,
    input  wire [ PATHS*RNTIS-1:0] slot_alive,
    output wire [      PATH_W-1:0] rd_path,
    input  wire [        INFO-1:0] rd_bits,
    input  wire [     A_MAX*8-1:0] inverse_payload,
    input  wire [        24*8-1:0] inverse_parity,
    output wire                    idle,
    output wire                    done,
    output wire                    found,
    output wire [             1:0] rnti_index,
    output wire [        PM_W-1:0] metric,
    output wire [       A_MAX-1:0] payload,
    output wire                    internal_error
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_PERMUTE = 3'd2;
  localparam [2:0] STATE_CHECK = 3'd3;
  localparam [2:0] STATE_WAIT = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;
  localparam [2:0] STATE_PICK = 3'd6;

  reg  [       2:0] state_reg;
  reg  [PATH_W-1:0] best_reg;
  reg  [  PM_W-1:0] metric_reg;
  reg  [  PM_W-1:0] restored_metric_reg;
  reg  [       1:0] rnti_index_reg;
  reg  [  INFO-1:0] bits_reg;
  reg  [ A_MAX-1:0] payload_reg;
  reg  [      23:0] parity_reg;
  reg               found_reg;
  reg               internal_error_reg;
  reg               pending_reg;
  wire              check_ready;
  wire              check_valid;
  wire              check_pass;
  wire              check_accept;

  // ===========================================================================
  // Smallest metric, lowest slot on a tie
  // ===========================================================================
  // A tree of pairwise choices, in which the upper slot wins only when it is
  // valid and the lower one is not, or when both are valid and the upper
  // metric is strictly smaller. A node is {valid, metric, slot}. The first
  // level is registered at go and the rest is chosen in the pick cycle.
  localparam integer NODE_W = 1 + PM_W + PATH_W;
  localparam integer LEAVES = 1 << PATH_W;
  localparam integer PAIRS = LEAVES / 2;

  wire    [(2*LEAVES-1)*NODE_W-1:0] node;
  wire    [       PAIRS*NODE_W-1:0] pair;
  reg     [       PAIRS*NODE_W-1:0] pair_reg;
  wire    [             PATH_W-1:0] best;
  wire    [               PM_W-1:0] best_metric;
  wire                              best_valid;
  reg     [              RNTIS-1:0] best_alive;
  reg     [                    1:0] lowest;
  integer                           slot;
  genvar leaf;

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      localparam [PATH_W-1:0] SLOT = leaf;
      if (leaf < PATHS) begin : g_slot
        assign node[(LEAVES-1+leaf)*NODE_W+:NODE_W] = {
          slot_valid[leaf], slot_metric[leaf*PM_W+:PM_W], SLOT
        };
      end else begin : g_empty
        assign node[(LEAVES-1+leaf)*NODE_W+:NODE_W] = {1'b0, {PM_W{1'b1}}, SLOT};
      end
    end
    for (leaf = 0; leaf < LEAVES - 1; leaf = leaf + 1) begin : g_pick
      wire [NODE_W-1:0] lower;
      wire [NODE_W-1:0] upper;
      wire              upper_wins;

      assign lower = node[(2*leaf+1)*NODE_W+:NODE_W];
      assign upper = node[(2*leaf+2)*NODE_W+:NODE_W];
      assign upper_wins = upper[NODE_W-1] &&
          (!lower[NODE_W-1] || (upper[PATH_W+:PM_W] < lower[PATH_W+:PM_W]));
      if (leaf >= PAIRS - 1) begin : g_first
        assign pair[(leaf-PAIRS+1)*NODE_W+:NODE_W] = upper_wins ? upper : lower;
        assign node[leaf*NODE_W+:NODE_W] = pair_reg[(leaf-PAIRS+1)*NODE_W+:NODE_W];
      end else begin : g_upper
        assign node[leaf*NODE_W+:NODE_W] = upper_wins ? upper : lower;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (go) begin
      pair_reg <= pair;
    end
  end

  assign best_valid  = node[NODE_W-1];
  assign best_metric = best_valid ? node[PATH_W+:PM_W] : {PM_W{1'b1}};
  assign best        = best_valid ? node[0+:PATH_W] : {PATH_W{1'b0}};

  always @(*) begin
    best_alive = slot_alive[best*RNTIS+:RNTIS];
    lowest     = 2'd0;
    for (slot = RNTIS - 1; slot >= 0; slot = slot - 1) begin
      if (best_alive[slot]) begin
        lowest = slot[1:0];
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || abandon) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (go) begin
            state_reg <= STATE_PICK;
          end
        end
        STATE_PICK:    state_reg <= best_valid ? STATE_READ : STATE_DONE;
        STATE_READ:    state_reg <= STATE_PERMUTE;
        STATE_PERMUTE: state_reg <= STATE_CHECK;
        STATE_CHECK: begin
          if (check_accept) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (check_valid) begin
            state_reg <= STATE_DONE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_PICK) begin
      best_reg       <= best;
      metric_reg     <= best_metric;
      rnti_index_reg <= scrambled ? lowest : 2'd0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_READ) begin
      bits_reg <= rd_bits;
    end
  end

  // Normalization offsets added back, one cycle after the choice
  wire [PM_W:0] restored_metric;

  assign restored_metric = {1'b0, metric_reg} + {1'b0, metric_offset};

  always @(posedge clk) begin
    if (state_reg == STATE_READ) begin
      restored_metric_reg <= restored_metric[PM_W] ? {PM_W{1'b1}} : restored_metric[PM_W-1:0];
    end
  end

  assign rd_path = best_reg;

  // ===========================================================================
  // Payload and parity bits in their own order
  // ===========================================================================
  wire [K_W-1:0] payload_length;
  wire [  255:0] padded;
  genvar position;

  assign padded = {{(256 - INFO) {1'b0}}, bits_reg};

  assign payload_length = k - 11'd24;

  // The source positions are registered in the read cycle, while the bits
  // are read. The table set select fans out to every position, and behind a
  // register it no longer leads the 256-way choice of the permute cycle. The
  // active set changes only at a job accept, so both cycles see the same set.
  reg [A_MAX*8-1:0] payload_source_reg;
  reg [   24*8-1:0] parity_source_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_READ) begin
      payload_source_reg <= inverse_payload;
      parity_source_reg  <= inverse_parity;
    end
  end

  generate
    for (position = 0; position < A_MAX; position = position + 1) begin : g_payload
      wire [7:0] source;
      assign source = payload_source_reg[position*8+:8];
      always @(posedge clk) begin
        if (state_reg == STATE_PERMUTE) begin
          payload_reg[position] <= (position < payload_length) && padded[source];
        end
      end
    end
    for (position = 0; position < 24; position = position + 1) begin : g_parity
      wire [7:0] source;
      assign source = parity_source_reg[position*8+:8];
      always @(posedge clk) begin
        if (state_reg == STATE_PERMUTE) begin
          parity_reg[position] <= padded[source];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Recheck with the matched RNTI
  // ===========================================================================
  // A check left running by an abandoned job still returns its result, so a
  // new check waits until that result has gone by.
  assign check_accept = (state_reg == STATE_CHECK) && check_ready && !pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (check_accept) begin
      pending_reg <= 1'b1;
    end else if (check_valid) begin
      pending_reg <= 1'b0;
    end
  end

  tmg_crc_check #(
      .PAYLOAD_W(A_MAX),
      .LENGTH_W (8),
      .LATENCY  (11)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (check_accept),
      .in_ready   (check_ready),
      .in_payload (payload_reg),
      .in_length  (payload_length[7:0]),
      .in_parity  (parity_reg),
      .in_rnti    (rnti[rnti_index_reg*RNTI_W+:RNTI_W]),
      .in_ones    (scrambled),
      .in_scramble(scrambled),
      .out_valid  (check_valid),
      .out_pass   (check_pass)
  );

  always @(posedge clk) begin
    if (go) begin
      found_reg          <= 1'b0;
      internal_error_reg <= 1'b0;
    end else if ((state_reg == STATE_WAIT) && check_valid) begin
      found_reg          <= check_pass;
      internal_error_reg <= !check_pass;
    end
  end

  assign idle           = (state_reg == STATE_IDLE) && !pending_reg;
  assign done           = (state_reg == STATE_DONE);
  assign found          = found_reg;
  assign rnti_index     = found_reg ? rnti_index_reg : 2'd0;
  assign metric         = found_reg ? restored_metric_reg : {PM_W{1'b0}};
  assign payload        = found_reg ? payload_reg : {A_MAX{1'b0}};
  assign internal_error = internal_error_reg;

endmodule

`default_nettype wire
