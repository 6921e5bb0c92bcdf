// ---------------------------------------------------------------------------
// tmg_codecon_frozen.v : frozen-set scan of the reliability sequence
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_codecon_frozen (
    clk,
    rst_n,
    start,
    start_log2n,
    start_k,
    start_k_mode,
    start_e,
    start_npc,
    start_pc_wm,
    done,
    group,
    group_frozen,
    pc_positions
);

  `include "tmg_defs.vh"

  localparam integer LANES = 16;
  localparam integer VALUE_W = 10;
  localparam integer SEQ_ROW_W = 6;
  localparam integer BLOCK_W = 5;
  localparam integer SHIFT_W = 3;
  localparam integer N_W = 11;
  localparam integer COUNT_W = 5;
  localparam integer MASK_W = NMAX_ENC;
  localparam integer GROUP_W = 4;
  localparam integer INDEX_W = 10;
  localparam integer WEIGHT_W = 4;
  localparam integer NPC_W = 2;
  localparam integer PC_MAX = 3;
  localparam integer BACK_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_BASE = LOG2N_MIN[SHIFT_W-1:0];
  localparam [K_W-1:0] LANES_WIDE = LANES[K_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [LOG2N_W-1:0] start_log2n;
  input wire [K_W-1:0] start_k;
  input wire [K_W-1:0] start_k_mode;
  input wire [E_W-1:0] start_e;
  input wire [NPC_W-1:0] start_npc;
  input wire start_pc_wm;

  output wire done;
  input wire [GROUP_W-1:0] group;
  output wire [TBL_LANES*ROW_LLRS-1:0] group_frozen;
  output wire [PC_MAX*VALUE_W-1:0] pc_positions;

  integer               lane;

  // ===========================================================================
  // Code parameters
  // ===========================================================================
  // Rate-matching thresholds are taken at the start, so the scan compares
  // every position against registered limits only.
  reg     [SHIFT_W-1:0] shift_reg;
  reg     [    N_W-1:0] n_reg;
  reg                   puncture_reg;
  reg                   shorten_reg;
  reg     [VALUE_W-1:0] limit_reg;
  reg     [VALUE_W-1:0] low_limit_reg;
  reg     [VALUE_W-1:0] low_mask_reg;
  reg     [  NPC_W-1:0] npc_reg;
  reg                   pc_wm_reg;
  reg     [  NPC_W-1:0] pc_back_reg;

  wire    [    N_W-1:0] start_n;
  wire    [VALUE_W-1:0] start_n_half;
  wire    [VALUE_W-1:0] start_n_quarter;
  wire    [VALUE_W-1:0] start_n_sixteenth;
  wire                  start_repetition;
  wire    [  E_W+3-1:0] start_k_times_16;
  wire    [  E_W+3-1:0] start_e_times_7;
  wire                  start_puncture;
  wire    [VALUE_W-1:0] start_three_quarters;
  wire    [VALUE_W-1:0] start_nine_sixteenths;
  wire    [VALUE_W-1:0] start_low_limit;
  wire    [VALUE_W-1:0] start_limit;

  assign start_n = {{(N_W - 1) {1'b0}}, 1'b1} << start_log2n;
  assign start_n_half = start_n[N_W-1:1];
  assign start_n_quarter = {1'b0, start_n[N_W-1:2]};
  assign start_n_sixteenth = {3'b0, start_n[N_W-1:4]};
  assign start_repetition = {{(E_W - N_W) {1'b0}}, start_n} <= start_e;
  assign start_k_times_16 = {{(E_W - K_W - 1) {1'b0}}, start_k_mode, 4'd0};
  assign start_e_times_7 = {start_e, 3'd0} - {3'd0, start_e};
  assign start_puncture = !start_repetition && (start_k_times_16 <= start_e_times_7);
  assign start_three_quarters = start_n_half + start_n_quarter;
  assign start_nine_sixteenths = start_n_half + start_n_sixteenth;

  // ceil(3N/4 - E/2) and ceil(9N/16 - E/4), with N/4 and N/16 whole
  assign start_low_limit = (start_e >= {{(E_W - VALUE_W) {1'b0}}, start_three_quarters})
      ? start_three_quarters - start_e[VALUE_W:1]
      : start_nine_sixteenths - start_e[VALUE_W+1:2];

  // Punctured below N - E, shortened from E up
  assign start_limit = start_puncture ? start_n[VALUE_W-1:0] - start_e[VALUE_W-1:0]
                                      : start_e[VALUE_W-1:0];

  always @(posedge clk) begin
    if (start) begin
      shift_reg <= start_log2n[SHIFT_W-1:0] - SHIFT_BASE;
      n_reg <= start_n;
      puncture_reg <= start_puncture;
      shorten_reg <= !start_repetition && !start_puncture;
      limit_reg <= start_limit;
      low_limit_reg <= start_puncture ? start_low_limit : {VALUE_W{1'b0}};
      low_mask_reg <= {{(VALUE_W - N_W + LOG2N_MIN) {1'b0}}, start_n[N_W-1:LOG2N_MIN]} - 1'b1;
      npc_reg <= start_npc;
      pc_wm_reg <= start_pc_wm;
      pc_back_reg <= start_npc - {{(NPC_W - 1) {1'b0}}, start_pc_wm};
    end
  end

  // ===========================================================================
  // Row issue
  // ===========================================================================
  // Rows are read from the most reliable end. The scan stops once K
  // positions are found, and rows still in flight then select nothing.
  reg  [    SEQ_ROW_W-1:0] seq_row_reg;
  reg                      issue_reg;
  reg                      active_reg;
  reg  [          K_W-1:0] remaining_reg;
  reg  [          K_W-1:0] remaining_next;
  wire [    SEQ_ROW_W-1:0] top_row;
  wire [LANES*VALUE_W-1:0] seq_data;
  wire                     issue;

  tmg_relseq_rom u_relseq_rom (
      .row     (seq_row_reg),
      .row_data(seq_data),
      .log2n   (start_log2n),
      .top_row (top_row)
  );

  assign issue = issue_reg && (remaining_reg != {K_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
    end else if (start) begin
      issue_reg <= 1'b1;
    end else if (issue && (seq_row_reg == {SEQ_ROW_W{1'b0}})) begin
      issue_reg <= 1'b0;
    end else if (remaining_reg == {K_W{1'b0}}) begin
      issue_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      seq_row_reg <= top_row;
    end else if (issue) begin
      seq_row_reg <= seq_row_reg - 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1: sequence row
  // ===========================================================================
  reg                     read_valid_reg;
  reg [LANES*VALUE_W-1:0] read_value_reg;

  always @(posedge clk) begin
    read_value_reg <= seq_data;
  end

  // ===========================================================================
  // Stage 2: sub-block of each position
  // ===========================================================================
  reg                      block_valid_reg;
  reg  [LANES*VALUE_W-1:0] block_value_reg;
  reg  [LANES*BLOCK_W-1:0] block_source_reg;
  reg  [        LANES-1:0] block_in_range_reg;
  reg  [LANES*BLOCK_W-1:0] block_index;
  reg  [      VALUE_W-1:0] read_position;
  reg  [        LANES-1:0] block_in_range;
  wire [LANES*BLOCK_W-1:0] block_source;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      read_position = read_value_reg[lane*VALUE_W+:VALUE_W];
      case (shift_reg)
        3'd0: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[4:0];
        3'd1: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[5:1];
        3'd2: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[6:2];
        3'd3: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[7:3];
        3'd4: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[8:4];
        default: block_index[lane*BLOCK_W+:BLOCK_W] = read_position[9:5];
      endcase
      block_in_range[lane] = {1'b0, read_value_reg[lane*VALUE_W+:VALUE_W]} < n_reg;
    end
  end

  genvar sub;
  generate
    for (sub = 0; sub < LANES; sub = sub + 1) begin : g_subblock
      tmg_subblock_rom u_subblock_rom (
          .block (block_index[sub*BLOCK_W+:BLOCK_W]),
          .source(block_source[sub*BLOCK_W+:BLOCK_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    block_value_reg    <= read_value_reg;
    block_source_reg   <= block_source;
    block_in_range_reg <= block_in_range;
  end

  // ===========================================================================
  // Stage 3: pre-frozen positions
  // ===========================================================================
  // A position u is punctured or shortened when its circular-buffer index
  // k = J^-1(u) lies in the removed range.
  reg                     qualify_valid_reg;
  reg [LANES*VALUE_W-1:0] qualify_value_reg;
  reg [        LANES-1:0] qualify_reg;
  reg [        LANES-1:0] qualify;
  reg [      VALUE_W-1:0] position;
  reg [      VALUE_W-1:0] buffer_index;
  reg                     prefrozen;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      position = block_value_reg[lane*VALUE_W+:VALUE_W];
      buffer_index = ({{(VALUE_W - BLOCK_W) {1'b0}}, block_source_reg[lane*BLOCK_W+:BLOCK_W]}
                      << shift_reg) | (position & low_mask_reg);
      prefrozen = (puncture_reg && ((buffer_index < limit_reg) || (position < low_limit_reg)))
               || (shorten_reg && (buffer_index >= limit_reg));
      qualify[lane] = block_in_range_reg[lane] && !prefrozen;
    end
  end

  always @(posedge clk) begin
    qualify_value_reg <= block_value_reg;
    qualify_reg       <= qualify;
  end

  // ===========================================================================
  // Stage 4: rank within the row
  // ===========================================================================
  // Lane 15 is the most reliable, so a lane's rank counts the qualified
  // lanes above it. The suffix sums form a four-level prefix tree.
  reg                      rank_valid_reg;
  reg [ LANES*VALUE_W-1:0] rank_value_reg;
  reg [         LANES-1:0] rank_qualify_reg;
  reg [ LANES*COUNT_W-1:0] rank_above_reg;
  reg [       COUNT_W-1:0] rank_total_reg;
  reg [LANES*WEIGHT_W-1:0] rank_weight_reg;
  reg [LANES*WEIGHT_W-1:0] weight;
  reg [ LANES*COUNT_W-1:0] suffix_1;
  reg [ LANES*COUNT_W-1:0] suffix_2;
  reg [ LANES*COUNT_W-1:0] suffix_4;
  reg [ LANES*COUNT_W-1:0] suffix_8;
  reg [ LANES*COUNT_W-1:0] suffix_16;
  reg [ LANES*COUNT_W-1:0] above;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      suffix_1[lane*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, qualify_reg[lane]};
    end
    suffix_2 = suffix_1;
    for (lane = 0; lane + 1 < LANES; lane = lane + 1) begin
      suffix_2[lane*COUNT_W+:COUNT_W] = suffix_1[lane*COUNT_W+:COUNT_W]
          + suffix_1[(lane+1)*COUNT_W+:COUNT_W];
    end
    suffix_4 = suffix_2;
    for (lane = 0; lane + 2 < LANES; lane = lane + 1) begin
      suffix_4[lane*COUNT_W+:COUNT_W] = suffix_2[lane*COUNT_W+:COUNT_W]
          + suffix_2[(lane+2)*COUNT_W+:COUNT_W];
    end
    suffix_8 = suffix_4;
    for (lane = 0; lane + 4 < LANES; lane = lane + 1) begin
      suffix_8[lane*COUNT_W+:COUNT_W] = suffix_4[lane*COUNT_W+:COUNT_W]
          + suffix_4[(lane+4)*COUNT_W+:COUNT_W];
    end
    suffix_16 = suffix_8;
    for (lane = 0; lane + 8 < LANES; lane = lane + 1) begin
      suffix_16[lane*COUNT_W+:COUNT_W] = suffix_8[lane*COUNT_W+:COUNT_W]
          + suffix_8[(lane+8)*COUNT_W+:COUNT_W];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      above[lane*COUNT_W+:COUNT_W] = suffix_16[lane*COUNT_W+:COUNT_W]
          - {{(COUNT_W - 1) {1'b0}}, qualify_reg[lane]};
    end
  end

  // Row weight exponent of each position, for the PC bit of minimum weight
  integer bit_index;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      weight[lane*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
      for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin
        weight[lane*WEIGHT_W+:WEIGHT_W] = weight[lane*WEIGHT_W+:WEIGHT_W]
            + {{(WEIGHT_W - 1) {1'b0}}, qualify_value_reg[lane*VALUE_W+bit_index]};
      end
    end
  end

  always @(posedge clk) begin
    rank_value_reg   <= qualify_value_reg;
    rank_qualify_reg <= qualify_reg;
    rank_above_reg   <= above;
    rank_total_reg   <= suffix_16[COUNT_W-1:0];
    rank_weight_reg  <= weight;
  end

  // ===========================================================================
  // Stage 5: information positions
  // ===========================================================================
  reg  [LANES*VALUE_W-1:0] select_value_reg;
  reg  [        LANES-1:0] select_info_reg;
  reg  [        LANES-1:0] select_info;
  wire                     remaining_wide;

  assign remaining_wide = remaining_reg >= LANES_WIDE;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      select_info[lane] = rank_valid_reg && rank_qualify_reg[lane]
          && (remaining_wide || (rank_above_reg[lane*COUNT_W+:COUNT_W] < remaining_reg[COUNT_W-1:0]));
    end
    remaining_next = remaining_reg;
    if (rank_valid_reg) begin
      if (remaining_reg > {{(K_W - COUNT_W) {1'b0}}, rank_total_reg}) begin
        remaining_next = remaining_reg - {{(K_W - COUNT_W) {1'b0}}, rank_total_reg};
      end else begin
        remaining_next = {K_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      remaining_reg <= start_k;
    end else begin
      remaining_reg <= remaining_next;
    end
  end

  always @(posedge clk) begin
    select_value_reg <= rank_value_reg;
  end

  // ===========================================================================
  // Stage 5: parity-check positions
  // ===========================================================================
  // A selected lane is the back-th position counted from the least reliable
  // end of the information set. The n_PC - n_PC_wm last ones carry PC bits.
  // The n_PC_wm bit goes to the K most reliable position of smallest row
  // weight, the most reliable one on a tie, so a later row replaces the
  // running choice only with a strictly smaller weight.
  reg     [        BACK_W-1:0] remaining_small;
  reg     [        BACK_W-1:0] back;
  reg     [        PC_MAX-1:0] slot_hit;
  reg     [PC_MAX*VALUE_W-1:0] slot_value;
  reg     [         LANES-1:0] top_lane;
  reg                          row_best_found;
  reg     [      WEIGHT_W-1:0] row_best_weight;
  reg     [       VALUE_W-1:0] row_best_value;
  reg     [PC_MAX*VALUE_W-1:0] pc_slot_reg;
  reg                          wm_row_valid_reg;
  reg                          wm_lane_valid_reg;
  reg     [         LANES-1:0] wm_lane_reg;
  reg     [LANES*WEIGHT_W-1:0] wm_lane_weight_reg;
  reg     [ LANES*VALUE_W-1:0] wm_lane_value_reg;
  reg     [      WEIGHT_W-1:0] wm_row_weight_reg;
  reg     [       VALUE_W-1:0] wm_row_value_reg;
  reg                          wm_found_reg;
  reg     [      WEIGHT_W-1:0] wm_weight_reg;
  reg     [       VALUE_W-1:0] wm_value_reg;
  integer                      slot;
  integer                      level;
  reg     [         LANES-1:0] tree_valid;
  reg     [LANES*WEIGHT_W-1:0] tree_weight;
  reg     [ LANES*VALUE_W-1:0] tree_value;

  always @(*) begin
    remaining_small = (remaining_reg >= {{(K_W - BACK_W) {1'b0}}, {BACK_W{1'b1}}})
        ? {BACK_W{1'b1}} : remaining_reg[BACK_W-1:0];
    slot_hit = {PC_MAX{1'b0}};
    slot_value = {(PC_MAX * VALUE_W) {1'b0}};
    top_lane = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      back = remaining_small - {{(BACK_W - COUNT_W) {1'b0}}, rank_above_reg[lane*COUNT_W+:COUNT_W]};
      for (slot = 0; slot < PC_MAX; slot = slot + 1) begin
        if (select_info[lane] && (back == slot[BACK_W-1:0] + 1'b1) && (slot[NPC_W-1:0] < pc_back_reg)) begin
          slot_hit[slot] = 1'b1;
          slot_value[slot*VALUE_W+:VALUE_W] = slot_value[slot*VALUE_W+:VALUE_W]
              | rank_value_reg[lane*VALUE_W+:VALUE_W];
        end
      end
      top_lane[lane] = select_info[lane] && (back > {{(BACK_W - NPC_W) {1'b0}}, npc_reg});
    end

    // Pairwise tree, the upper (more reliable) lane wins a tie
    tree_valid  = wm_lane_reg;
    tree_weight = wm_lane_weight_reg;
    tree_value  = wm_lane_value_reg;
    for (level = 1; level < LANES; level = level * 2) begin
      for (lane = 0; lane + level < LANES; lane = lane + 2 * level) begin
        if (tree_valid[lane+level] && (!tree_valid[lane] ||
            (tree_weight[(lane+level)*WEIGHT_W+:WEIGHT_W] <= tree_weight[lane*WEIGHT_W+:WEIGHT_W])))
        begin
          tree_valid[lane] = 1'b1;
          tree_weight[lane*WEIGHT_W+:WEIGHT_W] = tree_weight[(lane+level)*WEIGHT_W+:WEIGHT_W];
          tree_value[lane*VALUE_W+:VALUE_W] = tree_value[(lane+level)*VALUE_W+:VALUE_W];
        end
      end
    end
    row_best_found  = tree_valid[0];
    row_best_weight = tree_weight[0+:WEIGHT_W];
    row_best_value  = tree_value[0+:VALUE_W];
  end

  always @(posedge clk) begin
    if (start) begin
      wm_found_reg <= 1'b0;
    end else begin
      for (slot = 0; slot < PC_MAX; slot = slot + 1) begin
        if (slot_hit[slot]) begin
          pc_slot_reg[slot*VALUE_W+:VALUE_W] <= slot_value[slot*VALUE_W+:VALUE_W];
        end
      end
      if (wm_row_valid_reg && (!wm_found_reg || (wm_row_weight_reg < wm_weight_reg))) begin
        wm_found_reg  <= 1'b1;
        wm_weight_reg <= wm_row_weight_reg;
        wm_value_reg  <= wm_row_value_reg;
      end
    end
  end

  // The candidate lanes are registered before the tree for timing
  always @(posedge clk) begin
    wm_lane_reg        <= top_lane;
    wm_lane_weight_reg <= rank_weight_reg;
    wm_lane_value_reg  <= rank_value_reg;
  end

  always @(posedge clk) begin
    wm_row_weight_reg <= row_best_weight;
    wm_row_value_reg  <= row_best_value;
  end

  // PC positions in increasing order
  reg [VALUE_W-1:0] pc_first;
  reg [VALUE_W-1:0] pc_second;
  reg [VALUE_W-1:0] pc_third;
  reg [VALUE_W-1:0] pc_swap;

  always @(*) begin
    pc_swap   = {VALUE_W{1'b0}};
    pc_first  = pc_slot_reg[0+:VALUE_W];
    pc_second = pc_slot_reg[VALUE_W+:VALUE_W];
    pc_third  = pc_wm_reg ? wm_value_reg : pc_slot_reg[2*VALUE_W+:VALUE_W];
    if (pc_first > pc_second) begin
      pc_swap   = pc_first;
      pc_first  = pc_second;
      pc_second = pc_swap;
    end
    if (pc_second > pc_third) begin
      pc_swap   = pc_second;
      pc_second = pc_third;
      pc_third  = pc_swap;
    end
    if (pc_first > pc_second) begin
      pc_swap   = pc_first;
      pc_first  = pc_second;
      pc_second = pc_swap;
    end
  end

  assign pc_positions = {pc_third, pc_second, pc_first};

  // ===========================================================================
  // Stage valids
  // ===========================================================================
  reg  done_reg;
  wire drained;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg    <= 1'b0;
      block_valid_reg   <= 1'b0;
      qualify_valid_reg <= 1'b0;
      rank_valid_reg    <= 1'b0;
      select_info_reg   <= {LANES{1'b0}};
      wm_row_valid_reg  <= 1'b0;
      wm_lane_valid_reg <= 1'b0;
      active_reg        <= 1'b0;
      done_reg          <= 1'b0;
    end else begin
      read_valid_reg    <= issue;
      block_valid_reg   <= read_valid_reg;
      qualify_valid_reg <= block_valid_reg;
      rank_valid_reg    <= qualify_valid_reg;
      select_info_reg   <= select_info;
      wm_lane_valid_reg <= pc_wm_reg && (top_lane != {LANES{1'b0}});
      wm_row_valid_reg  <= wm_lane_valid_reg && row_best_found;
      if (start) begin
        active_reg <= 1'b1;
        done_reg   <= 1'b0;
      end else if (drained) begin
        active_reg <= 1'b0;
        done_reg   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Information mask
  // ===========================================================================
  reg [MASK_W-1:0] info_mask_reg;
  reg [MASK_W-1:0] info_mask_next;

  always @(*) begin
    info_mask_next = info_mask_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (select_info_reg[lane]) begin
        info_mask_next[select_value_reg[lane*VALUE_W+:INDEX_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      info_mask_reg <= {MASK_W{1'b0}};
    end else begin
      info_mask_reg <= info_mask_next;
    end
  end

  assign drained = active_reg && !issue_reg && !read_valid_reg && !block_valid_reg
                && !qualify_valid_reg && !rank_valid_reg && (select_info_reg == {LANES{1'b0}})
                && !wm_lane_valid_reg && !wm_row_valid_reg;
  assign done = done_reg;

  assign group_frozen = ~info_mask_reg[group*TBL_LANES*ROW_LLRS+:TBL_LANES*ROW_LLRS];

endmodule

`default_nettype wire
