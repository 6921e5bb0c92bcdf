// ---------------------------------------------------------------------------
// tmg_scl_tables.v : active and next code table sets
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_tables (
    clk,
    rst_n,
    tbl_valid,
    tbl_sel,
    tbl_addr,
    tbl_data,
    next_free,
    swap,
    frozen,
    constant,
    info_rd_base,
    info_rd_data,
    inverse_payload,
    inverse_parity
);

  `include "tmg_defs.vh"

  input wire clk;
  input wire rst_n;
  // table writes into the next set
  input wire tbl_valid;
  input wire [TBL_SEL_W-1:0] tbl_sel;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  output wire next_free;
  // job accept swaps the sets
  input wire swap;
  // active set
  output wire [NMAX_DEC-1:0] frozen;
  output wire [CRC24_W-1:0] constant;
  input wire [7:0] info_rd_base;
  output wire [4*TBL_DATA_W-1:0] info_rd_data;
  output wire [A_MAX*8-1:0] inverse_payload;
  output wire [CRC24_W*8-1:0] inverse_parity;


  localparam integer ROWS = NMAX_DEC / 16;
  localparam integer READS = 4;
  localparam [TBL_SEL_W-1:0] SEL_FROZEN = TBL_FROZEN[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_INFO = TBL_INFO[TBL_SEL_W-1:0];
  localparam [TBL_SEL_W-1:0] SEL_CONST = TBL_CONST[TBL_SEL_W-1:0];
  localparam [TBL_ADDR_W-1:0] ROW_LIMIT = ROWS[TBL_ADDR_W-1:0];
  localparam [TBL_ADDR_W-1:0] ENTRY_LIMIT = INFO_MAX[TBL_ADDR_W-1:0];
  localparam [7:0] PAYLOAD_LIMIT = A_MAX[7:0];
  localparam [7:0] PARITY_LIMIT = CRC24_W[7:0];
  localparam [8:0] READ_LIMIT = INFO_MAX[8:0];

  reg        active_reg;
  reg        next_written_reg;
  wire       write_set;
  wire       write_frozen;
  wire       write_info;
  wire       write_constant;
  wire [7:0] entry_index;
  wire       entry_is_crc;

  // ===========================================================================
  // Set control
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      next_written_reg <= 1'b0;
    end else begin
      if (swap) begin
        active_reg       <= !active_reg;
        next_written_reg <= 1'b0;
      end else if (tbl_valid) begin
        next_written_reg <= 1'b1;
      end
    end
  end

  // No table write or job is taken while the engine is in reset
  assign next_free      = rst_n && !next_written_reg;
  assign write_set      = !active_reg;
  assign write_frozen   = rst_n && tbl_valid && (tbl_sel == SEL_FROZEN) && (tbl_addr < ROW_LIMIT);
  assign write_info     = rst_n && tbl_valid && (tbl_sel == SEL_INFO) && (tbl_addr < ENTRY_LIMIT);
  assign write_constant = rst_n && tbl_valid && (tbl_sel == SEL_CONST);
  assign entry_index    = tbl_data[INFO_INDEX_LSB+:8];
  assign entry_is_crc   = tbl_data[INFO_IS_CRC_BIT];

  // ===========================================================================
  // Storage, one bank per set
  // ===========================================================================
  wire [        2*NMAX_DEC-1:0] frozen_set;
  wire [         2*CRC24_W-1:0] constant_set;
  wire [2*READS*TBL_DATA_W-1:0] info_set;
  wire [         2*A_MAX*8-1:0] inverse_payload_set;
  wire [       2*CRC24_W*8-1:0] inverse_parity_set;
  genvar set;
  genvar row;
  genvar lane;

  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      reg  [       15:0] frozen_mem   [    0:ROWS-1];
      reg  [CRC24_W-1:0] column_mem   [0:INFO_MAX-1];
      reg  [        8:0] tag_mem      [0:INFO_MAX-1];
      reg  [        7:0] payload_mem  [   0:A_MAX-1];
      reg  [        7:0] parity_mem   [ 0:CRC24_W-1];
      reg  [CRC24_W-1:0] constant_reg;
      wire               selected;

      assign selected = (write_set == set);

      always @(posedge clk) begin
        if (selected && write_frozen) begin
          frozen_mem[tbl_addr[4:0]] <= tbl_data[15:0];
        end
        if (selected && write_info) begin
          column_mem[tbl_addr] <= tbl_data[INFO_COL_LSB+:CRC24_W];
          tag_mem[tbl_addr]    <= {entry_is_crc, entry_index};
        end
        if (selected && write_info && !entry_is_crc && (entry_index < PAYLOAD_LIMIT)) begin
          payload_mem[entry_index] <= tbl_addr;
        end
        if (selected && write_info && entry_is_crc && (entry_index < PARITY_LIMIT)) begin
          parity_mem[entry_index[4:0]] <= tbl_addr;
        end
        if (selected && write_constant) begin
          constant_reg <= tbl_data[CRC24_W-1:0];
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_frozen
        assign frozen_set[set*NMAX_DEC+row*16+:16] = frozen_mem[row];
      end
      for (row = 0; row < A_MAX; row = row + 1) begin : g_payload
        assign inverse_payload_set[set*A_MAX*8+row*8+:8] = payload_mem[row];
      end
      for (row = 0; row < CRC24_W; row = row + 1) begin : g_parity
        assign inverse_parity_set[set*CRC24_W*8+row*8+:8] = parity_mem[row];
      end
      assign constant_set[set*CRC24_W+:CRC24_W] = constant_reg;

      // Read lanes, entries past the table read as zero
      for (lane = 0; lane < READS; lane = lane + 1) begin : g_read
        wire [8:0] address;
        assign address = {1'b0, info_rd_base} + lane;
        assign info_set[(set*READS+lane)*TBL_DATA_W+:TBL_DATA_W] = (address < READ_LIMIT) ?
            {tag_mem[address[7:0]], column_mem[address[7:0]]} : {TBL_DATA_W{1'b0}};
      end
    end
  endgenerate

  // ===========================================================================
  // Active set outputs
  // ===========================================================================
  assign frozen = active_reg ? frozen_set[NMAX_DEC+:NMAX_DEC] : frozen_set[0+:NMAX_DEC];
  assign constant = active_reg ? constant_set[CRC24_W+:CRC24_W] : constant_set[0+:CRC24_W];
  assign info_rd_data    = active_reg ? info_set[READS*TBL_DATA_W+:READS*TBL_DATA_W] :
      info_set[0+:READS*TBL_DATA_W];
  assign inverse_payload = active_reg ? inverse_payload_set[A_MAX*8+:A_MAX*8] :
      inverse_payload_set[0+:A_MAX*8];
  assign inverse_parity  = active_reg ? inverse_parity_set[CRC24_W*8+:CRC24_W*8] :
      inverse_parity_set[0+:CRC24_W*8];

endmodule

`default_nettype wire
