// ---------------------------------------------------------------------------
// tmg_bp_check.v : per-iteration G-matrix, CRC and flip tests
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_check (
    clk,
    rst_n,
    start,
    enable,
    flush,
    log2n,
    k,
    frozen,
    columns,
    constant,
    scrambled,
    rnti_cnt,
    rnti,
    iter_valid,
    iter_u,
    iter_x,
    busy,
    out_valid,
    out_iter,
    out_g_pass,
    out_crc_pass,
    out_flips,
    out_repeat,
    decided_u,
    decided_x,
    bits,
    held_frozen
);

  `include "tmg_defs.vh"

  localparam integer ITER_W = BP_ITER_W + 1;
  localparam integer CHUNK_W = LOG2N_MAX_DEC - 5;
  localparam integer COUNT_GROUP = 32;
  localparam integer COUNT_GROUPS = NMAX_DEC / COUNT_GROUP;
  localparam integer GROUP_COUNT_W = 6;

  input wire clk;
  input wire rst_n;
  // a job was accepted, its fields and tables are valid from the next cycle
  input wire start;
  // iterations are taken only while the job runs undecided
  input wire enable;
  input wire flush;
  input wire [LOG2N_W-1:0] log2n;
  input wire [K_W-1:0] k;
  input wire [NMAX_DEC-1:0] frozen;
  input wire [INFO_MAX*CRC24_W-1:0] columns;
  input wire [CRC24_W-1:0] constant;
  input wire scrambled;
  input wire [2:0] rnti_cnt;
  input wire [RNTI_MAX*RNTI_W-1:0] rnti;
  // decisions of the core
  input wire iter_valid;
  input wire [NMAX_DEC-1:0] iter_u;
  input wire [NMAX_DEC-1:0] iter_x;
  // the last iteration is still being checked
  output wire busy;
  // results of one iteration
  output wire out_valid;
  output wire [ITER_W-1:0] out_iter;
  output wire out_g_pass;
  output wire [RNTI_MAX-1:0] out_crc_pass;
  output wire [BP_FLIPS_W-1:0] out_flips;
  output wire out_repeat;
  output wire [NMAX_DEC-1:0] decided_u;
  output wire [NMAX_DEC-1:0] decided_x;
  output wire [INFO_MAX-1:0] bits;
  // frozen mask of the job, zero at and past N
  output wire [NMAX_DEC-1:0] held_frozen;

  // ===========================================================================
  // Job masks
  // ===========================================================================
  reg     [     NMAX_DEC-1:0] length_mask_reg;
  reg     [     NMAX_DEC-1:0] info_reg;
  reg                         masked_reg;
  reg     [      CHUNK_W-1:0] chunks_reg;
  wire    [     NMAX_DEC-1:0] info;
  wire    [LOG2N_MAX_DEC-1:0] length_minus_one;
  integer                     position;

  assign length_minus_one = ({{(LOG2N_MAX_DEC - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;

  always @(posedge clk) begin
    if (start) begin
      for (position = 0; position < NMAX_DEC; position = position + 1) begin
        length_mask_reg[position] <= (position <= length_minus_one);
      end
      chunks_reg <= length_minus_one[LOG2N_MAX_DEC-1:5];
    end
  end

  // The information mask is held for the job, so the set select of the
  // tables stays off the chunk and decision paths.
  always @(posedge clk) begin
    if (!rst_n) begin
      masked_reg <= 1'b0;
    end else begin
      masked_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (masked_reg) begin
      info_reg <= ~frozen & length_mask_reg;
    end
  end

  assign info = info_reg;
  assign held_frozen = ~info_reg & length_mask_reg;

  // ===========================================================================
  // Decisions and history
  // ===========================================================================
  reg  [NMAX_DEC-1:0] u_reg;
  reg  [NMAX_DEC-1:0] x_reg;
  reg  [NMAX_DEC-1:0] previous_reg;
  reg  [NMAX_DEC-1:0] before_previous_reg;
  reg  [  ITER_W-1:0] iter_reg;
  reg                 taken_reg;
  wire                take;

  assign take = enable && iter_valid;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      iter_reg  <= {ITER_W{1'b0}};
      taken_reg <= 1'b0;
    end else begin
      taken_reg <= take && !flush;
      if (take) begin
        iter_reg <= iter_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      u_reg               <= iter_u & info;
      x_reg               <= iter_x & length_mask_reg;
      previous_reg        <= u_reg;
      before_previous_reg <= previous_reg;
    end
  end

  assign decided_u = u_reg;
  assign decided_x = x_reg;

  // ===========================================================================
  // G-matrix test
  // ===========================================================================
  // Bits at and past N are zero, so the 512-point transform gives the N-point
  // one in its low N bits. The butterfly levels are split over two cycles.
  localparam integer HALF = 5;

  wire [(LOG2N_MAX_DEC+1)*NMAX_DEC-1:NMAX_DEC] transform;
  reg  [                         NMAX_DEC-1:0] half_reg;
  reg  [                         NMAX_DEC-1:0] transform_reg;
  reg                                          g_pass_reg;
  reg                                          halved_reg;
  reg                                          transformed_reg;
  genvar stage;
  genvar lower;

  generate
    for (stage = 0; stage < LOG2N_MAX_DEC; stage = stage + 1) begin : g_stage
      wire [NMAX_DEC-1:0] source;
      if (stage == 0) begin : g_decisions
        assign source = u_reg;
      end else if (stage == HALF) begin : g_registered
        assign source = half_reg;
      end else begin : g_previous
        assign source = transform[stage*NMAX_DEC+:NMAX_DEC];
      end
      for (lower = 0; lower < NMAX_DEC; lower = lower + 1) begin : g_position
        if (((lower >> stage) & 1) == 0) begin : g_sum
          assign transform[(stage+1)*NMAX_DEC+lower] = source[lower] ^ source[lower+(1<<stage)];
        end else begin : g_pass
          assign transform[(stage+1)*NMAX_DEC+lower] = source[lower];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      halved_reg      <= 1'b0;
      transformed_reg <= 1'b0;
    end else begin
      halved_reg      <= taken_reg;
      transformed_reg <= halved_reg;
    end
  end

  always @(posedge clk) begin
    if (taken_reg) begin
      half_reg <= transform[HALF*NMAX_DEC+:NMAX_DEC];
    end
    if (halved_reg) begin
      transform_reg <= transform[LOG2N_MAX_DEC*NMAX_DEC+:NMAX_DEC];
    end
    if (transformed_reg) begin
      g_pass_reg <= (transform_reg == x_reg);
    end
  end

  // ===========================================================================
  // Flip count and repeat test
  // ===========================================================================
  reg  [COUNT_GROUPS*GROUP_COUNT_W-1:0] group_count_reg;
  wire [COUNT_GROUPS*GROUP_COUNT_W-1:0] group_count;
  wire [                BP_FLIPS_W-1:0] flip_sum;
  reg  [                BP_FLIPS_W-1:0] flips_reg;
  reg                                   repeat_reg;
  reg                                   counted_reg;
  wire [                  NMAX_DEC-1:0] changed;
  genvar group;

  assign changed = u_reg ^ previous_reg;

  generate
    for (group = 0; group < COUNT_GROUPS; group = group + 1) begin : g_group
      tmg_bp_popcount #(
          .INPUTS(COUNT_GROUP),
          .IN_W  (1),
          .OUT_W (GROUP_COUNT_W)
      ) u_count (
          .values(changed[group*COUNT_GROUP+:COUNT_GROUP]),
          .sum   (group_count[group*GROUP_COUNT_W+:GROUP_COUNT_W])
      );
    end
  endgenerate

  tmg_bp_popcount #(
      .INPUTS(COUNT_GROUPS),
      .IN_W  (GROUP_COUNT_W),
      .OUT_W (BP_FLIPS_W)
  ) u_sum (
      .values(group_count_reg),
      .sum   (flip_sum)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      counted_reg <= 1'b0;
    end else begin
      counted_reg <= taken_reg;
    end
  end

  // The first iteration has no predecessor and counts K flips
  always @(posedge clk) begin
    if (taken_reg) begin
      group_count_reg <= group_count;
      repeat_reg      <= (u_reg == before_previous_reg) && (iter_reg >= 3);
    end
    if (counted_reg) begin
      flips_reg <= (iter_reg == 1) ? k[BP_FLIPS_W-1:0] : flip_sum;
    end
  end

  // ===========================================================================
  // CRC test
  // ===========================================================================
  wire crc_busy;

  tmg_bp_crc u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .go       (taken_reg),
      .chunks   (chunks_reg),
      .decisions(u_reg),
      .info     (info),
      .k        (k),
      .columns  (columns),
      .constant (constant),
      .scrambled(scrambled),
      .rnti_cnt (rnti_cnt),
      .rnti     (rnti),
      .busy     (crc_busy),
      .out_valid(out_valid),
      .out_pass (out_crc_pass),
      .bits     (bits)
  );

  // The CRC result comes last, and the other results wait in their registers
  assign busy       = taken_reg || crc_busy;
  assign out_iter   = iter_reg;
  assign out_g_pass = g_pass_reg;
  assign out_flips  = flips_reg;
  assign out_repeat = repeat_reg;

endmodule

`default_nettype wire
