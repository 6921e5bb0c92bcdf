// ---------------------------------------------------------------------------
// tmg_scl_list.v : path slots, leaf decisions and split steps
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_list #(
    parameter integer PATHS  = 8,
    parameter integer PATH_W = 3,
    parameter integer FAST   = 32,
    parameter integer PM_W   = 10,
    parameter integer LIST_W = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start,
    input  wire [       LIST_W-1:0] list_log2,
    // leaf to decide, the cycle after its LLRs were captured
    input  wire                     leaf_go,
    input  wire [              1:0] leaf_kind,
    input  wire [              2:0] leaf_level,
    // capture of the last window of a Rate-0 leaf
    input  wire                     rate0_issue,
    // leaf units, one per slot
    input  wire [   PATHS*FAST-1:0] hard,
    input  wire [        PATHS-1:0] parity,
    input  wire                     cost_valid,
    input  wire                     cost_update,
    input  wire [   PATHS*PM_W-1:0] cost_zero,
    input  wire [   PATHS*PM_W-1:0] cost_one,
    input  wire [              3:0] order_count,
    input  wire [PATHS*PATHS*5-1:0] order_position,
    input  wire [PATHS*PATHS*7-1:0] order_magnitude,
    input  wire [PATHS*PATHS*8-1:0] order_sum,
    input  wire [PATHS*PATHS*7-1:0] order_difference,
    // leaf finish towards partial sums, pointers, bits and CRC
    input  wire                     entries_ready,
    output wire                     finishing,
    output wire                     fin_valid,
    output wire [ PATHS*PATH_W-1:0] fin_origin,
    output wire [   PATHS*FAST-1:0] fin_bits,
    output wire [   PATHS*FAST-1:0] fin_info,
    input  wire                     kill_valid,
    input  wire [        PATHS-1:0] kill_mask,
    output wire                     leaf_done,
    output wire                     emptied,
    output wire                     idle,
    // slot state
    output wire [        PATHS-1:0] slot_valid,
    output wire [        PATHS-1:0] slot_dead,
    output wire [   PATHS*PM_W-1:0] slot_metric,
    output wire [         PM_W-1:0] metric_offset,
    output wire [ PATHS*PATH_W-1:0] slot_origin,
    // sort observation
    output wire                     sort_event,
    output wire [      PATHS*4-1:0] sort_index
);

  localparam [1:0] KIND_RATE0 = 2'd0;
  localparam [1:0] KIND_RATE1 = 2'd1;
  localparam [1:0] KIND_REP = 2'd2;
  localparam [1:0] KIND_SPC = 2'd3;
  localparam integer LANES = 2 * PATHS;
  localparam [PM_W-1:0] METRIC_MAX = {PM_W{1'b1}};
  localparam [PATH_W-1:0] FIRST_ENTRY = {PATH_W{1'b0}};
  localparam integer SORT_LIST_W = $clog2($clog2(PATHS) + 1);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_SORT = 3'd2;
  localparam [2:0] STATE_BITS = 3'd3;
  localparam [2:0] STATE_FINISH = 3'd4;
  localparam [2:0] STATE_CHECK = 3'd5;

  // ===========================================================================
  // Leaf control
  // ===========================================================================
  reg  [       2:0] state_reg;
  reg  [       1:0] kind_reg;
  reg  [       2:0] level_reg;
  reg  [       3:0] splits_reg;
  reg  [       3:0] step_reg;
  reg               updated_reg;
  reg               cost_ready_reg;
  reg               rate0_pending_reg;
  reg  [       3:0] splits;
  wire [       5:0] size;
  wire [       4:0] list_size;
  wire              first_step;
  wire [PATH_W-1:0] entry_index;
  wire              can_update;
  wire              can_split;
  wire              do_update;
  wire              do_split;
  wire              sorted;
  wire              sort_empties;

  assign size      = 6'd1 << level_reg;
  assign list_size = 5'd1 << list_log2;

  // Number of split steps of the leaf
  always @(*) begin
    case (leaf_kind)
      KIND_RATE1:
      splits = ({1'b0, list_size} - 6'd1 < (6'd1 << leaf_level)) ?
          list_size[3:0] - 4'd1 : (4'd1 << leaf_level);
      KIND_REP: splits = 4'd1;
      KIND_SPC:
      splits = ({1'b0, list_size} < (6'd1 << leaf_level)) ? list_size[3:0] - 4'd1 :
          (4'd1 << leaf_level) - 4'd1;
      default: splits = 4'd0;
    endcase
  end

  // Order entry of split step m: i_m for Rate-1, i_(m+1) for SPC
  assign entry_index = (kind_reg == KIND_SPC) ? step_reg[PATH_W-1:0] : step_reg[PATH_W-1:0] - 1'b1;
  assign first_step = (step_reg == 4'd1);
  assign can_update = (kind_reg == KIND_SPC) && !updated_reg && (order_count >= 4'd1);
  assign can_split  = !rate0_pending_reg && (step_reg <= splits_reg) &&
      ((kind_reg == KIND_SPC) ? (updated_reg && (order_count > step_reg)) :
       (kind_reg == KIND_RATE1) ? (order_count >= step_reg) : cost_ready_reg);
  assign do_update = (state_reg == STATE_RUN) && !rate0_pending_reg && can_update;
  assign do_split   = (state_reg == STATE_RUN) && !can_update && can_split &&
      ((kind_reg != KIND_SPC) || updated_reg);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      state_reg         <= STATE_IDLE;
      rate0_pending_reg <= 1'b0;
    end else begin
      if (rate0_issue) begin
        rate0_pending_reg <= 1'b1;
      end else if (cost_update) begin
        rate0_pending_reg <= 1'b0;
      end
      case (state_reg)
        STATE_IDLE: begin
          if (leaf_go) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (do_split) begin
            state_reg <= STATE_SORT;
          end else if (!can_update && (step_reg > splits_reg) &&
                       ((kind_reg != KIND_SPC) || updated_reg) && !rate0_pending_reg) begin
            state_reg <= STATE_BITS;
          end
        end
        STATE_SORT: begin
          if (sorted) begin
            state_reg <= sort_empties ? STATE_IDLE : STATE_RUN;
          end
        end
        STATE_BITS: begin
          state_reg <= STATE_FINISH;
        end
        STATE_FINISH: begin
          if (entries_ready) begin
            state_reg <= STATE_CHECK;
          end
        end
        STATE_CHECK: begin
          if (kill_valid) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (leaf_go) begin
      kind_reg       <= leaf_kind;
      level_reg      <= leaf_level;
      splits_reg     <= splits;
      step_reg       <= 4'd1;
      updated_reg    <= 1'b0;
      cost_ready_reg <= 1'b0;
    end else begin
      if (cost_valid) begin
        cost_ready_reg <= 1'b1;
      end
      if (do_update) begin
        updated_reg <= 1'b1;
      end
      if (sorted) begin
        step_reg <= step_reg + 1'b1;
      end
    end
  end

  assign idle      = (state_reg == STATE_IDLE) && !rate0_pending_reg;
  assign finishing = (state_reg == STATE_BITS) || (state_reg == STATE_FINISH);
  assign fin_valid = (state_reg == STATE_FINISH) && entries_ready;
  assign leaf_done = (state_reg == STATE_CHECK) && kill_valid;

  // ===========================================================================
  // Order entries by origin slot and entry
  // ===========================================================================
  wire [4:0] position_of  [0:PATHS*PATHS-1];
  wire [6:0] magnitude_of [0:PATHS*PATHS-1];
  wire [7:0] sum_of       [0:PATHS*PATHS-1];
  wire [6:0] difference_of[0:PATHS*PATHS-1];
  genvar item;

  generate
    for (item = 0; item < PATHS * PATHS; item = item + 1) begin : g_order
      assign position_of[item]   = order_position[item*5+:5];
      assign magnitude_of[item]  = order_magnitude[item*7+:7];
      assign sum_of[item]        = order_sum[item*8+:8];
      assign difference_of[item] = order_difference[item*7+:7];
    end
  endgenerate

  // ===========================================================================
  // Slot state
  // ===========================================================================
  reg [       PATHS-1:0] valid_reg;
  reg [  PATHS*PM_W-1:0] metric_reg;
  reg [PATHS*PATH_W-1:0] origin_reg;
  reg [  PATHS*FAST-1:0] flips_reg;
  reg [       PATHS-1:0] choice_reg;
  reg [       PATHS-1:0] agree_reg;
  reg [  PATHS*PM_W-1:0] keep_cost_reg;
  reg [  PATHS*PM_W-1:0] alternative_cost_reg;

  // ===========================================================================
  // Candidates (split cycle 0)
  // ===========================================================================
  // The normalization by the last sort's smallest metric is already in the
  // stored metric, so one add and a clamp give each candidate.
  reg [  LANES*PM_W-1:0] candidate_metric_reg;
  reg [       LANES-1:0] candidate_mask_reg;
  reg                    candidate_valid_reg;
  genvar path;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_candidate
      localparam [PATH_W-1:0] SELF = path;
      wire [PM_W-1:0] metric;
      wire [PM_W-1:0] direct_keep;
      wire [PM_W-1:0] direct_alternative;
      wire [PM_W-1:0] keep_cost;
      wire [PM_W-1:0] alternative_cost;
      wire [  PM_W:0] keep_sum;
      wire [  PM_W:0] alternative_sum;
      wire [     6:0] magnitude;
      wire [     7:0] sum;
      wire [     6:0] difference;

      assign metric = metric_reg[path*PM_W+:PM_W];
      assign magnitude = magnitude_of[{SELF, entry_index}];
      assign sum = sum_of[{SELF, entry_index}];
      assign difference = difference_of[{SELF, entry_index}];

      // First step of a leaf: every slot is still its own origin
      assign direct_keep = (kind_reg == KIND_REP) ? cost_zero[path*PM_W+:PM_W] : {PM_W{1'b0}};
      assign direct_alternative = (kind_reg == KIND_REP) ? cost_one[path*PM_W+:PM_W] :
          (kind_reg == KIND_RATE1) ? {3'd0, magnitude} :
          agree_reg[path] ? {2'd0, sum} : {3'd0, difference};

      assign keep_cost = first_step ? direct_keep : keep_cost_reg[path*PM_W+:PM_W];
      assign alternative_cost = first_step ? direct_alternative :
          alternative_cost_reg[path*PM_W+:PM_W];
      assign keep_sum = {1'b0, metric} + {1'b0, keep_cost};
      assign alternative_sum = {1'b0, metric} + {1'b0, alternative_cost};

      always @(posedge clk) begin
        if (do_split) begin
          candidate_metric_reg[(2*path)*PM_W+:PM_W] <= keep_sum[PM_W] ? METRIC_MAX :
              keep_sum[PM_W-1:0];
          candidate_metric_reg[(2*path+1)*PM_W+:PM_W] <= alternative_sum[PM_W] ? METRIC_MAX :
              alternative_sum[PM_W-1:0];
          candidate_mask_reg[2*path] <= valid_reg[path];
          candidate_mask_reg[2*path+1] <= valid_reg[path];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || start) begin
      candidate_valid_reg <= 1'b0;
    end else begin
      candidate_valid_reg <= do_split;
    end
  end

  // ===========================================================================
  // Sorter (split cycles 1 and 2)
  // ===========================================================================
  wire                  sorter_valid;
  wire [   PATHS*4-1:0] sorter_index;
  wire [PATHS*PM_W-1:0] sorter_metric;
  wire [     PATHS-1:0] sorter_mask;

  tmg_sorter #(
      .LANES   (LANES),
      .OUTPUTS (PATHS),
      .METRIC_W(PM_W),
      .INDEX_W (4),
      .LIST_W  (SORT_LIST_W),
      .LATENCY (2)
  ) u_sorter (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (candidate_valid_reg),
      .in_metric   (candidate_metric_reg),
      .in_mask     (candidate_mask_reg),
      .in_list_log2(list_log2[SORT_LIST_W-1:0]),
      .out_valid   (sorter_valid),
      .out_index   (sorter_index),
      .out_metric  (sorter_metric),
      .out_mask    (sorter_mask)
  );

  assign sorted = (state_reg == STATE_SORT) && sorter_valid;

  // ===========================================================================
  // Survivors (split cycle 3)
  // ===========================================================================
  // Survivor k takes slot k from parent index/2; its next step's costs are
  // prepared here from the order of the leaf LLRs of its origin.
  wire [  PATHS*PM_W-1:0] survivor_metric;
  wire [PATHS*PATH_W-1:0] survivor_origin;
  wire [  PATHS*FAST-1:0] survivor_flips;
  wire [       PATHS-1:0] survivor_agree;
  wire [       PATHS-1:0] survivor_choice;
  wire [  PATHS*PM_W-1:0] survivor_alternative;
  wire [      PATH_W-1:0] next_index;

  // Entries past the list size are never used, so the index wraps
  assign next_index = entry_index + 1'b1;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_survivor
      wire [  PATH_W:0] index;
      wire [PATH_W-1:0] parent;
      wire              alternative;
      wire [PATH_W-1:0] origin;
      wire [       4:0] position;
      wire [       4:0] first_position;
      wire [  FAST-1:0] flip;
      wire              agree;
      wire [       6:0] magnitude;
      wire [       7:0] sum;
      wire [       6:0] difference;

      assign index = sorter_index[path*4+:PATH_W+1];
      assign parent = index[PATH_W:1];
      assign alternative = index[0];
      assign origin = origin_reg[parent*PATH_W+:PATH_W];
      assign position = position_of[{origin, entry_index}];
      assign first_position = position_of[{origin, FIRST_ENTRY}];
      assign flip           = !alternative ? {FAST{1'b0}} :
          (kind_reg == KIND_SPC) ? ((32'd1 << position) ^ (32'd1 << first_position)) :
          (32'd1 << position);
      assign agree = agree_reg[parent] ^ (alternative && (kind_reg == KIND_SPC));
      assign magnitude = magnitude_of[{origin, next_index}];
      assign sum = sum_of[{origin, next_index}];
      assign difference = difference_of[{origin, next_index}];

      assign survivor_metric[path*PM_W+:PM_W] = sorter_metric[path*PM_W+:PM_W] -
          sorter_metric[0+:PM_W];
      assign survivor_origin[path*PATH_W+:PATH_W] = origin;
      assign survivor_flips[path*FAST+:FAST] = flips_reg[parent*FAST+:FAST] ^ flip;
      assign survivor_agree[path] = agree;
      assign survivor_choice[path] = alternative;
      assign survivor_alternative[path*PM_W+:PM_W] = (kind_reg == KIND_SPC) ?
          (agree ? {2'd0, sum} : {3'd0, difference}) : {3'd0, magnitude};
    end
  endgenerate

  // ===========================================================================
  // SPC parity update
  // ===========================================================================
  wire [PATHS*PM_W-1:0] parity_metric;
  wire [PATHS*FAST-1:0] parity_flips;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_parity
      wire [PM_W:0] total;
      wire [   6:0] magnitude;
      wire [   4:0] position;

      localparam [PATH_W-1:0] SELF = path;

      assign magnitude = magnitude_of[{SELF, FIRST_ENTRY}];
      assign position = position_of[{SELF, FIRST_ENTRY}];
      assign total     = {1'b0, metric_reg[path*PM_W+:PM_W]} + (parity[path] ? {4'd0, magnitude} :
          {(PM_W + 1) {1'b0}});
      assign parity_metric[path*PM_W+:PM_W] = total[PM_W] ? METRIC_MAX : total[PM_W-1:0];
      assign parity_flips[path*FAST+:FAST] = parity[path] ? (32'd1 << position) : {FAST{1'b0}};
    end
  endgenerate

  // ===========================================================================
  // Rate-0 update
  // ===========================================================================
  wire [PATHS*PM_W-1:0] rate0_metric;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_rate0
      wire [PM_W:0] total;

      assign total = {1'b0, metric_reg[path*PM_W+:PM_W]} + {1'b0, cost_zero[path*PM_W+:PM_W]};
      assign rate0_metric[path*PM_W+:PM_W] = total[PM_W] ? METRIC_MAX : total[PM_W-1:0];
    end
  endgenerate

  // ===========================================================================
  // State registers
  // ===========================================================================
  integer slot;
  localparam [PATH_W-1:0] PATH_ONE = 1;

  // ===========================================================================
  // Dead marks
  // ===========================================================================
  // A path whose alive mask a check empties keeps its slot and competes in
  // every sort by metric alone. Its mark follows it to its children, and only
  // the final choice and the end of the job look at it.
  reg [PATHS-1:0] dead_reg;
  reg [PATHS-1:0] survivor_dead;
  reg             emptied_reg;
  integer         survivor_slot;

  always @(*) begin
    for (survivor_slot = 0; survivor_slot < PATHS; survivor_slot = survivor_slot + 1) begin
      survivor_dead[survivor_slot] = sorter_mask[survivor_slot] &&
          dead_reg[sorter_index[survivor_slot*4+1+:PATH_W]];
    end
  end

  // A sort whose survivors are all dead ends the job. The list stops there,
  // without the leaf's remaining steps or its check, and reports it a cycle
  // later.
  assign sort_empties = (sorter_mask & ~survivor_dead) == {PATHS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || start) begin
      emptied_reg <= 1'b0;
    end else begin
      emptied_reg <= sorted && sort_empties;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      valid_reg <= {{(PATHS - 1) {1'b0}}, 1'b1};
    end else if (sorted) begin
      valid_reg <= sorter_mask;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      dead_reg <= {PATHS{1'b0}};
    end else if (sorted) begin
      dead_reg <= survivor_dead;
    end else if ((state_reg == STATE_CHECK) && kill_valid) begin
      dead_reg <= valid_reg & kill_mask;
    end
  end

  // Sum of every normalization of the job, so that the reported metric can
  // be given without it. Saturation at the metric limit is enough, because
  // the reported value saturates there too.
  reg  [PM_W-1:0] offset_reg;
  wire [  PM_W:0] offset_sum;

  assign offset_sum = {1'b0, offset_reg} + {1'b0, sorter_metric[0+:PM_W]};

  always @(posedge clk) begin
    if (start) begin
      offset_reg <= {PM_W{1'b0}};
    end else if (sorted) begin
      offset_reg <= offset_sum[PM_W] ? METRIC_MAX : offset_sum[PM_W-1:0];
    end
  end

  assign metric_offset = offset_reg;

  always @(posedge clk) begin
    if (start) begin
      metric_reg <= {(PATHS * PM_W) {1'b0}};
    end else if (sorted) begin
      metric_reg <= survivor_metric;
    end else if (do_update) begin
      metric_reg <= parity_metric;
    end else if (cost_update) begin
      metric_reg <= rate0_metric;
    end
  end

  always @(posedge clk) begin
    if (leaf_go) begin
      for (slot = 0; slot < PATHS; slot = slot + 1) begin
        origin_reg[slot*PATH_W+:PATH_W] <= slot[PATH_W-1:0];
      end
      flips_reg <= {(PATHS * FAST) {1'b0}};
      agree_reg <= {PATHS{1'b1}};
    end else if (sorted) begin
      origin_reg           <= survivor_origin;
      flips_reg            <= survivor_flips;
      agree_reg            <= survivor_agree;
      choice_reg           <= survivor_choice;
      keep_cost_reg        <= {(PATHS * PM_W) {1'b0}};
      alternative_cost_reg <= survivor_alternative;
    end else if (do_update) begin
      flips_reg <= parity_flips;
      agree_reg <= ~parity;
    end
  end


  // ===========================================================================
  // Leaf bits (finish cycle 1)
  // ===========================================================================
  // Codeword bits of the leaf, their polar transform, and the information
  // bits in decoding order at the low end. The codeword is registered in
  // every cycle without an enable, whose state decode would share its fan-out
  // with the metric update. The run cycle that leads to the bits state
  // already sees the final origins, flips and choices, so the transform
  // starts from a register and no cycle is added.
  reg  [PATHS*FAST-1:0] codeword_reg;
  reg  [PATHS*FAST-1:0] bits_reg;
  reg  [PATHS*FAST-1:0] info_reg;
  wire [      FAST-1:0] size_mask;

  assign size_mask = ~({FAST{1'b1}} << size);

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_bits
      wire [PATH_W-1:0] origin;
      wire [  FAST-1:0] codeword;
      wire [  FAST-1:0] transformed;
      wire [  FAST-1:0] info;

      assign origin = origin_reg[path*PATH_W+:PATH_W];
      assign codeword = (kind_reg == KIND_REP) ? (choice_reg[path] ? size_mask : {FAST{1'b0}}) :
          ((hard[origin*FAST+:FAST] ^ flips_reg[path*FAST+:FAST]) & size_mask);

      always @(posedge clk) begin
        codeword_reg[path*FAST+:FAST] <= codeword;
      end

      tmg_scl_transform #(
          .WIDTH(FAST)
      ) u_transform (
          .bits  (codeword_reg[path*FAST+:FAST]),
          .result(transformed)
      );

      assign info = (kind_reg == KIND_REP) ? {{(FAST - 1) {1'b0}}, choice_reg[path]} :
          (kind_reg == KIND_SPC) ? (transformed >> 1) : transformed;

      always @(posedge clk) begin
        if (state_reg == STATE_BITS) begin
          bits_reg[path*FAST+:FAST] <= codeword_reg[path*FAST+:FAST];
          info_reg[path*FAST+:FAST] <= info;
        end
      end
    end
  endgenerate

  assign fin_origin = origin_reg;
  assign fin_bits   = bits_reg;
  assign fin_info   = info_reg;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  reg               sort_event_reg;
  reg [PATHS*4-1:0] sort_index_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      sort_event_reg <= 1'b0;
    end else begin
      sort_event_reg <= sorted;
    end
  end

  always @(posedge clk) begin
    if (sorted) begin
      sort_index_reg <= sorter_index;
    end
  end

  assign slot_valid  = valid_reg;
  assign slot_dead   = dead_reg;
  assign emptied     = emptied_reg;
  assign slot_metric = metric_reg;
  assign slot_origin = origin_reg;
  assign sort_event  = sort_event_reg;
  assign sort_index  = sort_index_reg;

endmodule

`default_nettype wire
