// ---------------------------------------------------------------------------
// tmg_ram_1r1w.v : one-read one-write RAM wrapper
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ram_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 128,
    parameter [8*24-1:0] MACRO = "fakeregfile_128x64",
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam integer REG_LIMIT_BITS = 4096;
  localparam integer BITS = DEPTH * WIDTH;
  localparam [8*24-1:0] NAME_FAKEREGFILE_128X64 = "fakeregfile_128x64";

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
          if (raddr == entry[ADDR_W-1:0]) begin
            read_word = mem[entry];
          end
        end
      end

      // A read of the address being written returns the old word, as the
      // macro does.
      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= read_word;
        end
      end

      assign rdata = rdata_reg;

      // =========================================================================
      // fakeregfile_128x64 columns
      // =========================================================================
    end else if (MACRO == NAME_FAKEREGFILE_128X64 && DEPTH <= 128) begin : g_fakeregfile_128x64
      localparam integer MACRO_WIDTH = 64;
      localparam integer MACRO_ADDR_W = 7;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;

      wire [    PADDED_W-1:0] wdata_padded;
      // Read bits past WIDTH in the last column are left unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    PADDED_W-1:0] rdata_padded;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] raddr_padded;
      wire [MACRO_ADDR_W-1:0] waddr_padded;
      genvar column;

      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
      assign raddr_padded = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      assign waddr_padded = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re),
            .wen_in   (we),
            .raddr_in (raddr_padded),
            .waddr_in (waddr_padded),
            .wdata_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

      assign rdata = rdata_padded[WIDTH-1:0];

      // =========================================================================
      // No macro for this size
      // =========================================================================
    end else begin : g_unsupported
      // Elaboration stops here on purpose, because an array this large must
      // not be built from flip-flops.
      tmg_ram_1r1w_size_has_no_macro u_unsupported ();
    end
  endgenerate

endmodule

`default_nettype wire
