// ---------------------------------------------------------------------------
// tmg_dma_rd.v : read arbiter, read buffer and realigner
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma_rd #(
    parameter integer ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Read clients
    input  wire [             3:0] rd_req_valid,
    output wire [             3:0] rd_req_ready,
    input  wire [4*ADDR_WIDTH-1:0] rd_req_addr,
    input  wire [        4*14-1:0] rd_req_bytes,
    input  wire [             3:0] rd_stop,
    output wire [         4*2-1:0] rd_withdrawn,
    output wire [             3:0] rd_rsp_valid,
    input  wire [             3:0] rd_rsp_ready,
    output wire [       4*128-1:0] rd_rsp_data,
    output wire [             3:0] rd_rsp_last,
    output wire [         4*2-1:0] rd_rsp_err,

    // AXI read address
    output wire [           3:0] m_axi_arid,
    output wire [ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arlock,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    output wire [           3:0] m_axi_arqos,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,

    // AXI read data
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire busy
);

  `include "tmg_defs.vh"

  localparam integer BEAT_ADDR_W = ADDR_WIDTH - 4;
  localparam integer BUF_BEATS = 128;
  localparam integer BUF_ADDR_W = 7;
  localparam integer ISSUE_W = 6;
  localparam integer INFO_DEPTH = 4;
  localparam integer OUT_DEPTH = 4;

  // Buffer regions, client 0 in the lowest field
  localparam [4*32-1:0] REGION_BASES = {32'd112, 32'd96, 32'd0, 32'd64};
  localparam [4*32-1:0] REGION_LOG2S = {32'd4, 32'd4, 32'd6, 32'd5};

  // Clients whose requests can be withdrawn
  localparam [3:0] STOP_CLIENTS = (4'b0001 << RD_CLIENT_HP_DESC) |
      (4'b0001 << RD_CLIENT_NP_DESC);

  // ===========================================================================
  // Clients
  // ===========================================================================
  wire [              3:0] burst_valid;
  wire [              3:0] burst_grant;
  wire [4*BEAT_ADDR_W-1:0] burst_addr;
  wire [          4*4-1:0] burst_len_m1;
  wire [              3:0] fill;
  wire [ 4*BUF_ADDR_W-1:0] fill_addr;
  wire [              3:0] op_valid;
  wire [              3:0] op_grant;
  wire [              3:0] op_read;
  wire [              3:0] op_emit;
  wire [              3:0] op_last;
  wire [          4*4-1:0] op_offset;
  wire [          4*4-1:0] op_last_byte;
  wire [ 4*BUF_ADDR_W-1:0] op_addr;
  wire [              3:0] push_valid;
  wire [   AXI_DATA_W-1:0] push_data;
  wire                     push_last;
  wire [              1:0] push_err;
  wire [              3:0] client_busy;

  genvar client;
  generate
    for (client = 0; client < RD_CLIENTS; client = client + 1) begin : g_client
      tmg_dma_rd_client #(
          .ADDR_WIDTH (ADDR_WIDTH),
          .BUF_ADDR_W (BUF_ADDR_W),
          .REGION_BASE(REGION_BASES[client*32+:32]),
          .REGION_LOG2(REGION_LOG2S[client*32+:32]),
          .INFO_DEPTH (INFO_DEPTH),
          .OUT_DEPTH  (OUT_DEPTH)
      ) u_client (
          .clk         (clk),
          .rst_n       (rst_n),
          .req_valid   (rd_req_valid[client]),
          .req_ready   (rd_req_ready[client]),
          .req_addr    (rd_req_addr[client*ADDR_WIDTH+:ADDR_WIDTH]),
          .req_bytes   (rd_req_bytes[client*BYTES_W+:BYTES_W]),
          .stop        (rd_stop[client] && STOP_CLIENTS[client]),
          .withdrawn   (rd_withdrawn[client*2+:2]),
          .burst_valid (burst_valid[client]),
          .burst_grant (burst_grant[client]),
          .burst_addr  (burst_addr[client*BEAT_ADDR_W+:BEAT_ADDR_W]),
          .burst_len_m1(burst_len_m1[client*4+:4]),
          .fill        (fill[client]),
          .fill_addr   (fill_addr[client*BUF_ADDR_W+:BUF_ADDR_W]),
          .op_valid    (op_valid[client]),
          .op_grant    (op_grant[client]),
          .op_read     (op_read[client]),
          .op_emit     (op_emit[client]),
          .op_last     (op_last[client]),
          .op_offset   (op_offset[client*4+:4]),
          .op_last_byte(op_last_byte[client*4+:4]),
          .op_addr     (op_addr[client*BUF_ADDR_W+:BUF_ADDR_W]),
          .push_valid  (push_valid[client]),
          .push_data   (push_data),
          .push_last   (push_last),
          .push_err    (push_err),
          .rsp_valid   (rd_rsp_valid[client]),
          .rsp_ready   (rd_rsp_ready[client]),
          .rsp_data    (rd_rsp_data[client*AXI_DATA_W+:AXI_DATA_W]),
          .rsp_last    (rd_rsp_last[client]),
          .rsp_err     (rd_rsp_err[client*2+:2]),
          .busy        (client_busy[client])
      );
    end
  endgenerate

  // ===========================================================================
  // Read address arbiter
  // ===========================================================================
  reg     [            1:0] ar_client;
  reg                       ar_any;
  wire                      ar_issue;
  wire                      ar_slice_ready;
  wire                      tag_s_ready;
  wire    [BEAT_ADDR_W-1:0] ar_beat_addr;
  wire    [            3:0] ar_len_m1;
  wire    [BEAT_ADDR_W-1:0] grant_addr;
  wire    [            3:0] grant_len_m1;
  integer                   index;

  // Fixed priority, client 0 first
  always @(*) begin
    ar_any    = 1'b0;
    ar_client = 2'd0;
    for (index = RD_CLIENTS - 1; index >= 0; index = index - 1) begin
      if (burst_valid[index]) begin
        ar_any    = 1'b1;
        ar_client = index[1:0];
      end
    end
  end

  // A burst that can be withdrawn is granted only into an empty AR register,
  // so it is offered in the next cycle and never waits unoffered in the
  // slice, where it could not be taken back.
  assign ar_issue = ar_any && ar_slice_ready && tag_s_ready &&
      (!STOP_CLIENTS[ar_client] || !m_axi_arvalid);
  assign burst_grant = {4{ar_issue}} & (4'b0001 << ar_client);
  assign grant_addr = burst_addr[ar_client*BEAT_ADDR_W+:BEAT_ADDR_W];
  assign grant_len_m1 = burst_len_m1[ar_client*4+:4];

  tmg_dma_slice #(
      .WIDTH(BEAT_ADDR_W + 4)
  ) u_ar_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_issue),
      .s_ready(ar_slice_ready),
      .s_data ({grant_addr, grant_len_m1}),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data ({ar_beat_addr, ar_len_m1})
  );

  assign m_axi_arid    = {AXI_ID_W{1'b0}};
  assign m_axi_araddr  = {ar_beat_addr, 4'b0000};
  assign m_axi_arlen   = {4'b0000, ar_len_m1};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // ===========================================================================
  // Issued bursts in order
  // ===========================================================================
  // One read ID is used, so data returns in issue order and this queue names
  // the client of every beat. Its depth is the read limit of the bus.
  wire               tag_m_valid;
  wire               tag_m_ready;
  wire [ISSUE_W-1:0] tag_m_data;
  wire [        1:0] tag_client;
  wire [        3:0] tag_len_m1;
  wire               tag_full_unused;
  wire               tag_empty_unused;
  wire [        3:0] tag_level_unused;

  tmg_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(AXI_READS_IN_FLIGHT)
  ) u_tag (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_issue),
      .s_ready(tag_s_ready),
      .s_data ({ar_client, grant_len_m1}),
      .m_valid(tag_m_valid),
      .m_ready(tag_m_ready),
      .m_data (tag_m_data),
      .full   (tag_full_unused),
      .empty  (tag_empty_unused),
      .level  (tag_level_unused)
  );

  assign {tag_client, tag_len_m1} = tag_m_data;

  // ===========================================================================
  // Read data capture and buffer fill
  // ===========================================================================
  reg                   rready_reg;
  reg                   r_valid_reg;
  reg  [AXI_DATA_W-1:0] r_data_reg;
  reg  [           1:0] r_resp_reg;
  reg  [           3:0] beat_count_reg;
  reg  [           1:0] resp_mem        [0:BUF_BEATS-1];
  wire                  fill_write;
  wire [BUF_ADDR_W-1:0] fill_write_addr;

  // Every burst has room reserved in its region before it is issued, so the
  // data channel is never stalled.
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && rready_reg) begin
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
    end
  end

  assign m_axi_rready = rready_reg;
  assign fill_write = r_valid_reg && tag_m_valid;
  assign fill = {4{fill_write}} & (4'b0001 << tag_client);
  assign fill_write_addr = fill_addr[tag_client*BUF_ADDR_W+:BUF_ADDR_W];
  assign tag_m_ready = fill_write && (beat_count_reg == tag_len_m1);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= 4'd0;
    end else if (fill_write) begin
      beat_count_reg <= tag_m_ready ? 4'd0 : beat_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fill_write) begin
      resp_mem[fill_write_addr] <= r_resp_reg;
    end
  end

  // ===========================================================================
  // Drain arbiter
  // ===========================================================================
  reg     [           1:0] rr_last_reg;
  reg     [           1:0] op_client;
  reg     [           1:0] candidate;
  reg                      op_any;
  wire    [BUF_ADDR_W-1:0] op_read_addr;
  wire                     ram_read;
  integer                  step;

  // Round robin, starting after the last granted client
  always @(*) begin
    op_any    = 1'b0;
    op_client = 2'd0;
    candidate = 2'd0;
    for (step = RD_CLIENTS; step >= 1; step = step - 1) begin
      candidate = rr_last_reg + step[1:0];
      if (op_valid[candidate]) begin
        op_any    = 1'b1;
        op_client = candidate;
      end
    end
  end

  assign op_grant = {4{op_any}} & (4'b0001 << op_client);
  assign op_read_addr = op_addr[op_client*BUF_ADDR_W+:BUF_ADDR_W];
  assign ram_read = op_any && op_read[op_client];

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_last_reg <= 2'd0;
    end else if (op_any) begin
      rr_last_reg <= op_client;
    end
  end

  // ===========================================================================
  // Read buffer
  // ===========================================================================
  wire [AXI_DATA_W-1:0] ram_rdata;

  tmg_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(AXI_DATA_W),
      .MACRO("fakeregfile_128x64")
  ) u_buffer (
      .clk  (clk),
      .re   (ram_read),
      .raddr(op_read_addr),
      .rdata(ram_rdata),
      .we   (fill_write),
      .waddr(fill_write_addr),
      .wdata(r_data_reg)
  );

  // ===========================================================================
  // Realigner
  // ===========================================================================
  reg                        s1_valid_reg;
  reg     [             1:0] s1_client_reg;
  reg                        s1_read_reg;
  reg                        s1_emit_reg;
  reg                        s1_last_reg;
  reg     [             3:0] s1_offset_reg;
  reg     [             3:0] s1_last_byte_reg;
  reg     [  BUF_ADDR_W-1:0] s1_addr_reg;
  wire    [             1:0] s1_resp;
  reg     [  AXI_DATA_W-1:0] carry_mem        [0:RD_CLIENTS-1];
  reg     [             1:0] err_reg          [0:RD_CLIENTS-1];
  wire                       s1_error;
  wire    [  AXI_DATA_W-1:0] s1_beat;
  wire    [  AXI_DATA_W-1:0] s1_low;
  wire    [2*AXI_DATA_W-1:0] s1_joined;
  wire    [  AXI_DATA_W-1:0] s1_shifted;
  wire    [  AXI_DATA_W-1:0] s1_masked;
  wire    [  AXI_STRB_W-1:0] s1_keep;
  wire    [             1:0] s1_err_held;
  wire    [             1:0] s1_err_next;
  integer                    slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= op_any;
    end
  end

  always @(posedge clk) begin
    if (op_any) begin
      s1_client_reg    <= op_client;
      s1_read_reg      <= op_read[op_client];
      s1_emit_reg      <= op_emit[op_client];
      s1_last_reg      <= op_last[op_client];
      s1_offset_reg    <= op_offset[op_client*4+:4];
      s1_last_byte_reg <= op_last_byte[op_client*4+:4];
      s1_addr_reg      <= op_read_addr;
    end
  end

  // The response of a beat is read from its registered address, one cycle
  // after the grant, to keep the round robin out of the read mux. A released
  // slot takes new data only after a new burst is granted and answered.
  assign s1_resp = resp_mem[s1_addr_reg];

  // The data of a beat that returned an error is dropped and reads as zero.
  assign s1_error = s1_read_reg && s1_resp[1];
  assign s1_beat = (s1_read_reg && !s1_resp[1]) ? ram_rdata : {AXI_DATA_W{1'b0}};
  assign s1_low = (s1_offset_reg == 4'd0) ? s1_beat : carry_mem[s1_client_reg];
  assign s1_joined = {s1_beat, s1_low};

  // Bytes past the end of the request read as zero
  assign s1_keep = s1_last_reg ? (16'hFFFF >> (4'd15 - s1_last_byte_reg)) : 16'hFFFF;

  genvar lane;
  generate
    for (lane = 0; lane < AXI_STRB_W; lane = lane + 1) begin : g_lane
      assign s1_shifted[lane*8+:8] = s1_joined[(lane+s1_offset_reg)*8+:8];
      assign s1_masked[lane*8+:8]  = s1_keep[lane] ? s1_shifted[lane*8+:8] : 8'h00;
    end
  endgenerate

  // First error of the request
  assign s1_err_held = err_reg[s1_client_reg];
  assign s1_err_next = s1_err_held[1] ? s1_err_held : (s1_error ? s1_resp : AXI_RESP_OKAY);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < RD_CLIENTS; slot = slot + 1) begin
        err_reg[slot] <= AXI_RESP_OKAY;
      end
    end else if (s1_valid_reg) begin
      err_reg[s1_client_reg] <= s1_last_reg ? AXI_RESP_OKAY : s1_err_next;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s1_read_reg) begin
      carry_mem[s1_client_reg] <= s1_beat;
    end
  end

  assign push_valid = {4{s1_valid_reg && s1_emit_reg}} & (4'b0001 << s1_client_reg);
  assign push_data  = s1_masked;
  assign push_last  = s1_last_reg;
  assign push_err   = s1_last_reg ? s1_err_next : AXI_RESP_OKAY;

  // Unused inputs
  wire unused_inputs = &{1'b0, m_axi_rid, m_axi_rlast};

  assign busy = (|client_busy) || tag_m_valid || m_axi_arvalid || r_valid_reg || s1_valid_reg;

endmodule

`default_nettype wire
