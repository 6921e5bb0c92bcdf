// ---------------------------------------------------------------------------
// tmg_bp_crc.v : info-bit gather and CRC test per iteration
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_crc (
    clk,
    rst_n,
    flush,
    go,
    chunks,
    decisions,
    info,
    k,
    columns,
    constant,
    scrambled,
    rnti_cnt,
    rnti,
    busy,
    out_valid,
    out_pass,
    bits
);

  `include "tmg_defs.vh"

  localparam integer CHUNK = 32;
  localparam integer CHUNKS = NMAX_DEC / CHUNK;
  localparam integer CHUNK_W = LOG2N_MAX_DEC - 5;
  localparam integer RANK_W = 6;
  localparam integer BASE_W = 9;
  localparam integer GROUP = 8;
  localparam integer GROUPS = (INFO_MAX + GROUP - 1) / GROUP;
  localparam integer PADDED = GROUPS * GROUP;

  input wire clk;
  input wire rst_n;
  // drop the iteration in flight
  input wire flush;
  // decisions of a new iteration are in place
  input wire go;
  // chunks of 32 positions in the code, minus one
  input wire [CHUNK_W-1:0] chunks;
  input wire [NMAX_DEC-1:0] decisions;
  // information positions below N
  input wire [NMAX_DEC-1:0] info;
  input wire [K_W-1:0] k;
  input wire [INFO_MAX*CRC24_W-1:0] columns;
  input wire [CRC24_W-1:0] constant;
  input wire scrambled;
  input wire [2:0] rnti_cnt;
  input wire [RNTI_MAX*RNTI_W-1:0] rnti;
  // the decisions are still being read
  output wire busy;
  output wire out_valid;
  output wire [RNTI_MAX-1:0] out_pass;
  // info bits in decoding order, valid from out_valid to the next go
  output wire [INFO_MAX-1:0] bits;

  // ===========================================================================
  // Chunk sequence
  // ===========================================================================
  reg                reading_reg;
  reg  [CHUNK_W-1:0] chunk_reg;
  wire               chunk_valid;
  wire               chunk_first;
  wire               chunk_last;
  wire [CHUNK_W-1:0] chunk_index;

  // The chunk index is back at 0 whenever no iteration is read, so go does
  // not reach the chunk select.
  assign chunk_valid = go || reading_reg;
  assign chunk_index = chunk_reg;
  assign chunk_first = go;
  assign chunk_last  = (chunk_index == chunks);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      reading_reg <= 1'b0;
      chunk_reg   <= {CHUNK_W{1'b0}};
    end else if (chunk_valid) begin
      reading_reg <= !chunk_last;
      chunk_reg   <= chunk_last ? {CHUNK_W{1'b0}} : chunk_index + 1'b1;
    end
  end

  assign busy = chunk_valid;

  // ===========================================================================
  // Stage 1: chunk select and ranks of its information positions
  // ===========================================================================
  reg  [         CHUNK-1:0] s1_bits_reg;
  reg  [         CHUNK-1:0] s1_info_reg;
  reg  [  CHUNK*RANK_W-1:0] s1_rank_reg;
  reg                       s1_valid_reg;
  reg                       s1_first_reg;
  reg                       s1_last_reg;
  wire [         CHUNK-1:0] chunk_bits;
  wire [         CHUNK-1:0] chunk_info;
  wire [6*CHUNK*RANK_W-1:0] prefix;
  genvar level;
  genvar lane;

  assign chunk_bits = decisions[chunk_index*CHUNK+:CHUNK];
  assign chunk_info = info[chunk_index*CHUNK+:CHUNK];

  // Inclusive prefix counts, one adder level per power of two
  generate
    for (lane = 0; lane < CHUNK; lane = lane + 1) begin : g_prefix_in
      assign prefix[lane*RANK_W+:RANK_W] = {{(RANK_W - 1) {1'b0}}, chunk_info[lane]};
    end
    for (level = 1; level <= 5; level = level + 1) begin : g_prefix_level
      for (lane = 0; lane < CHUNK; lane = lane + 1) begin : g_prefix_lane
        localparam integer STEP = 1 << (level - 1);
        if (lane >= STEP) begin : g_add
          assign prefix[(level*CHUNK+lane)*RANK_W+:RANK_W] =
              prefix[((level-1)*CHUNK+lane)*RANK_W+:RANK_W] +
              prefix[((level-1)*CHUNK+lane-STEP)*RANK_W+:RANK_W];
        end else begin : g_keep
          assign prefix[(level*CHUNK+lane)*RANK_W+:RANK_W] =
              prefix[((level-1)*CHUNK+lane)*RANK_W+:RANK_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= chunk_valid;
    end
  end

  always @(posedge clk) begin
    if (chunk_valid) begin
      s1_bits_reg  <= chunk_bits & chunk_info;
      s1_info_reg  <= chunk_info;
      s1_rank_reg  <= prefix[5*CHUNK*RANK_W+:CHUNK*RANK_W];
      s1_first_reg <= chunk_first;
      s1_last_reg  <= chunk_last;
    end
  end

  // ===========================================================================
  // Stage 2: compaction of the information bits
  // ===========================================================================
  // The inclusive count of an information position is its rank plus one.
  reg     [ CHUNK-1:0] compact;
  reg     [ CHUNK-1:0] s2_bits_reg;
  reg     [RANK_W-1:0] s2_count_reg;
  reg                  s2_valid_reg;
  reg                  s2_first_reg;
  reg                  s2_last_reg;
  integer              out_lane;
  integer              in_lane;

  always @(*) begin
    compact = {CHUNK{1'b0}};
    for (out_lane = 0; out_lane < CHUNK; out_lane = out_lane + 1) begin
      for (in_lane = out_lane; in_lane < CHUNK; in_lane = in_lane + 1) begin
        if (s1_info_reg[in_lane] &&
            (s1_rank_reg[in_lane*RANK_W+:RANK_W] == out_lane[RANK_W-1:0] + 1'b1)) begin
          compact[out_lane] = compact[out_lane] | s1_bits_reg[in_lane];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_bits_reg  <= compact;
      s2_count_reg <= s1_rank_reg[(CHUNK-1)*RANK_W+:RANK_W];
      s2_first_reg <= s1_first_reg;
      s2_last_reg  <= s1_last_reg;
    end
  end

  // ===========================================================================
  // Stage 3: placement behind the bits of the earlier chunks
  // ===========================================================================
  reg  [INFO_MAX-1:0] bits_reg;
  reg  [  BASE_W-1:0] base_reg;
  reg                 s3_done_reg;
  wire [  BASE_W-1:0] base;
  wire [INFO_MAX-1:0] placed;

  assign base   = s2_first_reg ? {BASE_W{1'b0}} : base_reg;
  assign placed = {{(INFO_MAX - CHUNK) {1'b0}}, s2_bits_reg} << base;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_done_reg <= 1'b0;
    end else begin
      s3_done_reg <= s2_valid_reg && s2_last_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      bits_reg <= (s2_first_reg ? {INFO_MAX{1'b0}} : bits_reg) | placed;
      base_reg <= base + {{(BASE_W - RANK_W) {1'b0}}, s2_count_reg};
    end
  end

  assign bits = bits_reg;

  // ===========================================================================
  // Stage 4: masked column XOR in groups of eight
  // ===========================================================================
  reg     [        PADDED-1:0] limit_mask;
  reg     [GROUPS*CRC24_W-1:0] partial;
  reg     [GROUPS*CRC24_W-1:0] partial_reg;
  reg                          s4_valid_reg;
  reg                          s4_nonzero_reg;
  wire    [        PADDED-1:0] taken;
  integer                      entry;
  integer                      group;
  integer                      member;

  always @(*) begin
    for (entry = 0; entry < PADDED; entry = entry + 1) begin
      limit_mask[entry] = (entry < INFO_MAX) && (entry < k);
    end
  end

  assign taken = {{(PADDED - INFO_MAX) {1'b0}}, bits_reg} & limit_mask;

  always @(*) begin
    partial = {(GROUPS * CRC24_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        if ((group * GROUP + member < INFO_MAX) && taken[group*GROUP+member]) begin
          partial[group*CRC24_W+:CRC24_W] = partial[group*CRC24_W+:CRC24_W] ^
              columns[(group*GROUP+member)*CRC24_W+:CRC24_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_done_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_done_reg) begin
      partial_reg    <= partial;
      s4_nonzero_reg <= |taken;
    end
  end

  // ===========================================================================
  // Stage 5: syndrome
  // ===========================================================================
  reg [CRC24_W-1:0] syndrome;
  reg [CRC24_W-1:0] syndrome_reg;
  reg               s5_valid_reg;
  reg               s5_nonzero_reg;

  always @(*) begin
    syndrome = constant;
    for (group = 0; group < GROUPS; group = group + 1) begin
      syndrome = syndrome ^ partial_reg[group*CRC24_W+:CRC24_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      syndrome_reg   <= syndrome;
      s5_nonzero_reg <= s4_nonzero_reg;
    end
  end

  // ===========================================================================
  // Stage 6: pass per RNTI
  // ===========================================================================
  // The syndrome is the computed parity XOR the received one, so DCI passes
  // RNTI r when the scrambled part of the syndrome equals RNTI r bit-reversed.
  // PBCH fails on all-zero information bits, because its CRC has no leading
  // ones or scrambling and that word passes whatever the channel held.
  reg  [RNTI_MAX-1:0] pass_reg;
  reg                 s6_valid_reg;
  wire [RNTI_MAX-1:0] pass;
  genvar index;
  genvar position;

  generate
    for (index = 0; index < RNTI_MAX; index = index + 1) begin : g_rnti
      wire [RNTI_SCRAMBLED-1:0] reversed;
      for (position = 0; position < RNTI_SCRAMBLED; position = position + 1) begin : g_reverse
        assign reversed[position] = rnti[index*RNTI_W+RNTI_W-1-position];
      end
      if (index == 0) begin : g_first
        assign pass[index] = scrambled ?
            ((rnti_cnt > index) && (syndrome_reg == {reversed, 8'h00})) :
            ((syndrome_reg == {CRC24_W{1'b0}}) && s5_nonzero_reg);
      end else begin : g_other
        assign pass[index] = scrambled && (rnti_cnt > index) && (syndrome_reg == {reversed, 8'h00});
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s6_valid_reg <= 1'b0;
      pass_reg     <= {RNTI_MAX{1'b0}};
    end else begin
      s6_valid_reg <= s5_valid_reg;
      if (s5_valid_reg) begin
        pass_reg <= pass;
      end
    end
  end

  assign out_valid = s6_valid_reg;
  assign out_pass  = pass_reg;

endmodule

`default_nettype wire
