// ---------------------------------------------------------------------------
// tmg_uci_ilv.v : UCI bit selection, channel interleaver and beat packing
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_uci_ilv (
    clk,
    rst_n,
    clear,
    side,
    e_block,
    log2n,
    mode,
    out_beats,
    last_strb,
    start,
    last_block,
    y_bits,
    block_busy,
    beat_valid,
    beat_ready,
    beat_data,
    beat_strb,
    beat_last,
    done
);

  `include "tmg_defs.vh"

  localparam integer LANES = 32;
  localparam integer SIDE_W = 8;
  localparam integer DISTANCE_W = 10;
  localparam integer STEP_W = 16;
  localparam integer POSITION_W = 10;
  localparam integer COUNT_W = 6;
  localparam integer BEATS_W = 10;
  localparam integer PACK_W = 192;
  localparam integer FILL_W = 8;
  localparam [FILL_W-1:0] PACK_ROOM = 8'd160;
  localparam [FILL_W-1:0] BEAT_BITS = 8'd128;
  localparam integer CHUNK_STEP = LANES * LANES;
  localparam integer CHUNK_OFFSET = LANES * (LANES - 1) / 2;

  localparam [1:0] MODE_REPEAT = 2'd0;
  localparam [1:0] MODE_PUNCTURE = 2'd1;
  localparam [1:0] MODE_SHORTEN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Job
  input wire [SIDE_W-1:0] side;
  input wire [E_W-1:0] e_block;
  input wire [LOG2N_W-1:0] log2n;
  input wire [1:0] mode;
  input wire [BEATS_W-1:0] out_beats;
  input wire [AXI_STRB_W-1:0] last_strb;

  // Block
  input wire start;
  input wire last_block;
  input wire [NMAX_ENC-1:0] y_bits;
  output wire block_busy;

  // Output beats
  output wire beat_valid;
  input wire beat_ready;
  output wire [AXI_DATA_W-1:0] beat_data;
  output wire [AXI_STRB_W-1:0] beat_strb;
  output wire beat_last;
  output wire done;

  integer lane;

  // ===========================================================================
  // Lane constants
  // ===========================================================================
  // Row i of the triangle starts at e index i T - i (i - 1) / 2. Lane l
  // takes row 32c + l of column j in chunk c, so its first row is row l.
  reg [LANES*E_W-1:0] base_reg;
  reg [LANES*STEP_W-1:0] step_base_reg;

  genvar row;
  generate
    for (row = 0; row < LANES; row = row + 1) begin : g_lane
      localparam [E_W-1:0] ROW_INDEX = row;
      localparam [E_W-1:0] ROW_TRIANGLE = row * (row - 1) / 2;
      localparam integer ROW_STEP_VALUE = LANES * row + CHUNK_OFFSET;
      localparam [STEP_W-1:0] ROW_STEP = ROW_STEP_VALUE[STEP_W-1:0];

      always @(posedge clk) begin
        base_reg[row*E_W+:E_W] <= {{(E_W - SIDE_W) {1'b0}}, side} * ROW_INDEX - ROW_TRIANGLE;
        step_base_reg[row*STEP_W+:STEP_W] <= ({{(STEP_W - SIDE_W) {1'b0}}, side} << 5) - ROW_STEP;
      end
    end
  endgenerate

  // ===========================================================================
  // Stage 1: triangle walk
  // ===========================================================================
  // Each cycle emits the valid cells of one 32-row chunk of column j, which
  // form a prefix of the lanes. A lane moves to the next chunk by adding
  // step = 32 (T - i) - 496 and to the next column by reloading its base.
  reg                         walk_reg;
  reg                         last_block_reg;
  reg  [          SIDE_W-1:0] column_reg;
  reg  [       LANES*E_W-1:0] index_reg;
  reg  [LANES*DISTANCE_W-1:0] distance_reg;
  reg  [    LANES*STEP_W-1:0] step_reg;
  reg  [           LANES-1:0] lane_valid;
  reg  [      DISTANCE_W-1:0] distance;
  wire [      DISTANCE_W-1:0] column_wide;
  wire [      DISTANCE_W-1:0] last_distance;
  wire [             E_W-1:0] last_index;
  wire [             E_W-1:0] next_index;
  wire                        chunk_next;
  wire                        column_end;
  wire                        advance;
  wire                        walk_step;

  assign column_wide = {{(DISTANCE_W - SIDE_W) {1'b0}}, column_reg};
  assign last_distance = distance_reg[(LANES-1)*DISTANCE_W+:DISTANCE_W];
  assign last_index = index_reg[(LANES-1)*E_W+:E_W];
  assign next_index = last_index + {{(E_W - DISTANCE_W) {1'b0}}, last_distance};

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      distance = distance_reg[lane*DISTANCE_W+:DISTANCE_W];
      lane_valid[lane] = !distance[DISTANCE_W-1] && (distance > column_wide)
          && (index_reg[lane*E_W+:E_W] < e_block);
    end
  end

  // The next chunk holds a cell when row 32c + 32 is inside the triangle
  assign chunk_next = lane_valid[LANES-1] && (last_distance - 1'b1 > column_wide)
                   && (next_index < e_block);
  assign column_end = !chunk_next;
  assign walk_step = walk_reg && advance;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_reg <= 1'b0;
    end else if (start) begin
      walk_reg <= 1'b1;
    end else if (walk_step && column_end && (column_reg == side - 1'b1)) begin
      walk_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      last_block_reg <= 1'b0;
    end else if (start) begin
      last_block_reg <= last_block;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      column_reg <= {SIDE_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        index_reg[lane*E_W+:E_W] <= base_reg[lane*E_W+:E_W];
        distance_reg[lane*DISTANCE_W+:DISTANCE_W] <= {{(DISTANCE_W - SIDE_W) {1'b0}}, side} - lane[DISTANCE_W-1:0];
        step_reg[lane*STEP_W+:STEP_W] <= step_base_reg[lane*STEP_W+:STEP_W];
      end
    end else if (walk_step) begin
      if (column_end) begin
        column_reg <= column_reg + 1'b1;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          index_reg[lane*E_W+:E_W] <= base_reg[lane*E_W+:E_W]
              + {{(E_W - SIDE_W) {1'b0}}, column_reg} + 1'b1;
          distance_reg[lane*DISTANCE_W+:DISTANCE_W] <= {{(DISTANCE_W - SIDE_W) {1'b0}}, side} - lane[DISTANCE_W-1:0];
          step_reg[lane*STEP_W+:STEP_W] <= step_base_reg[lane*STEP_W+:STEP_W];
        end
      end else begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          index_reg[lane*E_W+:E_W] <= index_reg[lane*E_W+:E_W] + step_reg[lane*STEP_W+:E_W];
          distance_reg[lane*DISTANCE_W+:DISTANCE_W] <= distance_reg[lane*DISTANCE_W+:DISTANCE_W]
              - LANES[DISTANCE_W-1:0];
          step_reg[lane*STEP_W+:STEP_W] <= step_reg[lane*STEP_W+:STEP_W] - CHUNK_STEP[STEP_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: circular-buffer positions
  // ===========================================================================
  reg                         map_valid_reg;
  reg  [           LANES-1:0] map_lane_reg;
  reg  [LANES*POSITION_W-1:0] map_position_reg;
  reg  [         COUNT_W-1:0] map_count_reg;
  reg  [LANES*POSITION_W-1:0] position;
  reg  [         COUNT_W-1:0] lane_count;
  wire [             E_W-1:0] n_value;
  wire [             E_W-1:0] n_mask;
  wire [             E_W-1:0] puncture_offset;
  reg  [             E_W-1:0] mapped;

  assign n_value = {{(E_W - 1) {1'b0}}, 1'b1} << log2n;
  assign n_mask = n_value - 1'b1;
  assign puncture_offset = n_value - e_block;

  always @(*) begin
    lane_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      case (mode)
        MODE_REPEAT:   mapped = index_reg[lane*E_W+:E_W] & n_mask;
        MODE_PUNCTURE: mapped = index_reg[lane*E_W+:E_W] + puncture_offset;
        MODE_SHORTEN:  mapped = index_reg[lane*E_W+:E_W];
        default:       mapped = index_reg[lane*E_W+:E_W];
      endcase
      position[lane*POSITION_W+:POSITION_W] = mapped[POSITION_W-1:0];
      lane_count = lane_count + {{(COUNT_W - 1) {1'b0}}, lane_valid[lane]};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      map_lane_reg     <= lane_valid;
      map_position_reg <= position;
      map_count_reg    <= lane_count;
    end
  end

  // ===========================================================================
  // Stage 3: codeword reads
  // ===========================================================================
  reg               read_valid_reg;
  reg [  LANES-1:0] read_bits_reg;
  reg [COUNT_W-1:0] read_count_reg;
  reg [  LANES-1:0] read_bits;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      read_bits[lane] = map_lane_reg[lane] && y_bits[map_position_reg[lane*POSITION_W+:POSITION_W]];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      read_bits_reg  <= read_bits;
      read_count_reg <= map_count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      map_valid_reg  <= 1'b0;
      read_valid_reg <= 1'b0;
    end else if (advance) begin
      map_valid_reg  <= walk_reg;
      read_valid_reg <= map_valid_reg;
    end
  end

  assign block_busy = walk_reg || map_valid_reg || read_valid_reg;

  // ===========================================================================
  // Beat packing
  // ===========================================================================
  // The packer takes up to 32 bits whenever it holds fewer than 160, so the
  // stages above stall only while the beat output is blocked.
  reg  [ PACK_W-1:0] pack_reg;
  reg  [ FILL_W-1:0] fill_reg;
  reg  [BEATS_W-1:0] beats_reg;
  reg                flush_reg;
  wire               beat_fire;
  wire [ PACK_W-1:0] pack_left;
  wire [ FILL_W-1:0] fill_left;
  wire               take;
  wire               final_beat;

  assign advance = (fill_reg < PACK_ROOM);
  assign take = advance && read_valid_reg;
  assign final_beat = (beats_reg == out_beats - 1'b1);
  assign beat_valid = (beats_reg != out_beats) && ((fill_reg >= BEAT_BITS) || flush_reg);
  assign beat_fire = beat_valid && beat_ready;
  assign pack_left = beat_fire ? (pack_reg >> BEAT_BITS) : pack_reg;
  assign fill_left = !beat_fire ? fill_reg : (fill_reg >= BEAT_BITS) ? fill_reg - BEAT_BITS
                   : {FILL_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_reg  <= {FILL_W{1'b0}};
      beats_reg <= {BEATS_W{1'b0}};
      flush_reg <= 1'b0;
      pack_reg  <= {PACK_W{1'b0}};
    end else begin
      if (take) begin
        pack_reg <= pack_left | ({{(PACK_W - LANES) {1'b0}}, read_bits_reg} << fill_left);
        fill_reg <= fill_left + {{(FILL_W - COUNT_W) {1'b0}}, read_count_reg};
      end else begin
        pack_reg <= pack_left;
        fill_reg <= fill_left;
      end
      if (beat_fire) begin
        beats_reg <= beats_reg + 1'b1;
      end
      if (last_block_reg && !walk_reg && !map_valid_reg && !read_valid_reg && !start) begin
        flush_reg <= 1'b1;
      end
    end
  end

  assign beat_data = pack_reg[AXI_DATA_W-1:0];
  assign beat_strb = final_beat ? last_strb : {AXI_STRB_W{1'b1}};
  assign beat_last = final_beat;
  assign done = (beats_reg == out_beats);

  // Positions are below N
  wire unused_mapped = &{1'b0, mapped[E_W-1:POSITION_W]};

endmodule

`default_nettype wire
