// ---------------------------------------------------------------------------
// tmg_bp_perturb.v : channel perturbation of an extra BP attempt
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_perturb (
    clk,
    rst_n,
    start,
    log2n,
    k,
    e,
    attempt,
    seed,
    amp,
    in_valid,
    in_row,
    in_data,
    out_valid,
    out_row,
    out_data,
    busy
);

  `include "tmg_defs.vh"

  localparam integer HASH_W = 16;
  localparam integer POSITION_W = ROW_W + 4;
  localparam integer BLOCK_W = 5;
  localparam integer INDEX_W = 10;
  localparam integer TRI_W = 6;
  localparam integer PRODUCT_W = 4 + BP_AMP_W;
  localparam integer SUM_W = CH_LLR_W + 1;
  localparam integer STAGES = 5;
  localparam [PRODUCT_W-1:0] ROUNDING = 8;

  localparam signed [SUM_W-1:0] SUM_MAX = 31;
  localparam [CH_LLR_W-1:0] LLR_MAX = 6'd31;
  localparam [CH_LLR_W-1:0] LLR_MIN = -6'sd31;

  localparam [1:0] FIXED_NONE = 2'd0;
  localparam [1:0] FIXED_PUNCTURED = 2'd1;
  localparam [1:0] FIXED_SHORTENED = 2'd2;

  input wire clk;
  input wire rst_n;
  // a job or an attempt begins, the pipeline empties
  input wire start;
  input wire [LOG2N_W-1:0] log2n;
  input wire [K_W-1:0] k;
  input wire [E_W-1:0] e;
  input wire [BP_LIST_W-1:0] attempt;
  input wire [BP_SEED_W-1:0] seed;
  input wire [BP_AMP_W-1:0] amp;
  // rows from the store
  input wire in_valid;
  input wire [ROW_W-1:0] in_row;
  input wire [ROW_DATA_W-1:0] in_data;
  // the same rows, STAGES cycles later
  output wire out_valid;
  output wire [ROW_W-1:0] out_row;
  output wire [ROW_DATA_W-1:0] out_data;
  output wire busy;

  // ===========================================================================
  // Fixed-position rule of the job
  // ===========================================================================
  // Taken from the job registers one cycle after the start, which is before
  // the first row can reach the compare in the second stage.
  reg  [        1:0] fixed_mode_reg;
  reg  [INDEX_W-1:0] fixed_bound_reg;
  reg                settle_reg;
  wire [    E_W+3:0] seven_e;
  wire [    E_W+3:0] sixteen_k;
  wire [  INDEX_W:0] length;

  assign length = {{INDEX_W{1'b0}}, 1'b1} << log2n;
  assign seven_e = ({4'd0, e} << 3) - {4'd0, e};
  assign sixteen_k = {{(E_W + 4 - K_W - 4) {1'b0}}, k, 4'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 1'b0;
    end else begin
      settle_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fixed_mode_reg  <= FIXED_NONE;
      fixed_bound_reg <= {INDEX_W{1'b0}};
    end else if (settle_reg) begin
      if ({{(E_W - INDEX_W - 1) {1'b0}}, length} <= e) begin
        fixed_mode_reg  <= FIXED_NONE;
        fixed_bound_reg <= {INDEX_W{1'b0}};
      end else if (sixteen_k <= seven_e) begin
        fixed_mode_reg  <= FIXED_PUNCTURED;
        fixed_bound_reg <= length[INDEX_W-1:0] - e[INDEX_W-1:0];
      end else begin
        fixed_mode_reg  <= FIXED_SHORTENED;
        fixed_bound_reg <= e[INDEX_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Stage valids
  // ===========================================================================
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  // ===========================================================================
  // Row data through the stages
  // ===========================================================================
  reg [ROW_DATA_W-1:0] data_1_reg;
  reg [ROW_DATA_W-1:0] data_2_reg;
  reg [ROW_DATA_W-1:0] data_3_reg;
  reg [ROW_DATA_W-1:0] data_4_reg;
  reg [ROW_DATA_W-1:0] data_5_reg;
  reg [     ROW_W-1:0] row_1_reg;
  reg [     ROW_W-1:0] row_2_reg;
  reg [     ROW_W-1:0] row_3_reg;
  reg [     ROW_W-1:0] row_4_reg;
  reg [     ROW_W-1:0] row_5_reg;
  reg [  ROW_LLRS-1:0] fixed_2_reg;
  reg [  ROW_LLRS-1:0] fixed_3_reg;
  reg [  ROW_LLRS-1:0] fixed_4_reg;
  reg                  enabled_reg;

  always @(posedge clk) begin
    data_1_reg  <= in_data;
    data_2_reg  <= data_1_reg;
    data_3_reg  <= data_2_reg;
    data_4_reg  <= data_3_reg;
    row_1_reg   <= in_row;
    row_2_reg   <= row_1_reg;
    row_3_reg   <= row_2_reg;
    row_4_reg   <= row_3_reg;
    row_5_reg   <= row_4_reg;
    fixed_3_reg <= fixed_2_reg;
    fixed_4_reg <= fixed_3_reg;
  end

  // Attempt 0 is loaded as stored
  always @(posedge clk) begin
    if (!rst_n) begin
      enabled_reg <= 1'b0;
    end else begin
      enabled_reg <= (attempt != {BP_LIST_W{1'b0}});
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < ROW_LLRS; lane = lane + 1) begin : g_lane
      // Stage 1: first hash round, sub-block of the position
      localparam [3:0] LANE = lane;
      wire [POSITION_W-1:0] position;
      wire [    HASH_W-1:0] word_0;
      wire [    HASH_W-1:0] word_1;
      // Only the low five bits of the shifted position name a sub-block
      /* verilator lint_off UNUSEDSIGNAL */
      wire [POSITION_W-1:0] block_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [   BLOCK_W-1:0] block;
      wire [   BLOCK_W-1:0] pattern_index;
      wire [   INDEX_W-1:0] offset_mask;
      wire [   INDEX_W-1:0] index;
      reg  [    HASH_W-1:0] word_1_reg;
      reg  [   INDEX_W-1:0] index_reg;

      assign position = {in_row, LANE};
      assign word_0 = {5'd0, attempt, position} ^ seed;
      assign word_1 = (word_0 + {word_0[HASH_W-1-BP_HASH_ROT1:0], word_0[HASH_W-1-:BP_HASH_ROT1]})
          ^ BP_HASH_C1;
      assign block_wide = position >> (log2n - 4'd5);
      assign block = block_wide[BLOCK_W-1:0];
      assign offset_mask = ({{(INDEX_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd5)) - 1'b1;
      assign index = ({{(INDEX_W - BLOCK_W) {1'b0}}, pattern_index} << (log2n - 4'd5)) |
          ({1'b0, position} & offset_mask);

      tmg_subblock_rom u_pattern (
          .block (block),
          .source(pattern_index)
      );

      always @(posedge clk) begin
        word_1_reg <= word_1;
        index_reg  <= index;
      end

      // Stage 2: second round, fixed-position compare
      wire [HASH_W-1:0] word_2;
      reg  [HASH_W-1:0] word_2_reg;

      assign word_2 = (word_1_reg +
          {word_1_reg[HASH_W-1-BP_HASH_ROT2:0], word_1_reg[HASH_W-1-:BP_HASH_ROT2]}) ^ BP_HASH_C2;

      always @(posedge clk) begin
        word_2_reg <= word_2;
        fixed_2_reg[lane] <=
            ((fixed_mode_reg == FIXED_PUNCTURED) && (index_reg < fixed_bound_reg)) ||
            ((fixed_mode_reg == FIXED_SHORTENED) && (index_reg >= fixed_bound_reg));
      end

      // Stage 3: third round
      wire [HASH_W-1:0] word_3;
      reg  [HASH_W-1:0] word_3_reg;

      assign word_3 = (word_2_reg +
          {word_2_reg[HASH_W-1-BP_HASH_ROT3:0], word_2_reg[HASH_W-1-:BP_HASH_ROT3]}) ^ BP_HASH_C3;

      always @(posedge clk) begin
        word_3_reg <= word_3;
      end

      // Stage 4: triangular value, scaled by the amplitude
      wire [          3:0] uniform_1;
      wire [          3:0] uniform_2;
      wire [    TRI_W-1:0] triangle;
      wire                 negative;
      wire [          3:0] magnitude;
      wire [PRODUCT_W-1:0] product;
      // The low four bits are the rounded-off fraction
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PRODUCT_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [ CH_LLR_W-2:0] offset_reg;
      reg                  negative_reg;

      assign uniform_1 = word_3_reg[3:0] ^ word_3_reg[11:8];
      assign uniform_2 = word_3_reg[7:4] ^ word_3_reg[15:12];
      assign triangle  = {2'd0, uniform_1} + {2'd0, uniform_2} - 6'd15;
      assign negative  = triangle[TRI_W-1];
      assign magnitude = negative ? (4'd0 - triangle[3:0]) : triangle[3:0];
      assign product   = magnitude * amp;
      assign rounded   = product + ROUNDING;

      always @(posedge clk) begin
        offset_reg   <= rounded[PRODUCT_W-1:4];
        negative_reg <= negative;
      end

      // Stage 5: saturating add, fixed positions and attempt 0 pass through
      wire [CH_LLR_W-1:0] value;
      wire [   SUM_W-1:0] sum;
      wire [CH_LLR_W-1:0] saturated;

      assign value = data_4_reg[lane*CH_LLR_W+:CH_LLR_W];
      assign sum = negative_reg ?
          ({value[CH_LLR_W-1], value} - {2'd0, offset_reg}) :
          ({value[CH_LLR_W-1], value} + {2'd0, offset_reg});
      assign saturated = ($signed(
          sum
      ) > SUM_MAX) ? LLR_MAX : ($signed(
          sum
      ) < -SUM_MAX) ? LLR_MIN : sum[CH_LLR_W-1:0];

      always @(posedge clk) begin
        data_5_reg[lane*CH_LLR_W+:CH_LLR_W] <=
            (enabled_reg && !fixed_4_reg[lane]) ? saturated : value;
      end
    end
  endgenerate

  assign out_valid = valid_reg[STAGES-1];
  assign out_row   = row_5_reg;
  assign out_data  = data_5_reg;
  assign busy      = |valid_reg;

endmodule

`default_nettype wire
