// ---------------------------------------------------------------------------
// tmg_llr_store.v : SECDED channel LLR store, drain and three loaders
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_llr_store (
    clk,
    rst_n,
    st_wr_valid,
    st_wr_ready,
    st_wr_slot,
    st_wr_row,
    st_wr_data,
    ld_req_valid,
    ld_req_ready,
    ld_req_slot,
    ld_req_row,
    ld_rsp_valid,
    ld_rsp_data,
    ld_rsp_corrected,
    ld_rsp_uncorrectable,
    ecc_event_valid,
    ecc_event_loader,
    ecc_event_uncorrectable,
    ecc_event_addr,
    ecc_event_syndrome,
    inject_arm,
    inject_double,
    inject_bit0,
    inject_bit1,
    inject_taken_pulse
);

  `include "tmg_defs.vh"

  localparam integer PORTS = LOADERS + 1;
  localparam integer STORE_ROWS = SLOTS * ROWS_PER_SLOT;
  localparam integer DECODE_LATENCY = 2;
  localparam integer LOADER_W = 2;

  // Requesters in round-robin order, loader l at port l + 1
  localparam integer PORT_WRITE = 0;

  input wire clk;
  input wire rst_n;

  // Write port
  input wire st_wr_valid;
  output wire st_wr_ready;
  input wire [SLOT_W-1:0] st_wr_slot;
  input wire [ROW_W-1:0] st_wr_row;
  input wire [ROW_DATA_W-1:0] st_wr_data;

  // Loader ports
  input wire [LOADERS-1:0] ld_req_valid;
  output wire [LOADERS-1:0] ld_req_ready;
  input wire [LOADERS*SLOT_W-1:0] ld_req_slot;
  input wire [LOADERS*ROW_W-1:0] ld_req_row;
  output wire [LOADERS-1:0] ld_rsp_valid;
  output wire [LOADERS*ROW_DATA_W-1:0] ld_rsp_data;
  output wire [LOADERS-1:0] ld_rsp_corrected;
  output wire [LOADERS-1:0] ld_rsp_uncorrectable;

  // Error reporting and injection
  output wire ecc_event_valid;
  output wire [LOADER_W-1:0] ecc_event_loader;
  output wire ecc_event_uncorrectable;
  output wire [STORE_ADDR_W-1:0] ecc_event_addr;
  output wire [ROW_CHECK_W-1:0] ecc_event_syndrome;
  input wire inject_arm;
  input wire inject_double;
  input wire [EI_BIT_W-1:0] inject_bit0;
  input wire [EI_BIT_W-1:0] inject_bit1;
  output wire inject_taken_pulse;

  // ===========================================================================
  // Round-robin arbitration
  // ===========================================================================
  // The ports after the last grant go first, lowest index first, so a
  // waiting port is served within PORTS - 1 cycles.
  reg     [   PORTS-1:0] last_grant_reg;
  wire    [   PORTS-1:0] request;
  wire    [   PORTS-1:0] after_last;
  wire    [   PORTS-1:0] request_after;
  wire    [   PORTS-1:0] grant;
  reg     [LOADER_W-1:0] grant_loader;
  integer                loader;

  assign request = {ld_req_valid, st_wr_valid} & {PORTS{rst_n}};
  assign after_last = ~(last_grant_reg - 1'b1) & ~last_grant_reg;
  assign request_after = request & after_last;
  assign grant = (request_after != {PORTS{1'b0}}) ? (request_after & (~request_after + 1'b1))
                                                  : (request & (~request + 1'b1));

  always @(posedge clk) begin
    if (!rst_n) begin
      last_grant_reg <= {1'b1, {(PORTS - 1) {1'b0}}};
    end else if (grant != {PORTS{1'b0}}) begin
      last_grant_reg <= grant;
    end
  end

  always @* begin
    grant_loader = {LOADER_W{1'b0}};
    for (loader = 0; loader < LOADERS; loader = loader + 1) begin
      if (grant[loader+1]) begin
        grant_loader = grant_loader | loader[LOADER_W-1:0];
      end
    end
  end

  assign st_wr_ready  = grant[PORT_WRITE];
  assign ld_req_ready = grant[PORTS-1:1];

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // Every write accepted while inject_arm is high flips the chosen code-word
  // bits and reports it in the same cycle, so the error unit can drop the arm
  // before the next write. Positions past the code word flip nothing, and
  // equal positions with inject_double cancel.
  reg     [ROW_CODE_W-1:0] inject_mask;
  integer                  position;

  always @* begin
    for (position = 0; position < ROW_CODE_W; position = position + 1) begin
      inject_mask[position] = (inject_bit0 == position[EI_BIT_W-1:0]) ^
          (inject_double && (inject_bit1 == position[EI_BIT_W-1:0]));
    end
  end

  assign inject_taken_pulse = grant[PORT_WRITE] && inject_arm;

  // ===========================================================================
  // RAM access
  // ===========================================================================
  reg     [STORE_ADDR_W-1:0] ram_addr;
  integer                    port;
  wire    [ ROW_CHECK_W-1:0] write_check;
  wire    [  ROW_CODE_W-1:0] write_code;
  wire    [  ROW_CODE_W-1:0] ram_rdata;
  wire                       ram_ce;
  wire                       ram_we;

  tmg_secded_enc #(
      .DATA_W (ROW_DATA_W),
      .CHECK_W(ROW_CHECK_W)
  ) u_encoder (
      .data (st_wr_data),
      .check(write_check)
  );

  assign write_code = {write_check, st_wr_data} ^ (inject_arm ? inject_mask : {ROW_CODE_W{1'b0}});

  always @* begin
    ram_addr = {STORE_ADDR_W{grant[PORT_WRITE]}} & {st_wr_slot, st_wr_row};
    for (port = 1; port < PORTS; port = port + 1) begin
      ram_addr = ram_addr | ({STORE_ADDR_W{grant[port]}} &
          {ld_req_slot[(port-1)*SLOT_W+:SLOT_W], ld_req_row[(port-1)*ROW_W+:ROW_W]});
    end
  end

  assign ram_ce = (grant != {PORTS{1'b0}});
  assign ram_we = grant[PORT_WRITE];

  tmg_ram_sp #(
      .DEPTH (STORE_ROWS),
      .WIDTH (ROW_CODE_W),
      .MACRO ("fakeram_256x128"),
      .ADDR_W(STORE_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(write_code),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Read tags
  // ===========================================================================
  // The loader and address of each read follow the RAM and the decoder, so a
  // response leaves exactly STORE_RD_LATENCY cycles after its request.
  reg                    read_valid_reg;
  reg [    LOADER_W-1:0] read_loader_reg;
  reg [STORE_ADDR_W-1:0] read_addr_reg;
  reg [    LOADER_W-1:0] decode_loader_reg;
  reg [STORE_ADDR_W-1:0] decode_addr_reg;
  reg [    LOADER_W-1:0] out_loader_reg;
  reg [STORE_ADDR_W-1:0] out_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= ram_ce && !ram_we;
    end
  end

  always @(posedge clk) begin
    read_loader_reg   <= grant_loader;
    read_addr_reg     <= ram_addr;
    decode_loader_reg <= read_loader_reg;
    decode_addr_reg   <= read_addr_reg;
    out_loader_reg    <= decode_loader_reg;
    out_addr_reg      <= decode_addr_reg;
  end

  // ===========================================================================
  // Decoder
  // ===========================================================================
  wire                   decoded_valid;
  wire [ ROW_DATA_W-1:0] decoded_data;
  wire                   decoded_corrected;
  wire                   decoded_uncorrectable;
  wire [ROW_CHECK_W-1:0] decoded_syndrome;

  tmg_secded_dec #(
      .DATA_W (ROW_DATA_W),
      .CHECK_W(ROW_CHECK_W),
      .LATENCY(DECODE_LATENCY)
  ) u_decoder (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (read_valid_reg),
      .in_data          (ram_rdata[ROW_DATA_W-1:0]),
      .in_check         (ram_rdata[ROW_CODE_W-1:ROW_DATA_W]),
      .out_valid        (decoded_valid),
      .out_data         (decoded_data),
      .out_corrected    (decoded_corrected),
      .out_uncorrectable(decoded_uncorrectable),
      .out_syndrome     (decoded_syndrome)
  );

  // ===========================================================================
  // Responses and events
  // ===========================================================================
  wire [LOADERS-1:0] response_lane;
  genvar lane;

  // Responses are gated with rst_n like the request side, so nothing leaves
  // in a reset cycle.
  generate
    for (lane = 0; lane < LOADERS; lane = lane + 1) begin : g_response
      localparam [LOADER_W-1:0] LANE_LOADER = lane;
      assign response_lane[lane] = decoded_valid && rst_n && (out_loader_reg == LANE_LOADER);
    end
  endgenerate

  assign ld_rsp_valid = response_lane;
  assign ld_rsp_data = {LOADERS{decoded_data}};
  assign ld_rsp_corrected = response_lane & {LOADERS{decoded_corrected}};
  assign ld_rsp_uncorrectable = response_lane & {LOADERS{decoded_uncorrectable}};

  assign ecc_event_valid = rst_n && (decoded_corrected || decoded_uncorrectable);
  assign ecc_event_loader = out_loader_reg;
  assign ecc_event_uncorrectable = rst_n && decoded_uncorrectable;
  assign ecc_event_addr = out_addr_reg;
  assign ecc_event_syndrome = decoded_syndrome;

endmodule

`default_nettype wire
