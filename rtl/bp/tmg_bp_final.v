// ---------------------------------------------------------------------------
// tmg_bp_final.v : payload de-interleave and final CRC check
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_final (
    clk,
    rst_n,
    go,
    abandon,
    k,
    scrambled,
    rnti,
    rnti_index,
    bits,
    tag_rd_group,
    tag_rd_data,
    idle,
    done,
    found,
    payload
);

  `include "tmg_defs.vh"

  localparam integer ENTRY_TAG_W = 9;
  localparam integer GROUP_W = 6;
  localparam integer PADDED = 4 * ((INFO_MAX + 3) / 4);

  input wire clk;
  input wire rst_n;
  input wire go;
  input wire abandon;
  input wire [K_W-1:0] k;
  input wire scrambled;
  input wire [RNTI_MAX*RNTI_W-1:0] rnti;
  input wire [1:0] rnti_index;
  // info bits in decoding order, taken with go
  input wire [INFO_MAX-1:0] bits;
  // tags of the active tables, four entries a group
  output wire [GROUP_W-1:0] tag_rd_group;
  input wire [TBL_LANES*ENTRY_TAG_W-1:0] tag_rd_data;
  output wire idle;
  output wire done;
  output wire found;
  output wire [A_MAX-1:0] payload;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_READ = 3'd1;
  localparam [2:0] STATE_LAST = 3'd2;
  localparam [2:0] STATE_CHECK = 3'd3;
  localparam [2:0] STATE_WAIT = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;

  reg  [                      2:0] state_reg;
  reg  [              GROUP_W-1:0] group_reg;
  reg  [               PADDED-1:0] bits_reg;
  reg                              write_reg;
  reg  [                      3:0] write_bits_reg;
  reg  [                      3:0] write_live_reg;
  reg  [TBL_LANES*ENTRY_TAG_W-1:0] write_tag_reg;
  reg  [                A_MAX-1:0] payload_reg;
  reg  [              CRC24_W-1:0] parity_reg;
  reg  [                      1:0] rnti_index_reg;
  reg                              found_reg;
  reg                              pending_reg;
  wire [                  K_W-1:0] payload_length;
  wire [                  K_W-1:0] last_entry;
  wire [              GROUP_W-1:0] last_group;
  wire                             check_ready;
  wire                             check_valid;
  wire                             check_pass;
  wire                             check_accept;

  assign payload_length = k - CRC24_W[K_W-1:0];
  assign last_entry = k - 1'b1;
  assign last_group = last_entry[GROUP_W+1:2];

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
            state_reg <= STATE_READ;
          end
        end
        STATE_READ: begin
          if (group_reg == last_group) begin
            state_reg <= STATE_LAST;
          end
        end
        STATE_LAST: state_reg <= STATE_CHECK;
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
        STATE_DONE: state_reg <= STATE_IDLE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Tag reads, four entries a cycle
  // ===========================================================================
  integer lane;

  assign tag_rd_group = group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= (state_reg == STATE_READ) && !abandon;
    end
  end

  always @(posedge clk) begin
    if (go && (state_reg == STATE_IDLE)) begin
      group_reg      <= {GROUP_W{1'b0}};
      bits_reg       <= {{(PADDED - INFO_MAX) {1'b0}}, bits};
      rnti_index_reg <= rnti_index;
    end else if (state_reg == STATE_READ) begin
      group_reg <= group_reg + 1'b1;
      bits_reg  <= bits_reg >> TBL_LANES;
    end
    if (state_reg == STATE_READ) begin
      write_bits_reg <= bits_reg[TBL_LANES-1:0];
      write_tag_reg  <= tag_rd_data;
      for (lane = 0; lane < TBL_LANES; lane = lane + 1) begin
        write_live_reg[lane] <=
            ({{(K_W - GROUP_W - 2) {1'b0}}, group_reg, lane[1:0]} <= last_entry);
      end
    end
  end

  // ===========================================================================
  // Payload and parity bits in their own order
  // ===========================================================================
  genvar position;
  genvar write_lane;

  generate
    for (position = 0; position < A_MAX; position = position + 1) begin : g_payload
      wire [TBL_LANES-1:0] hit;
      for (write_lane = 0; write_lane < TBL_LANES; write_lane = write_lane + 1) begin : g_lane
        wire [ENTRY_TAG_W-1:0] tag;
        assign tag = write_tag_reg[write_lane*ENTRY_TAG_W+:ENTRY_TAG_W];
        assign hit[write_lane] = write_live_reg[write_lane] && !tag[ENTRY_TAG_W-1] &&
            (tag[7:0] == position) && (position < payload_length);
      end
      always @(posedge clk) begin
        if (go && (state_reg == STATE_IDLE)) begin
          payload_reg[position] <= 1'b0;
        end else if (write_reg && (|hit)) begin
          payload_reg[position] <= |(hit & write_bits_reg);
        end
      end
    end
    for (position = 0; position < CRC24_W; position = position + 1) begin : g_parity
      wire [TBL_LANES-1:0] hit;
      for (write_lane = 0; write_lane < TBL_LANES; write_lane = write_lane + 1) begin : g_lane
        wire [ENTRY_TAG_W-1:0] tag;
        assign tag = write_tag_reg[write_lane*ENTRY_TAG_W+:ENTRY_TAG_W];
        assign hit[write_lane] = write_live_reg[write_lane] && tag[ENTRY_TAG_W-1] &&
            (tag[7:0] == position);
      end
      always @(posedge clk) begin
        if (go && (state_reg == STATE_IDLE)) begin
          parity_reg[position] <= 1'b0;
        end else if (write_reg && (|hit)) begin
          parity_reg[position] <= |(hit & write_bits_reg);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Check with the matched RNTI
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
      .LATENCY  (CRC_CHECK_LATENCY)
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
    if (go && (state_reg == STATE_IDLE)) begin
      found_reg <= 1'b0;
    end else if ((state_reg == STATE_WAIT) && check_valid) begin
      found_reg <= check_pass;
    end
  end

  assign idle    = (state_reg == STATE_IDLE) && !pending_reg;
  assign done    = (state_reg == STATE_DONE);
  assign found   = found_reg;
  assign payload = found_reg ? payload_reg : {A_MAX{1'b0}};

endmodule

`default_nettype wire
