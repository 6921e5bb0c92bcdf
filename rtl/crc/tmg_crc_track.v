// ---------------------------------------------------------------------------
// tmg_crc_track.v : distributed CRC24C state of every SCL path
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_crc_track #(
    parameter integer PATHS   = 8,
    parameter integer PATH_W  = 3,
    parameter integer FAST    = 32,
    parameter integer ENTRY_W = 34,
    parameter integer RNTIS   = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // job start
    input  wire                    start,
    input  wire [            23:0] start_constant,
    input  wire                    start_scrambled,
    input  wire [             2:0] start_rnti_count,
    // leaf fold: origin slots, information bits and their entries
    input  wire                    fin_valid,
    input  wire [PATHS*PATH_W-1:0] fin_origin,
    input  wire [  PATHS*FAST-1:0] fin_info,
    input  wire [             5:0] fin_count,
    input  wire [FAST*ENTRY_W-1:0] fin_entries,
    // check result, one cycle after the fold
    output wire                    kill_valid,
    output wire [       PATHS-1:0] kill_mask,
    output wire [ PATHS*RNTIS-1:0] alive
);

  localparam [4:0] SCRAMBLED_FROM = 5'd8;
  localparam [RNTIS-1:0] FIRST_RNTI = {{(RNTIS - 1) {1'b0}}, 1'b1};

  // Entry fields: {IS_CRC, parity index, column, RNTI bits of that parity bit}
  localparam integer E_CRC = ENTRY_W - 1;
  localparam integer E_INDEX = ENTRY_W - 6;
  localparam integer E_COLUMN = RNTIS;

  reg  [           23:0] accumulator_reg [0:PATHS-1];
  reg  [      RNTIS-1:0] alive_reg       [0:PATHS-1];
  reg                    scrambled_reg;
  reg                    check_reg;
  reg  [       FAST-1:0] check_crc_reg;
  reg  [     FAST*5-1:0] check_index_reg;
  reg  [ FAST*RNTIS-1:0] check_rnti_reg;
  reg  [ PATHS*FAST-1:0] check_info_reg;
  wire [       FAST-1:0] in_leaf;
  wire [PATHS*RNTIS-1:0] cleared;
  wire [      PATHS-1:0] dead;
  genvar path;
  genvar entry;

  assign in_leaf = ~({FAST{1'b1}} << fin_count);

  always @(posedge clk) begin
    if (start) begin
      scrambled_reg <= start_scrambled;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      check_reg <= 1'b0;
    end else begin
      check_reg <= fin_valid;
    end
  end

  // Entry fields of the check, kept after the leaf's entries are released
  generate
    for (entry = 0; entry < FAST; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (fin_valid) begin
          check_crc_reg[entry]               <= in_leaf[entry] && fin_entries[entry*ENTRY_W+E_CRC];
          check_index_reg[entry*5+:5]        <= fin_entries[entry*ENTRY_W+E_INDEX+:5];
          check_rnti_reg[entry*RNTIS+:RNTIS] <= fin_entries[entry*ENTRY_W+:RNTIS];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Fold: copy from the origin and add the columns of the payload ones
  // ===========================================================================
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_fold
      wire    [PATH_W-1:0] origin;
      wire    [  FAST-1:0] info;
      reg     [      23:0] folded;
      integer              position;

      assign origin = fin_origin[path*PATH_W+:PATH_W];
      assign info   = fin_info[path*FAST+:FAST];

      always @(*) begin
        folded = accumulator_reg[origin];
        for (position = 0; position < FAST; position = position + 1) begin
          if (in_leaf[position] && info[position] && !fin_entries[position*ENTRY_W+E_CRC]) begin
            folded = folded ^ fin_entries[position*ENTRY_W+E_COLUMN+:24];
          end
        end
      end

      always @(posedge clk) begin
        if (start) begin
          accumulator_reg[path] <= start_constant;
          alive_reg[path] <= start_scrambled ? ((4'd1 << start_rnti_count) - 4'd1) : FIRST_RNTI;
        end else if (fin_valid) begin
          accumulator_reg[path]           <= folded;
          alive_reg[path]                 <= alive_reg[origin];
          check_info_reg[path*FAST+:FAST] <= info;
        end else if (check_reg) begin
          alive_reg[path] <= alive_reg[path] & ~cleared[path*RNTIS+:RNTIS];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Check: parity bits of the leaf against the folded accumulator
  // ===========================================================================
  // The alive mask is the path's mark. An unscrambled parity bit that fails
  // clears all of it, and a scrambled one clears the RNTIs it contradicts. A
  // job without RNTIs carries one mask bit. A path with an empty mask is dead
  // and stays dead, because its children copy the mask.
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_check
      reg     [RNTIS-1:0] contradicted;
      reg                 failed;
      reg                 expected;
      reg                 scrambled;
      reg     [      4:0] parity;
      wire    [     31:0] padded;
      integer             position;
      integer             rnti;

      // Payload entries carry indexes past 23, but only parity entries are read
      assign padded = {8'd0, accumulator_reg[path]};

      always @(*) begin
        contradicted = {RNTIS{1'b0}};
        failed       = 1'b0;
        for (position = 0; position < FAST; position = position + 1) begin
          parity    = check_index_reg[position*5+:5];
          expected  = padded[parity];
          scrambled = scrambled_reg && (parity >= SCRAMBLED_FROM);
          if (check_crc_reg[position]) begin
            if (!scrambled && (check_info_reg[path*FAST+position] != expected)) begin
              failed = 1'b1;
            end
            for (rnti = 0; rnti < RNTIS; rnti = rnti + 1) begin
              if (scrambled && (check_info_reg[path*FAST+position] !=
                  (expected ^ check_rnti_reg[position*RNTIS+rnti]))) begin
                contradicted[rnti] = 1'b1;
              end
            end
          end
        end
      end

      assign cleared[path*RNTIS+:RNTIS] = failed ? {RNTIS{1'b1}} : contradicted;
      assign dead[path] = ((alive_reg[path] & ~cleared[path*RNTIS+:RNTIS]) == {RNTIS{1'b0}});
      assign alive[path*RNTIS+:RNTIS] = alive_reg[path];
    end
  endgenerate

  assign kill_valid = check_reg;
  assign kill_mask  = dead;

endmodule

`default_nettype wire
