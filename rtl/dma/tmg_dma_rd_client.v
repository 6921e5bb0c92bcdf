// ---------------------------------------------------------------------------
// tmg_dma_rd_client.v : per-client read state and response queue
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma_rd_client #(
    parameter integer ADDR_WIDTH  = 40,
    parameter integer BUF_ADDR_W  = 7,
    parameter integer REGION_BASE = 0,
    parameter integer REGION_LOG2 = 4,
    parameter integer INFO_DEPTH  = 4,
    parameter integer OUT_DEPTH   = 4
) (
    input wire clk,
    input wire rst_n,

    // Client request
    input  wire                  req_valid,
    output wire                  req_ready,
    input  wire [ADDR_WIDTH-1:0] req_addr,
    input  wire [          13:0] req_bytes,

    // Withdrawal of requests not yet offered on AR
    input  wire                  stop,
    output wire [           1:0] withdrawn,

    // Burst offer to the read arbiter
    output wire                  burst_valid,
    input  wire                  burst_grant,
    output wire [ADDR_WIDTH-5:0] burst_addr,
    output wire [           3:0] burst_len_m1,

    // Buffer fill from the read data channel
    input  wire                  fill,
    output wire [BUF_ADDR_W-1:0] fill_addr,

    // Buffer drain operation
    output wire                  op_valid,
    input  wire                  op_grant,
    output wire                  op_read,
    output wire                  op_emit,
    output wire                  op_last,
    output wire [           3:0] op_offset,
    output wire [           3:0] op_last_byte,
    output wire [BUF_ADDR_W-1:0] op_addr,

    // Realigned beat
    input wire         push_valid,
    input wire [127:0] push_data,
    input wire         push_last,
    input wire [  1:0] push_err,

    // Client response
    output wire         rsp_valid,
    input  wire         rsp_ready,
    output wire [127:0] rsp_data,
    output wire         rsp_last,
    output wire [  1:0] rsp_err,

    output wire busy
);

  `include "tmg_defs.vh"

  localparam integer BEAT_ADDR_W = ADDR_WIDTH - 4;
  localparam integer BEATS_W = BYTES_W - 3;
  localparam integer REGION_BEATS = 1 << REGION_LOG2;
  localparam integer CREDIT_W = REGION_LOG2 + 1;
  localparam integer OUT_CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam integer INFO_W = BEATS_W + 9;
  localparam integer OUT_W = AXI_DATA_W + 3;
  localparam integer REGION_LAST = REGION_BEATS - 1;
  localparam [BUF_ADDR_W-1:0] BASE = REGION_BASE[BUF_ADDR_W-1:0];
  localparam [BUF_ADDR_W-1:0] MASK = REGION_LAST[BUF_ADDR_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_FULL = REGION_BEATS[CREDIT_W-1:0];
  localparam [OUT_CREDIT_W-1:0] OUT_CREDIT_FULL = OUT_DEPTH[OUT_CREDIT_W-1:0];

  // ===========================================================================
  // Request holding register
  // ===========================================================================
  reg                   hold_valid_reg;
  reg                   req_ready_reg;
  reg  [ADDR_WIDTH-1:0] hold_addr_reg;
  reg  [   BYTES_W-1:0] hold_bytes_reg;
  wire                  accept;
  wire                  start;
  wire                  hold_valid_next;
  wire                  split_load_ready;

  assign accept = req_valid && req_ready_reg && !stop;
  assign start = hold_valid_reg && split_load_ready && !stop;
  assign hold_valid_next = accept || (hold_valid_reg && !start && !stop);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      req_ready_reg  <= 1'b0;
    end else begin
      hold_valid_reg <= hold_valid_next;
      req_ready_reg  <= !hold_valid_next;
    end
  end

  // Reset, because the request's length reaches the scheduler's decisions
  // through the burst count.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_addr_reg  <= {ADDR_WIDTH{1'b0}};
      hold_bytes_reg <= {BYTES_W{1'b0}};
    end else if (accept) begin
      hold_addr_reg  <= req_addr;
      hold_bytes_reg <= req_bytes;
    end
  end

  assign req_ready = req_ready_reg && !stop;

  // ===========================================================================
  // Request geometry
  // ===========================================================================
  wire [        3:0] hold_offset;
  wire [        3:0] hold_last_byte;
  wire [BEATS_W-1:0] axi_beats;
  wire [        3:0] span_fraction_unused;
  wire               hold_flush;

  assign hold_offset = hold_addr_reg[3:0];
  assign hold_last_byte = hold_bytes_reg[3:0] - 4'd1;
  assign {axi_beats, span_fraction_unused} = {1'b0, hold_bytes_reg} +
      {{(BYTES_W - 3) {1'b0}}, hold_offset} + 15;

  // An unaligned request whose last byte still sits in its last bus beat
  // needs one drain step without a buffer read to emit its final beat.
  assign hold_flush = (hold_offset != 4'd0) && (hold_offset <= ~hold_last_byte);

  // ===========================================================================
  // Burst splitter and buffer credits
  // ===========================================================================
  // The drain side learns of a request with its first burst grant, so a
  // request withdrawn before that leaves nothing behind.
  reg  [CREDIT_W-1:0] credit_reg;
  reg  [CREDIT_W-1:0] credit_next;
  reg                 first_reg;
  reg  [  INFO_W-1:0] info_pending_reg;
  reg  [         1:0] withdrawn_reg;
  wire                split_valid;
  wire [         4:0] split_len;
  wire                split_last_unused;
  wire                split_active;
  wire                split_drop;
  wire                hold_drop;
  wire                enough_room;
  wire                release_slot;
  wire                info_s_ready;
  wire                info_push;

  assign hold_drop  = stop && hold_valid_reg;
  assign split_drop = stop && split_active && first_reg;

  tmg_dma_split #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_split (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_valid  (hold_valid_reg && !stop),
      .load_ready  (split_load_ready),
      .load_addr   (hold_addr_reg[ADDR_WIDTH-1:4]),
      .load_beats  (axi_beats),
      .drop        (split_drop),
      .burst_valid (split_valid),
      .burst_ready (burst_grant),
      .burst_addr  (burst_addr),
      .burst_len   (split_len),
      .burst_len_m1(burst_len_m1),
      .burst_last  (split_last_unused),
      .active      (split_active)
  );

  // A burst is offered only when its whole length fits in the region.
  assign enough_room  = (credit_reg >= {{(CREDIT_W - 5) {1'b0}}, split_len});
  assign burst_valid  = split_valid && enough_room && (!first_reg || info_s_ready) && !stop;
  assign release_slot = op_grant && op_read;
  assign info_push    = burst_grant && first_reg;

  always @(*) begin
    credit_next = credit_reg;
    if (burst_grant) begin
      credit_next = credit_next - {{(CREDIT_W - 5) {1'b0}}, split_len};
    end
    if (release_slot) begin
      credit_next = credit_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= CREDIT_FULL;
      first_reg     <= 1'b0;
      withdrawn_reg <= 2'd0;
    end else begin
      credit_reg    <= credit_next;
      withdrawn_reg <= {1'b0, hold_drop} + {1'b0, split_drop};
      if (start) begin
        first_reg <= 1'b1;
      end else if (burst_grant || split_drop) begin
        first_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      info_pending_reg <= {axi_beats, hold_offset, hold_last_byte, hold_flush};
    end
  end

  assign withdrawn = withdrawn_reg;

  // ===========================================================================
  // Request queue for the drain side
  // ===========================================================================
  wire                            info_m_valid;
  wire                            info_m_ready;
  wire [              INFO_W-1:0] info_m_data;
  wire [             BEATS_W-1:0] info_axi_beats;
  wire [                     3:0] info_offset;
  wire [                     3:0] info_last_byte;
  wire                            info_flush;
  wire                            info_full_unused;
  wire                            info_empty_unused;
  wire [$clog2(INFO_DEPTH+1)-1:0] info_level_unused;

  tmg_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(info_push),
      .s_ready(info_s_ready),
      .s_data (info_pending_reg),
      .m_valid(info_m_valid),
      .m_ready(info_m_ready),
      .m_data (info_m_data),
      .full   (info_full_unused),
      .empty  (info_empty_unused),
      .level  (info_level_unused)
  );

  assign {info_axi_beats, info_offset, info_last_byte, info_flush} = info_m_data;

  // ===========================================================================
  // Buffer pointers
  // ===========================================================================
  reg [BUF_ADDR_W-1:0] write_pointer_reg;
  reg [BUF_ADDR_W-1:0] read_pointer_reg;
  reg [  CREDIT_W-1:0] stored_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= BASE;
      read_pointer_reg  <= BASE;
      stored_reg        <= {CREDIT_W{1'b0}};
    end else begin
      if (fill) begin
        write_pointer_reg <= BASE | ((write_pointer_reg + 1'b1) & MASK);
      end
      if (release_slot) begin
        read_pointer_reg <= BASE | ((read_pointer_reg + 1'b1) & MASK);
      end
      if (fill && !release_slot) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (release_slot && !fill) begin
        stored_reg <= stored_reg - 1'b1;
      end
    end
  end

  assign fill_addr = write_pointer_reg;

  // ===========================================================================
  // Drain sequencer
  // ===========================================================================
  // An unaligned request first reads one beat into the realigner (prime),
  // then emits one beat per read, and ends with a flush when needed.
  reg                     seq_active_reg;
  reg  [     BEATS_W-1:0] reads_left_reg;
  reg                     primed_reg;
  reg                     flush_reg;
  reg  [             3:0] offset_reg;
  reg  [             3:0] last_byte_reg;
  reg  [OUT_CREDIT_W-1:0] out_credit_reg;
  wire                    seq_load;
  wire                    need_read;
  wire                    one_read_left;
  wire                    rsp_taken;

  // The next request is loaded in the cycle that grants the last step of
  // the current one, so back-to-back requests leave no idle drain cycle.
  assign seq_load = info_m_valid && (!seq_active_reg || (op_grant && op_last));
  assign info_m_ready = seq_load;
  assign need_read = (reads_left_reg != {BEATS_W{1'b0}});
  assign one_read_left = (reads_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});

  assign op_read = need_read;
  assign op_emit = !need_read || primed_reg;
  assign op_last = need_read ? (one_read_left && primed_reg && !flush_reg) : 1'b1;
  assign op_valid = seq_active_reg && (!need_read || (stored_reg != {CREDIT_W{1'b0}})) &&
      (!op_emit || (out_credit_reg != {OUT_CREDIT_W{1'b0}}));
  assign op_offset = offset_reg;
  assign op_last_byte = last_byte_reg;
  assign op_addr = read_pointer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg <= 1'b0;
      reads_left_reg <= {BEATS_W{1'b0}};
      primed_reg     <= 1'b0;
      flush_reg      <= 1'b0;
    end else if (seq_load) begin
      seq_active_reg <= 1'b1;
      reads_left_reg <= info_axi_beats;
      primed_reg     <= (info_offset == 4'd0);
      flush_reg      <= info_flush;
    end else if (op_grant) begin
      if (need_read) begin
        reads_left_reg <= reads_left_reg - 1'b1;
        primed_reg     <= 1'b1;
      end else begin
        flush_reg <= 1'b0;
      end
      if (op_last) begin
        seq_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_load) begin
      offset_reg    <= info_offset;
      last_byte_reg <= info_last_byte;
    end
  end

  // ===========================================================================
  // Response queue
  // ===========================================================================
  wire [       OUT_W-1:0] out_m_data;
  wire                    out_s_ready_unused;
  wire                    out_full_unused;
  wire                    out_empty_unused;
  wire [OUT_CREDIT_W-1:0] out_level_unused;

  tmg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(out_s_ready_unused),
      .s_data ({push_data, push_last, push_err}),
      .m_valid(rsp_valid),
      .m_ready(rsp_ready),
      .m_data (out_m_data),
      .full   (out_full_unused),
      .empty  (out_empty_unused),
      .level  (out_level_unused)
  );

  assign {rsp_data, rsp_last, rsp_err} = out_m_data;
  assign rsp_taken = rsp_valid && rsp_ready;

  // Queue space is reserved when an emitting step is granted, so a beat in
  // the realigner always finds room.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_credit_reg <= OUT_CREDIT_FULL;
    end else if ((op_grant && op_emit) && !rsp_taken) begin
      out_credit_reg <= out_credit_reg - 1'b1;
    end else if (rsp_taken && !(op_grant && op_emit)) begin
      out_credit_reg <= out_credit_reg + 1'b1;
    end
  end

  assign busy = hold_valid_reg || split_active || info_m_valid || seq_active_reg ||
      (credit_reg != CREDIT_FULL) || (out_credit_reg != OUT_CREDIT_FULL);

endmodule

`default_nettype wire
