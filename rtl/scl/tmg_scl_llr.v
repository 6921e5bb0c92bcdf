// ---------------------------------------------------------------------------
// tmg_scl_llr.v : channel array, path LLR blocks and crossbar
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_scl_llr #(
    parameter integer PATHS   = 8,
    parameter integer PATH_W  = 3,
    parameter integer PES     = 64,
    parameter integer LLR_W   = 8,
    parameter integer CH_W    = 6,
    parameter integer NMAX    = 512,
    parameter integer ROW_W   = 5,
    parameter integer STAGE_W = 4
) (
    input  wire                       clk,
    input  wire [        STAGE_W-1:0] log2n,
    // channel rows from the store
    input  wire                       ch_wr_valid,
    input  wire [          ROW_W-1:0] ch_wr_row,
    input  wire [        16*CH_W-1:0] ch_wr_data,
    output wire [       32*LLR_W-1:0] ch_head,
    // step read, stage 1 to log2n
    input  wire [        STAGE_W-1:0] rd_stage,
    input  wire [                1:0] rd_chunk,
    output wire [PATHS*PES*LLR_W-1:0] rd_first,
    output wire [PATHS*PES*LLR_W-1:0] rd_second,
    // step write, stage 1 to 8
    input  wire                       wr_valid,
    input  wire [        STAGE_W-1:0] wr_stage,
    input  wire [                1:0] wr_chunk,
    input  wire [PATHS*PES*LLR_W-1:0] wr_data,
    // pointer copy after a leaf
    input  wire                       copy_valid,
    input  wire [   PATHS*PATH_W-1:0] copy_origin,
    output wire [ PATHS*8*PATH_W-1:0] pointers
);

  localparam integer BLOCK_LLRS = NMAX - 2;
  localparam integer MEM_W = BLOCK_LLRS * LLR_W;
  localparam integer WINDOW_W = PES * LLR_W;
  localparam integer STAGES = 8;

  // ===========================================================================
  // Channel array
  // ===========================================================================
  reg [16*CH_W-1:0] channel_mem[0:NMAX/16-1];
  wire [NMAX*CH_W-1:0] channel_flat;
  wire [NMAX*LLR_W-1:0] channel_wide;
  genvar row;
  genvar position;

  always @(posedge clk) begin
    if (ch_wr_valid) begin
      channel_mem[ch_wr_row] <= ch_wr_data;
    end
  end

  generate
    for (row = 0; row < NMAX / 16; row = row + 1) begin : g_channel_row
      assign channel_flat[row*16*CH_W+:16*CH_W] = channel_mem[row];
    end
    for (position = 0; position < NMAX; position = position + 1) begin : g_channel_wide
      assign channel_wide[position*LLR_W+:LLR_W] = {
        {(LLR_W - CH_W) {channel_flat[position*CH_W+CH_W-1]}}, channel_flat[position*CH_W+:CH_W]
      };
    end
  endgenerate

  assign ch_head = channel_wide[0+:32*LLR_W];

  // Root windows: pairs (64c + i, N/2 + 64c + i)
  reg [WINDOW_W-1:0] root_first;
  reg [WINDOW_W-1:0] root_second;

  always @(*) begin
    root_first = channel_wide[rd_chunk*WINDOW_W+:WINDOW_W];
    case (log2n)
      4'd5:    root_second = channel_wide[16*LLR_W+:WINDOW_W];
      4'd6:    root_second = channel_wide[32*LLR_W+:WINDOW_W];
      4'd7:    root_second = channel_wide[64*LLR_W+:WINDOW_W];
      4'd8:    root_second = channel_wide[(128+rd_chunk*64)*LLR_W+:WINDOW_W];
      default: root_second = channel_wide[(256+rd_chunk*64)*LLR_W+:WINDOW_W];
    endcase
  end

  // ===========================================================================
  // Path blocks
  // ===========================================================================
  // Block of stage s holds 2^s LLRs at LLR offset 2^s - 2 of the path memory.
  wire [PATHS*WINDOW_W-1:0] bank_first;
  wire [PATHS*WINDOW_W-1:0] bank_second;
  wire [  PATHS*PATH_W-1:0] owner;
  wire                      root;
  genvar path;

  assign root = (rd_stage == log2n);

  tmg_scl_ptr #(
      .PATHS  (PATHS),
      .PATH_W (PATH_W),
      .STAGES (STAGES),
      .STAGE_W(STAGE_W)
  ) u_ptr (
      .clk        (clk),
      .rd_stage   (rd_stage),
      .rd_owner   (owner),
      .wr_valid   (wr_valid && (wr_stage != 4'd0)),
      .wr_stage   (wr_stage),
      .copy_valid (copy_valid),
      .copy_origin(copy_origin),
      .pointers   (pointers)
  );

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      reg  [   MEM_W-1:0] mem_reg;
      reg  [WINDOW_W-1:0] first;
      reg  [WINDOW_W-1:0] second;
      wire [WINDOW_W-1:0] data;

      assign data = wr_data[path*WINDOW_W+:WINDOW_W];

      // Step write: one window of a stage below 8, or a quarter of stage 8
      always @(posedge clk) begin
        if (wr_valid) begin
          case ({
            wr_stage, wr_chunk
          })
            {4'd1, 2'd0} : mem_reg[0*LLR_W+:2*LLR_W] <= data[0+:2*LLR_W];
            {4'd2, 2'd0} : mem_reg[2*LLR_W+:4*LLR_W] <= data[0+:4*LLR_W];
            {4'd3, 2'd0} : mem_reg[6*LLR_W+:8*LLR_W] <= data[0+:8*LLR_W];
            {4'd4, 2'd0} : mem_reg[14*LLR_W+:16*LLR_W] <= data[0+:16*LLR_W];
            {4'd5, 2'd0} : mem_reg[30*LLR_W+:32*LLR_W] <= data[0+:32*LLR_W];
            {4'd6, 2'd0} : mem_reg[62*LLR_W+:64*LLR_W] <= data;
            {4'd7, 2'd0} : mem_reg[126*LLR_W+:64*LLR_W] <= data;
            {4'd7, 2'd1} : mem_reg[190*LLR_W+:64*LLR_W] <= data;
            {4'd8, 2'd0} : mem_reg[254*LLR_W+:64*LLR_W] <= data;
            {4'd8, 2'd1} : mem_reg[318*LLR_W+:64*LLR_W] <= data;
            {4'd8, 2'd2} : mem_reg[382*LLR_W+:64*LLR_W] <= data;
            {4'd8, 2'd3} : mem_reg[446*LLR_W+:64*LLR_W] <= data;
            default: ;
          endcase
        end
      end

      // Step read: pairs (i, i + 2^(s-1)) of the block
      always @(*) begin
        first  = {WINDOW_W{1'b0}};
        second = {WINDOW_W{1'b0}};
        case ({
          rd_stage, rd_chunk
        })
          {
            4'd1, 2'd0
          } : begin
            first[0+:LLR_W]  = mem_reg[0*LLR_W+:LLR_W];
            second[0+:LLR_W] = mem_reg[1*LLR_W+:LLR_W];
          end
          {
            4'd2, 2'd0
          } : begin
            first[0+:2*LLR_W]  = mem_reg[2*LLR_W+:2*LLR_W];
            second[0+:2*LLR_W] = mem_reg[4*LLR_W+:2*LLR_W];
          end
          {
            4'd3, 2'd0
          } : begin
            first[0+:4*LLR_W]  = mem_reg[6*LLR_W+:4*LLR_W];
            second[0+:4*LLR_W] = mem_reg[10*LLR_W+:4*LLR_W];
          end
          {
            4'd4, 2'd0
          } : begin
            first[0+:8*LLR_W]  = mem_reg[14*LLR_W+:8*LLR_W];
            second[0+:8*LLR_W] = mem_reg[22*LLR_W+:8*LLR_W];
          end
          {
            4'd5, 2'd0
          } : begin
            first[0+:16*LLR_W]  = mem_reg[30*LLR_W+:16*LLR_W];
            second[0+:16*LLR_W] = mem_reg[46*LLR_W+:16*LLR_W];
          end
          {
            4'd6, 2'd0
          } : begin
            first[0+:32*LLR_W]  = mem_reg[62*LLR_W+:32*LLR_W];
            second[0+:32*LLR_W] = mem_reg[94*LLR_W+:32*LLR_W];
          end
          {
            4'd7, 2'd0
          } : begin
            first  = mem_reg[126*LLR_W+:64*LLR_W];
            second = mem_reg[190*LLR_W+:64*LLR_W];
          end
          {
            4'd8, 2'd0
          } : begin
            first  = mem_reg[254*LLR_W+:64*LLR_W];
            second = mem_reg[382*LLR_W+:64*LLR_W];
          end
          {
            4'd8, 2'd1
          } : begin
            first  = mem_reg[318*LLR_W+:64*LLR_W];
            second = mem_reg[446*LLR_W+:64*LLR_W];
          end
          default: ;
        endcase
      end

      assign bank_first[path*WINDOW_W+:WINDOW_W]  = first;
      assign bank_second[path*WINDOW_W+:WINDOW_W] = second;
    end

    // =========================================================================
    // Crossbar: every lane reads the block that its pointer names
    // =========================================================================
    for (path = 0; path < PATHS; path = path + 1) begin : g_lane
      wire [PATH_W-1:0] source;

      assign source = owner[path*PATH_W+:PATH_W];
      assign rd_first[path*WINDOW_W+:WINDOW_W] = root ? root_first :
          bank_first[source*WINDOW_W+:WINDOW_W];
      assign rd_second[path*WINDOW_W+:WINDOW_W] = root ? root_second :
          bank_second[source*WINDOW_W+:WINDOW_W];
    end
  endgenerate

endmodule

`default_nettype wire
