// ---------------------------------------------------------------------------
// tmg_dma_wr.v : write arbiter, burst split and responses
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma_wr #(
    parameter integer ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Write clients
    input  wire [             1:0] wr_req_valid,
    output wire [             1:0] wr_req_ready,
    input  wire [2*ADDR_WIDTH-1:0] wr_req_addr,
    input  wire [        2*10-1:0] wr_req_beats,
    input  wire [             1:0] wr_dat_valid,
    output wire [             1:0] wr_dat_ready,
    input  wire [       2*128-1:0] wr_dat_data,
    input  wire [        2*16-1:0] wr_dat_strb,
    input  wire [             1:0] wr_dat_last,
    output wire [             1:0] wr_rsp_valid,
    output wire [         2*2-1:0] wr_rsp_err,

    // AXI write address
    output wire [           3:0] m_axi_awid,
    output wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awlock,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire [           3:0] m_axi_awqos,
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,

    // AXI write data
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,

    // AXI write response
    input  wire [3:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    output wire busy
);

  `include "tmg_defs.vh"

  localparam integer BEAT_ADDR_W = ADDR_WIDTH - 4;
  localparam integer REQ_BEATS_W = 10;
  localparam integer WRITES_IN_FLIGHT = 8;
  localparam integer OUTSTANDING_W = $clog2(WRITES_IN_FLIGHT + 1);
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = WRITES_IN_FLIGHT[OUTSTANDING_W-1:0];
  localparam integer AW_W = BEAT_ADDR_W + 4 + 2;
  localparam integer W_W = AXI_DATA_W + AXI_STRB_W + 1;

  // ===========================================================================
  // Burst splitters
  // ===========================================================================
  wire [              1:0] burst_valid;
  wire [              1:0] burst_grant;
  wire [2*BEAT_ADDR_W-1:0] burst_addr;
  wire [          2*4-1:0] burst_len_m1;
  wire [              1:0] burst_last;
  wire [              1:0] split_active;
  wire [          2*5-1:0] split_burst_len_unused;

  genvar client;
  generate
    for (client = 0; client < WR_CLIENTS; client = client + 1) begin : g_client
      tmg_dma_split #(
          .BEAT_ADDR_W(BEAT_ADDR_W),
          .BEATS_W    (REQ_BEATS_W)
      ) u_split (
          .clk         (clk),
          .rst_n       (rst_n),
          .load_valid  (wr_req_valid[client]),
          .load_ready  (wr_req_ready[client]),
          .load_addr   (wr_req_addr[client*ADDR_WIDTH+4+:BEAT_ADDR_W]),
          .load_beats  (wr_req_beats[client*REQ_BEATS_W+:REQ_BEATS_W]),
          .drop        (1'b0),
          .burst_valid (burst_valid[client]),
          .burst_ready (burst_grant[client]),
          .burst_addr  (burst_addr[client*BEAT_ADDR_W+:BEAT_ADDR_W]),
          .burst_len   (split_burst_len_unused[client*5+:5]),
          .burst_len_m1(burst_len_m1[client*4+:4]),
          .burst_last  (burst_last[client]),
          .active      (split_active[client])
      );
    end
  endgenerate

  // ===========================================================================
  // Write address arbiter
  // ===========================================================================
  // Records go first. A burst counts as outstanding from its grant until its
  // response, which also bounds the two order queues below.
  reg  [OUTSTANDING_W-1:0] outstanding_reg;
  wire                     aw_any;
  wire                     aw_client;
  wire                     aw_issue;
  wire                     aw_slice_ready;
  wire                     response_done;
  wire [  BEAT_ADDR_W-1:0] aw_beat_addr;
  wire [              3:0] aw_len_m1;
  wire                     aw_out_client;
  wire                     aw_out_last;
  wire                     aw_fire;

  assign aw_any = |burst_valid;
  assign aw_client = !burst_valid[WR_CLIENT_RECORD];
  assign aw_issue = aw_any && aw_slice_ready && (outstanding_reg != OUTSTANDING_MAX);
  assign burst_grant = {2{aw_issue}} & (2'b01 << aw_client);

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else if (aw_issue && !response_done) begin
      outstanding_reg <= outstanding_reg + 1'b1;
    end else if (response_done && !aw_issue) begin
      outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  tmg_dma_slice #(
      .WIDTH(AW_W)
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(aw_issue),
      .s_ready(aw_slice_ready),
      .s_data({
        burst_addr[aw_client*BEAT_ADDR_W+:BEAT_ADDR_W],
        burst_len_m1[aw_client*4+:4],
        aw_client,
        burst_last[aw_client]
      }),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data({aw_beat_addr, aw_len_m1, aw_out_client, aw_out_last})
  );

  assign m_axi_awid    = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr  = {aw_beat_addr, 4'b0000};
  assign m_axi_awlen   = {4'b0000, aw_len_m1};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;

  // ===========================================================================
  // Write data in address order
  // ===========================================================================
  // Data of a burst starts only after its address was accepted.
  wire                     wq_valid;
  wire                     wq_ready;
  wire [              4:0] wq_data;
  wire                     w_client;
  wire [              3:0] w_len_m1;
  reg  [              3:0] w_count_reg;
  wire                     w_slice_ready;
  wire                     w_take;
  wire                     w_beat;
  wire                     w_burst_end;
  wire                     w_order_s_ready_unused;
  wire                     w_order_full_unused;
  wire                     w_order_empty_unused;
  wire [OUTSTANDING_W-1:0] w_order_level_unused;

  tmg_fifo #(
      .WIDTH(5),
      .DEPTH(WRITES_IN_FLIGHT)
  ) u_w_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(w_order_s_ready_unused),
      .s_data ({aw_out_client, aw_len_m1}),
      .m_valid(wq_valid),
      .m_ready(wq_ready),
      .m_data (wq_data),
      .full   (w_order_full_unused),
      .empty  (w_order_empty_unused),
      .level  (w_order_level_unused)
  );

  assign {w_client, w_len_m1} = wq_data;
  assign w_take = wq_valid && w_slice_ready;
  assign wr_dat_ready = {2{w_take}} & (2'b01 << w_client);
  assign w_beat = w_take && wr_dat_valid[w_client];
  assign w_burst_end = (w_count_reg == w_len_m1);
  assign wq_ready = w_beat && w_burst_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_count_reg <= 4'd0;
    end else if (w_beat) begin
      w_count_reg <= w_burst_end ? 4'd0 : w_count_reg + 1'b1;
    end
  end

  tmg_dma_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(w_beat),
      .s_ready(w_slice_ready),
      .s_data({
        wr_dat_data[w_client*AXI_DATA_W+:AXI_DATA_W],
        wr_dat_strb[w_client*AXI_STRB_W+:AXI_STRB_W],
        w_burst_end
      }),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // ===========================================================================
  // Write responses
  // ===========================================================================
  reg                         bready_reg;
  reg                         b_valid_reg;
  reg     [              1:0] b_resp_reg;
  reg     [              1:0] err_reg                [0:WR_CLIENTS-1];
  reg     [              1:0] rsp_valid_reg;
  reg     [              1:0] rsp_err_reg            [0:WR_CLIENTS-1];
  wire                        bq_valid;
  wire    [              1:0] bq_data;
  wire                        b_client;
  wire                        b_last;
  wire    [              1:0] b_err_held;
  wire    [              1:0] b_err_next;
  wire                        b_order_s_ready_unused;
  wire                        b_order_full_unused;
  wire                        b_order_empty_unused;
  wire    [OUTSTANDING_W-1:0] b_order_level_unused;
  integer                     index;

  tmg_fifo #(
      .WIDTH(2),
      .DEPTH(WRITES_IN_FLIGHT)
  ) u_b_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(b_order_s_ready_unused),
      .s_data ({aw_out_client, aw_out_last}),
      .m_valid(bq_valid),
      .m_ready(response_done),
      .m_data (bq_data),
      .full   (b_order_full_unused),
      .empty  (b_order_empty_unused),
      .level  (b_order_level_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      b_valid_reg <= m_axi_bvalid && bready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && bready_reg) begin
      b_resp_reg <= m_axi_bresp;
    end
  end

  assign m_axi_bready = bready_reg;
  assign {b_client, b_last} = bq_data;
  assign response_done = b_valid_reg && bq_valid;
  assign b_err_held = err_reg[b_client];
  assign b_err_next = b_err_held[1] ? b_err_held : (b_resp_reg[1] ? b_resp_reg : AXI_RESP_OKAY);

  // First error of the request
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 2'b00;
      for (index = 0; index < WR_CLIENTS; index = index + 1) begin
        err_reg[index]     <= AXI_RESP_OKAY;
        rsp_err_reg[index] <= AXI_RESP_OKAY;
      end
    end else begin
      rsp_valid_reg <= {2{response_done && b_last}} & (2'b01 << b_client);
      if (response_done) begin
        err_reg[b_client] <= b_last ? AXI_RESP_OKAY : b_err_next;
        if (b_last) begin
          rsp_err_reg[b_client] <= b_err_next;
        end
      end
    end
  end

  assign wr_rsp_valid = rsp_valid_reg;
  assign wr_rsp_err   = {rsp_err_reg[1], rsp_err_reg[0]};

  // Unused inputs
  wire unused_inputs = &{1'b0, m_axi_bid, wr_dat_last, wr_req_addr[ADDR_WIDTH+3:ADDR_WIDTH], wr_req_addr[3:0]};

  assign busy = (|split_active) || m_axi_awvalid || (outstanding_reg != {OUTSTANDING_W{1'b0}}) ||
      m_axi_wvalid || b_valid_reg;

endmodule

`default_nettype wire
