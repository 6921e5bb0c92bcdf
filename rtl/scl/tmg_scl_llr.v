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
    parameter integer STAGES  = 8,
    parameter integer ROW_W   = 5,
    parameter integer STAGE_W = 4
) (
    input  wire                           clk,
    input  wire [            STAGE_W-1:0] log2n,
    // channel rows from the store
    input  wire                           ch_wr_valid,
    input  wire [              ROW_W-1:0] ch_wr_row,
    input  wire [            16*CH_W-1:0] ch_wr_data,
    output wire [           32*LLR_W-1:0] ch_head,
    // step read, stage 1 to log2n
    input  wire [            STAGE_W-1:0] rd_stage,
    input  wire [                    1:0] rd_chunk,
    output wire [    PATHS*PES*LLR_W-1:0] rd_first,
    output wire [    PATHS*PES*LLR_W-1:0] rd_second,
    // step write, stage 1 to log2 NMAX - 1
    input  wire                           wr_valid,
    input  wire [            STAGE_W-1:0] wr_stage,
    input  wire [                    1:0] wr_chunk,
    input  wire [    PATHS*PES*LLR_W-1:0] wr_data,
    // pointer copy after a leaf
    input  wire                           copy_valid,
    input  wire [       PATHS*PATH_W-1:0] copy_origin,
    output wire [PATHS*STAGES*PATH_W-1:0] pointers
);

  localparam integer LOG2_NMAX = $clog2(NMAX);
  localparam integer WINDOW_W = PES * LLR_W;
  localparam integer ROWS = NMAX / 16;

  // ===========================================================================
  // Channel array
  // ===========================================================================
  reg [16*CH_W-1:0] channel_mem[0:ROWS-1];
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
    for (row = 0; row < ROWS; row = row + 1) begin : g_channel_row
      assign channel_flat[row*16*CH_W+:16*CH_W] = channel_mem[row];
    end
    for (position = 0; position < NMAX; position = position + 1) begin : g_channel_wide
      assign channel_wide[position*LLR_W+:LLR_W] = {
        {(LLR_W - CH_W) {channel_flat[position*CH_W+CH_W-1]}}, channel_flat[position*CH_W+:CH_W]
      };
    end
  endgenerate

  assign ch_head = channel_wide[0+:32*LLR_W];

  // Root windows: pairs (64c + i, N/2 + 64c + i), for every N up to NMAX
  localparam integer ROOT_CHUNKS = (NMAX / 2 > PES) ? NMAX / 2 / PES : 1;
  wire    [(LOG2_NMAX+1)*WINDOW_W-1:0] root_window;
  reg     [              WINDOW_W-1:0] root_first;
  reg     [              WINDOW_W-1:0] root_second;
  integer                              root_chunk;
  integer                              root_size;
  genvar size;

  generate
    for (size = 0; size <= LOG2_NMAX; size = size + 1) begin : g_root
      if ((size >= 5) && (size <= 7)) begin : g_narrow
        assign root_window[size*WINDOW_W+:WINDOW_W] = channel_wide[(1<<(size-1))*LLR_W+:WINDOW_W];
      end else if (size > 7) begin : g_wide
        localparam integer HALF = 1 << (size - 1);
        reg     [WINDOW_W-1:0] window;
        integer                chunk;

        always @(*) begin
          window = channel_wide[HALF*LLR_W+:WINDOW_W];
          for (chunk = 1; chunk < HALF / PES; chunk = chunk + 1) begin
            if (rd_chunk == chunk[1:0]) begin
              window = channel_wide[(HALF+chunk*PES)*LLR_W+:WINDOW_W];
            end
          end
        end

        assign root_window[size*WINDOW_W+:WINDOW_W] = window;
      end else begin : g_none
        assign root_window[size*WINDOW_W+:WINDOW_W] = {WINDOW_W{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    root_first = channel_wide[0+:WINDOW_W];
    for (root_chunk = 1; root_chunk < ROOT_CHUNKS; root_chunk = root_chunk + 1) begin
      if (rd_chunk == root_chunk[1:0]) begin
        root_first = channel_wide[root_chunk*WINDOW_W+:WINDOW_W];
      end
    end
    root_second = root_window[LOG2_NMAX*WINDOW_W+:WINDOW_W];
    for (root_size = 5; root_size < LOG2_NMAX; root_size = root_size + 1) begin
      if (log2n == root_size[STAGE_W-1:0]) begin
        root_second = root_window[root_size*WINDOW_W+:WINDOW_W];
      end
    end
  end

  // ===========================================================================
  // Path blocks
  // ===========================================================================
  // Block of stage s holds 2^s LLRs. A step writes one window of a stage up
  // to the window size, or one window-sized chunk of a larger stage, and
  // reads pairs (i, i + 2^(s-1)) of the block.
  wire [PATHS*WINDOW_W-1:0] bank_first;
  wire [PATHS*WINDOW_W-1:0] bank_second;
  wire [  PATHS*PATH_W-1:0] owner;
  wire                      root;
  genvar path;
  genvar stage;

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
      wire    [       WINDOW_W-1:0] data;
      wire    [STAGES*WINDOW_W-1:0] stage_first;
      wire    [STAGES*WINDOW_W-1:0] stage_second;
      reg     [       WINDOW_W-1:0] first;
      reg     [       WINDOW_W-1:0] second;
      integer                       pick;

      assign data = wr_data[path*WINDOW_W+:WINDOW_W];

      for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
        localparam [STAGE_W-1:0] STAGE = stage;
        localparam integer SIZE = 1 << stage;
        localparam integer HALF = SIZE / 2;
        localparam integer WRITE_LLRS = (SIZE < PES) ? SIZE : PES;
        localparam integer WRITES = SIZE / WRITE_LLRS;
        localparam integer READ_LLRS = (HALF < PES) ? HALF : PES;
        localparam integer READS = HALF / READ_LLRS;
        reg     [SIZE*LLR_W-1:0] block_reg;
        reg     [  WINDOW_W-1:0] read_first;
        reg     [  WINDOW_W-1:0] read_second;
        integer                  write_chunk;
        integer                  read_chunk;

        always @(posedge clk) begin
          for (write_chunk = 0; write_chunk < WRITES; write_chunk = write_chunk + 1) begin
            if (wr_valid && (wr_stage == STAGE) && (wr_chunk == write_chunk[1:0])) begin
              block_reg[write_chunk*WRITE_LLRS*LLR_W+:WRITE_LLRS*LLR_W] <=
                  data[0+:WRITE_LLRS*LLR_W];
            end
          end
        end

        always @(*) begin
          read_first  = {WINDOW_W{1'b0}};
          read_second = {WINDOW_W{1'b0}};
          for (read_chunk = 0; read_chunk < READS; read_chunk = read_chunk + 1) begin
            if (rd_chunk == read_chunk[1:0]) begin
              read_first[0+:READ_LLRS*LLR_W] =
                  block_reg[read_chunk*READ_LLRS*LLR_W+:READ_LLRS*LLR_W];
              read_second[0+:READ_LLRS*LLR_W] =
                  block_reg[(HALF+read_chunk*READ_LLRS)*LLR_W+:READ_LLRS*LLR_W];
            end
          end
        end

        assign stage_first[(stage-1)*WINDOW_W+:WINDOW_W]  = read_first;
        assign stage_second[(stage-1)*WINDOW_W+:WINDOW_W] = read_second;
      end

      always @(*) begin
        first  = {WINDOW_W{1'b0}};
        second = {WINDOW_W{1'b0}};
        for (pick = 1; pick <= STAGES; pick = pick + 1) begin
          if (rd_stage == pick[STAGE_W-1:0]) begin
            first  = stage_first[(pick-1)*WINDOW_W+:WINDOW_W];
            second = stage_second[(pick-1)*WINDOW_W+:WINDOW_W];
          end
        end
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
