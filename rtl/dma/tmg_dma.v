// ---------------------------------------------------------------------------
// tmg_dma.v : AXI4 master DMA engine
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma #(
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

    output wire idle
);

  wire rd_busy;
  wire wr_busy;
  reg  idle_reg;

  // ===========================================================================
  // Read path
  // ===========================================================================
  tmg_dma_rd #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_bytes (rd_req_bytes),
      .rd_stop      (rd_stop),
      .rd_withdrawn (rd_withdrawn),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp_data  (rd_rsp_data),
      .rd_rsp_last  (rd_rsp_last),
      .rd_rsp_err   (rd_rsp_err),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .busy         (rd_busy)
  );

  // ===========================================================================
  // Write path
  // ===========================================================================
  tmg_dma_wr #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_req_addr),
      .wr_req_beats (wr_req_beats),
      .wr_dat_valid (wr_dat_valid),
      .wr_dat_ready (wr_dat_ready),
      .wr_dat_data  (wr_dat_data),
      .wr_dat_strb  (wr_dat_strb),
      .wr_dat_last  (wr_dat_last),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_err   (wr_rsp_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .busy         (wr_busy)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= !rd_busy && !wr_busy;
    end
  end

  assign idle = idle_reg;

endmodule

`default_nettype wire
