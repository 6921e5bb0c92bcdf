// ---------------------------------------------------------------------------
// tmg_dma_chk.sv : AXI and client stream assertions of the DMA
// ---------------------------------------------------------------------------
`default_nettype none

`include "tmg_chk.svh"

module tmg_dma_chk #(
    parameter integer ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Read clients
    input wire [             3:0] rd_req_valid,
    input wire [             3:0] rd_req_ready,
    input wire [4*ADDR_WIDTH-1:0] rd_req_addr,
    input wire [        4*14-1:0] rd_req_bytes,
    input wire [             3:0] rd_stop,
    input wire [           4*2-1:0] rd_withdrawn,
    input wire [             3:0] rd_rsp_valid,
    input wire [             3:0] rd_rsp_ready,
    input wire [       4*128-1:0] rd_rsp_data,
    input wire [             3:0] rd_rsp_last,
    input wire [         4*2-1:0] rd_rsp_err,

    // Write clients
    input wire [             1:0] wr_req_valid,
    input wire [             1:0] wr_req_ready,
    input wire [2*ADDR_WIDTH-1:0] wr_req_addr,
    input wire [        2*10-1:0] wr_req_beats,
    input wire [             1:0] wr_dat_valid,
    input wire [             1:0] wr_dat_ready,
    input wire [       2*128-1:0] wr_dat_data,
    input wire [        2*16-1:0] wr_dat_strb,
    input wire [             1:0] wr_dat_last,
    input wire [             1:0] wr_rsp_valid,
    input wire [         2*2-1:0] wr_rsp_err,

    // AXI
    input wire [           3:0] m_axi_awid,
    input wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen,
    input wire [           2:0] m_axi_awsize,
    input wire [           1:0] m_axi_awburst,
    input wire                  m_axi_awlock,
    input wire [           3:0] m_axi_awcache,
    input wire [           2:0] m_axi_awprot,
    input wire [           3:0] m_axi_awqos,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [         127:0] m_axi_wdata,
    input wire [          15:0] m_axi_wstrb,
    input wire                  m_axi_wlast,
    input wire                  m_axi_wvalid,
    input wire                  m_axi_wready,
    input wire [           3:0] m_axi_bid,
    input wire [           1:0] m_axi_bresp,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire [           3:0] m_axi_arid,
    input wire [ADDR_WIDTH-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire                  m_axi_arlock,
    input wire [           3:0] m_axi_arcache,
    input wire [           2:0] m_axi_arprot,
    input wire [           3:0] m_axi_arqos,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [           3:0] m_axi_rid,
    input wire [         127:0] m_axi_rdata,
    input wire [           1:0] m_axi_rresp,
    input wire                  m_axi_rlast,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,

    input wire idle
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam integer READS_MAX = 8;
  localparam integer QUEUE_DEPTH = 32;

  // Clients whose requests a stop withdraws: the two descriptor clients
  localparam [3:0] STOP_CLIENTS = 4'b0101;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Registers take the reset at the first edge that samples rst_n low, so
  // the ports are checked from the following cycle on.
  reg  in_reset_reg = 1'b0;

  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) in_reset_reg |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
      (rd_req_ready == 4'b0) && (rd_rsp_valid == 4'b0) && (wr_req_ready == 2'b0) &&
      (wr_dat_ready == 2'b0) && (wr_rsp_valid == 2'b0));

  // ===========================================================================
  // Address channels
  // ===========================================================================
  // Stalled payloads are compared with copies kept in registers, not with
  // $stable, because the coverage simulator takes $past of a wire declared in
  // a generate block from the wrong instance.
  reg ar_stall_reg = 1'b0;
  reg [ADDR_WIDTH+12-1:0] ar_payload_reg;

  always @(posedge clk) begin
    ar_stall_reg   <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_payload_reg <= {m_axi_araddr, m_axi_arlen, m_axi_arid};
  end

  a_ar_held :
  assert property (@(posedge clk) ar_stall_reg |-> m_axi_arvalid);
  a_ar_stable :
  assert property (@(posedge clk)
      ar_stall_reg |-> ({m_axi_araddr, m_axi_arlen, m_axi_arid} == ar_payload_reg));
  a_ar_fields :
  assert property (@(posedge clk)
      m_axi_arvalid |-> (m_axi_arlen <= 8'd15) && (m_axi_arsize == 3'd4) &&
      (m_axi_arburst == 2'b01) && (m_axi_araddr[3:0] == 4'd0) && (m_axi_arid == 4'd0) &&
      !m_axi_arlock && (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'd0) &&
      (m_axi_arqos == 4'd0));
  a_ar_page :
  assert property (@(posedge clk)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + {5'd0, m_axi_arlen[3:0]}) <= 9'd255);

  reg aw_stall_reg = 1'b0;
  reg [ADDR_WIDTH+12-1:0] aw_payload_reg;

  always @(posedge clk) begin
    aw_stall_reg   <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_payload_reg <= {m_axi_awaddr, m_axi_awlen, m_axi_awid};
  end

  a_aw_held :
  assert property (@(posedge clk) aw_stall_reg |-> m_axi_awvalid);
  a_aw_stable :
  assert property (@(posedge clk)
      aw_stall_reg |-> ({m_axi_awaddr, m_axi_awlen, m_axi_awid} == aw_payload_reg));
  a_aw_fields :
  assert property (@(posedge clk)
      m_axi_awvalid |-> (m_axi_awlen <= 8'd15) && (m_axi_awsize == 3'd4) &&
      (m_axi_awburst == 2'b01) && (m_axi_awaddr[3:0] == 4'd0) && (m_axi_awid == 4'd0) &&
      !m_axi_awlock && (m_axi_awcache == 4'b0011) && (m_axi_awprot == 3'd0) &&
      (m_axi_awqos == 4'd0));
  a_aw_page :
  assert property (@(posedge clk)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:4]} + {5'd0, m_axi_awlen[3:0]}) <= 9'd255);

  // ===========================================================================
  // Read bursts in flight
  // ===========================================================================
  reg [3:0] ar_len_queue[0:QUEUE_DEPTH-1];
  integer ar_head_reg;
  integer ar_tail_reg;
  integer r_beat_reg;
  integer reads_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_head_reg   <= 0;
      ar_tail_reg   <= 0;
      r_beat_reg    <= 0;
      reads_out_reg <= 0;
    end else begin
      if (ar_fire) begin
        ar_len_queue[ar_tail_reg%QUEUE_DEPTH] <= m_axi_arlen[3:0];
        ar_tail_reg <= ar_tail_reg + 1;
      end
      if (r_fire) begin
        if (m_axi_rlast) begin
          ar_head_reg <= ar_head_reg + 1;
          r_beat_reg  <= 0;
        end else begin
          r_beat_reg <= r_beat_reg + 1;
        end
      end
      reads_out_reg <= reads_out_reg + (ar_fire ? 1 : 0) - ((r_fire && m_axi_rlast) ? 1 : 0);
    end
  end

  a_reads_max :
  assert property (@(posedge clk) reads_out_reg <= READS_MAX);
  a_rready_when_reading :
  assert property (@(posedge clk) (reads_out_reg > 0) |-> m_axi_rready);

  // Slave side: data only for an accepted address, and RLAST on the last beat
  a_r_expected :
  assert property (@(posedge clk) m_axi_rvalid |-> (ar_tail_reg > ar_head_reg));
  a_r_last :
  assert property (@(posedge clk)
      m_axi_rvalid && (ar_tail_reg > ar_head_reg) |->
      (m_axi_rlast == (r_beat_reg == ar_len_queue[ar_head_reg%QUEUE_DEPTH])));
  a_r_okay_kinds :
  assert property (@(posedge clk)
      m_axi_rvalid |-> (m_axi_rresp != 2'b01) && (m_axi_rid == 4'd0));

  // ===========================================================================
  // Write data and responses
  // ===========================================================================
  reg [3:0] aw_len_queue[0:QUEUE_DEPTH-1];
  integer aw_head_reg;
  integer aw_tail_reg;
  integer w_beat_reg;
  integer w_bursts_reg;
  integer b_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head_reg  <= 0;
      aw_tail_reg  <= 0;
      w_beat_reg   <= 0;
      w_bursts_reg <= 0;
      b_count_reg  <= 0;
    end else begin
      if (aw_fire) begin
        aw_len_queue[aw_tail_reg%QUEUE_DEPTH] <= m_axi_awlen[3:0];
        aw_tail_reg <= aw_tail_reg + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          aw_head_reg  <= aw_head_reg + 1;
          w_bursts_reg <= w_bursts_reg + 1;
          w_beat_reg   <= 0;
        end else begin
          w_beat_reg <= w_beat_reg + 1;
        end
      end
      if (b_fire) begin
        b_count_reg <= b_count_reg + 1;
      end
    end
  end

  reg w_stall_reg = 1'b0;
  reg [145-1:0] w_payload_reg;

  always @(posedge clk) begin
    w_stall_reg   <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_payload_reg <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  end

  a_w_held :
  assert property (@(posedge clk) w_stall_reg |-> m_axi_wvalid);
  a_w_stable :
  assert property (@(posedge clk)
      w_stall_reg |-> ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_payload_reg));
  a_w_after_aw :
  assert property (@(posedge clk) m_axi_wvalid |-> (aw_tail_reg > aw_head_reg));
  a_w_last :
  assert property (@(posedge clk)
      m_axi_wvalid && (aw_tail_reg > aw_head_reg) |->
      (m_axi_wlast == (w_beat_reg == aw_len_queue[aw_head_reg%QUEUE_DEPTH])));
  a_bready_when_writing :
  assert property (@(posedge clk)
      (aw_tail_reg > b_count_reg) |-> m_axi_bready);
  a_b_expected :
  assert property (@(posedge clk)
      m_axi_bvalid |-> (w_bursts_reg > b_count_reg) && (m_axi_bid == 4'd0));

  // ===========================================================================
  // Idle
  // ===========================================================================
  a_idle :
  assert property (@(posedge clk)
      idle |-> (reads_out_reg == 0) && (aw_tail_reg == b_count_reg) && !m_axi_arvalid &&
      !m_axi_awvalid && !m_axi_wvalid);

  // ===========================================================================
  // Read clients
  // ===========================================================================
  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_rd
      wire [ADDR_WIDTH-1:0] req_addr = rd_req_addr[client*ADDR_WIDTH+:ADDR_WIDTH];
      wire [13:0] req_bytes = rd_req_bytes[client*14+:14];
      wire req_fire = rd_req_valid[client] && rd_req_ready[client];
      wire stop = rd_stop[client] && STOP_CLIENTS[client];
      wire [1:0] withdrawn = rd_withdrawn[client*2+:2];
      wire rsp_fire = rd_rsp_valid[client] && rd_rsp_ready[client];
      wire [130:0] rsp_payload = {
        rd_rsp_data[client*128+:128], rd_rsp_last[client], rd_rsp_err[client*2+:2]
      };
      reg [13:0] beats_queue[0:QUEUE_DEPTH-1];
      integer head_reg;
      integer tail_reg;
      integer beat_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg <= 0;
          tail_reg <= 0;
          beat_reg <= 0;
        end else begin
          // Withdrawn requests are the newest and leave from the tail
          if (req_fire) begin
            beats_queue[(tail_reg-withdrawn)%QUEUE_DEPTH] <= (req_bytes + 14'd15) >> 4;
          end
          tail_reg <= tail_reg + (req_fire ? 1 : 0) - withdrawn;
          if (rsp_fire) begin
            if (rd_rsp_last[client]) begin
              head_reg <= head_reg + 1;
              beat_reg <= 0;
            end else begin
              beat_reg <= beat_reg + 1;
            end
          end
        end
      end

      // The stop of the last cycle is kept here for the withdrawal check, as
      // $past(stop) would read the stop of client 0 on the coverage simulator.
      reg req_stall_reg = 1'b0;
      reg stop_reg = 1'b0;
      reg [ADDR_WIDTH+14-1:0] req_payload_reg;

      always @(posedge clk) begin
        req_stall_reg   <= rst_n && rd_req_valid[client] && !rd_req_ready[client];
        stop_reg        <= stop;
        req_payload_reg <= {req_addr, req_bytes};
      end

      // A stop lets the requester take back a request that waits
      a_req_held :
      assert property (@(posedge clk) req_stall_reg && !stop |-> rd_req_valid[client]);
      a_req_stable :
      assert property (@(posedge clk)
          req_stall_reg && !stop |-> ({req_addr, req_bytes} == req_payload_reg));
      a_req_refused_in_stop :
      assert property (@(posedge clk) stop |-> !rd_req_ready[client]);
      a_withdraw_after_stop :
      assert property (@(posedge clk)
          rst_n && withdrawn != 2'd0 |-> stop_reg && withdrawn <= 2'd2 &&
          (tail_reg - head_reg) >= withdrawn);
      a_req_bytes :
      assert property (@(posedge clk)
          rd_req_valid[client] |-> (req_bytes != 14'd0));
      a_req_queue :
      assert property (@(posedge clk) (tail_reg - head_reg) < QUEUE_DEPTH);

      reg rsp_stall_reg = 1'b0;
      reg [131-1:0] rsp_payload_reg;

      always @(posedge clk) begin
        rsp_stall_reg   <= rst_n && rd_rsp_valid[client] && !rd_rsp_ready[client];
        rsp_payload_reg <= rsp_payload;
      end

      a_rsp_held :
      assert property (@(posedge clk) rsp_stall_reg |-> rd_rsp_valid[client]);
      a_rsp_stable :
      assert property (@(posedge clk)
          rsp_stall_reg |-> (rsp_payload == rsp_payload_reg));
      a_rsp_requested :
      assert property (@(posedge clk)
          rd_rsp_valid[client] |-> (tail_reg > head_reg));
      a_rsp_last :
      assert property (@(posedge clk)
          rd_rsp_valid[client] && (tail_reg > head_reg) |->
          (rd_rsp_last[client] == (beat_reg + 1 == beats_queue[head_reg%QUEUE_DEPTH])));
      a_rsp_err_on_last :
      assert property (@(posedge clk)
          rd_rsp_valid[client] && !rd_rsp_last[client] |-> (rd_rsp_err[client*2+:2] == 2'b00));
    end
  endgenerate

  // ===========================================================================
  // Write clients
  // ===========================================================================
  generate
    for (client = 0; client < 2; client = client + 1) begin : g_wr
      wire [ADDR_WIDTH-1:0] req_addr = wr_req_addr[client*ADDR_WIDTH+:ADDR_WIDTH];
      wire [9:0] req_beats = wr_req_beats[client*10+:10];
      wire req_fire = wr_req_valid[client] && wr_req_ready[client];
      wire dat_fire = wr_dat_valid[client] && wr_dat_ready[client];
      wire [144:0] dat_payload = {
        wr_dat_data[client*128+:128], wr_dat_strb[client*16+:16], wr_dat_last[client]
      };
      reg [9:0] beats_queue[0:QUEUE_DEPTH-1];
      integer head_reg;
      integer tail_reg;
      integer beat_reg;
      integer responses_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg      <= 0;
          tail_reg      <= 0;
          beat_reg      <= 0;
          responses_reg <= 0;
        end else begin
          if (req_fire) begin
            beats_queue[tail_reg%QUEUE_DEPTH] <= req_beats;
            tail_reg <= tail_reg + 1;
          end
          if (dat_fire) begin
            if (wr_dat_last[client]) begin
              head_reg <= head_reg + 1;
              beat_reg <= 0;
            end else begin
              beat_reg <= beat_reg + 1;
            end
          end
          if (wr_rsp_valid[client]) begin
            responses_reg <= responses_reg + 1;
          end
        end
      end

      reg req_stall_reg = 1'b0;
      reg [ADDR_WIDTH+10-1:0] req_payload_reg;

      always @(posedge clk) begin
        req_stall_reg   <= rst_n && wr_req_valid[client] && !wr_req_ready[client];
        req_payload_reg <= {req_addr, req_beats};
      end

      a_req_held :
      assert property (@(posedge clk) req_stall_reg |-> wr_req_valid[client]);
      a_req_stable :
      assert property (@(posedge clk)
          req_stall_reg |-> ({req_addr, req_beats} == req_payload_reg));
      a_req_fields :
      assert property (@(posedge clk)
          wr_req_valid[client] |-> (req_beats != 10'd0) && (req_addr[3:0] == 4'd0));

      reg dat_stall_reg = 1'b0;
      reg [145-1:0] dat_payload_reg;

      always @(posedge clk) begin
        dat_stall_reg   <= rst_n && wr_dat_valid[client] && !wr_dat_ready[client];
        dat_payload_reg <= dat_payload;
      end

      a_dat_held :
      assert property (@(posedge clk) dat_stall_reg |-> wr_dat_valid[client]);
      a_dat_stable :
      assert property (@(posedge clk)
          dat_stall_reg |-> (dat_payload == dat_payload_reg));
      a_dat_taken_requested :
      assert property (@(posedge clk) dat_fire |-> (tail_reg > head_reg));
      a_dat_last :
      assert property (@(posedge clk)
          dat_fire && (tail_reg > head_reg) |->
          (wr_dat_last[client] == (beat_reg + 1 == beats_queue[head_reg%QUEUE_DEPTH])));
      a_rsp_requested :
      assert property (@(posedge clk)
          wr_rsp_valid[client] |-> (tail_reg > responses_reg));
    end
  endgenerate

endmodule

`default_nettype wire
