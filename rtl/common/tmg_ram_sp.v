// ---------------------------------------------------------------------------
// tmg_ram_sp.v : one-port RAM wrapper, registers or macro
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 104,
    parameter [8*24-1:0] MACRO = "fakeram_256x128",
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer REG_LIMIT_BITS = 4096;
  localparam integer BITS = DEPTH * WIDTH;
  localparam [8*24-1:0] NAME_FAKERAM_256X128 = "fakeram_256x128";
  localparam [8*24-1:0] NAME_FAKERAM7_64X256 = "fakeram7_64x256";

  // ===========================================================================
  // Register array
  // ===========================================================================
  generate
    if (BITS <= REG_LIMIT_BITS) begin : g_registers
      reg     [WIDTH-1:0] mem       [0:DEPTH-1];
      reg     [WIDTH-1:0] read_word;
      reg     [WIDTH-1:0] rdata_reg;
      integer             entry;

      // Read mux over the words that exist, so an address past the end
      // gives the same word in simulation and in the netlist
      always @(*) begin
        read_word = mem[0];
        for (entry = 1; entry < DEPTH; entry = entry + 1) begin
          if (addr == entry[ADDR_W-1:0]) begin
            read_word = mem[entry];
          end
        end
      end

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
        if (ce && !we) begin
          rdata_reg <= read_word;
        end
      end

      assign rdata = rdata_reg;

      // =========================================================================
      // fakeram_256x128 columns
      // =========================================================================
    end else if (MACRO == NAME_FAKERAM_256X128 && DEPTH <= 256) begin : g_fakeram_256x128
      localparam integer MACRO_WIDTH = 128;
      localparam integer MACRO_ADDR_W = 8;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;

      wire [    PADDED_W-1:0] wdata_padded;
      // Read bits past WIDTH in the last column are left unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    PADDED_W-1:0] rdata_padded;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] addr_padded;
      genvar column;

      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
      assign addr_padded  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr_padded),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

      assign rdata = rdata_padded[WIDTH-1:0];

      // =========================================================================
      // fakeram7_64x256 columns
      // =========================================================================
    end else if (MACRO == NAME_FAKERAM7_64X256 && DEPTH <= 64) begin : g_fakeram7_64x256
      localparam integer MACRO_WIDTH = 256;
      localparam integer MACRO_ADDR_W = 6;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;

      wire [    PADDED_W-1:0] wdata_padded;
      // Read bits past WIDTH in the last column are left unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    PADDED_W-1:0] rdata_padded;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] addr_padded;
      genvar column;

      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
      assign addr_padded  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr_padded),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

      assign rdata = rdata_padded[WIDTH-1:0];

      // =========================================================================
      // No macro for this size
      // =========================================================================
    end else begin : g_unsupported
      // Elaboration stops here on purpose, because an array this large must
      // not be built from flip-flops.
      tmg_ram_sp_size_has_no_macro u_unsupported ();
    end
  endgenerate

endmodule

`default_nettype wire
