// ---------------------------------------------------------------------------
// tmg_ratercv_drain.v : sub-block de-interleaving drain into store rows
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_ratercv_drain (
    clk,
    rst_n,
    start,
    log2n,
    fill,
    shift,
    acc_row_next,
    acc_data,
    acc_written,
    st_wr_valid,
    st_wr_ready,
    st_wr_row,
    st_wr_data,
    busy,
    nonzero_count
);

  `include "tmg_defs.vh"

  localparam integer BANKS = ROW_LLRS;
  localparam integer BANK_W = 4;
  localparam integer BLOCKS = 32;
  localparam integer BLOCK_W = 5;
  localparam integer ACC_ROW_W = 5;
  localparam integer LOG2G_W = 3;
  localparam integer FIFO_DEPTH = 8;
  localparam integer LEVEL_W = 4;
  localparam integer FIFO_W = ROW_W + ROW_DATA_W;
  localparam [LEVEL_W:0] CREDIT_LIMIT = 5'd8;
  localparam integer GAIN_RIGHT_W = 3;
  localparam integer GAIN_LEFT_W = 2;
  localparam integer GAIN_ROUND_W = 4;
  localparam integer ROUNDED_W = ACC_W + 1;
  localparam integer SCALED_W = ROUNDED_W + 2;
  localparam signed [SCALED_W-1:0] SCALED_MAX = 13'sd31;
  localparam signed [SCALED_W-1:0] SCALED_MIN = -13'sd31;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [LOG2N_W-1:0] log2n;
  input wire [CH_LLR_W-1:0] fill;
  input wire [Q_SHIFT_W-1:0] shift;
  output wire [BANKS*ACC_ROW_W-1:0] acc_row_next;
  input wire [BANKS*ACC_W-1:0] acc_data;
  input wire [BANKS-1:0] acc_written;
  output wire st_wr_valid;
  input wire st_wr_ready;
  output wire [ROW_W-1:0] st_wr_row;
  output wire [ROW_DATA_W-1:0] st_wr_data;
  output wire busy;
  output wire [ROW_W+BANK_W:0] nonzero_count;

  // ===========================================================================
  // Sub-block interleaver tables
  // ===========================================================================
  function [BLOCK_W-1:0] subblock_pattern;
    input [BLOCK_W-1:0] index;
    begin
      case (index)
        5'd0:    subblock_pattern = 5'd0;
        5'd1:    subblock_pattern = 5'd1;
        5'd2:    subblock_pattern = 5'd2;
        5'd3:    subblock_pattern = 5'd4;
        5'd4:    subblock_pattern = 5'd3;
        5'd5:    subblock_pattern = 5'd5;
        5'd6:    subblock_pattern = 5'd6;
        5'd7:    subblock_pattern = 5'd7;
        5'd8:    subblock_pattern = 5'd8;
        5'd9:    subblock_pattern = 5'd16;
        5'd10:   subblock_pattern = 5'd9;
        5'd11:   subblock_pattern = 5'd17;
        5'd12:   subblock_pattern = 5'd10;
        5'd13:   subblock_pattern = 5'd18;
        5'd14:   subblock_pattern = 5'd11;
        5'd15:   subblock_pattern = 5'd19;
        5'd16:   subblock_pattern = 5'd12;
        5'd17:   subblock_pattern = 5'd20;
        5'd18:   subblock_pattern = 5'd13;
        5'd19:   subblock_pattern = 5'd21;
        5'd20:   subblock_pattern = 5'd14;
        5'd21:   subblock_pattern = 5'd22;
        5'd22:   subblock_pattern = 5'd15;
        5'd23:   subblock_pattern = 5'd23;
        5'd24:   subblock_pattern = 5'd24;
        5'd25:   subblock_pattern = 5'd25;
        5'd26:   subblock_pattern = 5'd26;
        5'd27:   subblock_pattern = 5'd28;
        5'd28:   subblock_pattern = 5'd27;
        5'd29:   subblock_pattern = 5'd29;
        5'd30:   subblock_pattern = 5'd30;
        default: subblock_pattern = 5'd31;
      endcase
    end
  endfunction

  // Inverse pattern, entry q at bits 5q+4:5q
  function [BLOCKS*BLOCK_W-1:0] pattern_inverse;
    input integer unused;
    integer index;
    reg [BLOCK_W-1:0] entry;
    begin
      pattern_inverse = {BLOCKS * BLOCK_W{1'b0}};
      for (index = 0; index < BLOCKS; index = index + 1) begin
        entry = index[BLOCK_W-1:0];
        pattern_inverse[BLOCK_W*subblock_pattern(entry)+:BLOCK_W] = entry;
      end
    end
  endfunction

  localparam [BLOCKS*BLOCK_W-1:0] PATTERN_INVERSE = pattern_inverse(0);

  // A store row holds G = 2^log2g sub-blocks, and sub-block q reads the
  // accumulator banks of group Pinv(q) mod G. Bit 32*log2g + q is set when an
  // earlier sub-block of the same row uses that group, so q waits for the
  // second drain cycle of its row. No group is used three times. The table
  // has eight entries of 32 bits so that every log2g code indexes inside it.
  function [8*BLOCKS-1:0] second_phase_table;
    input integer unused;
    integer log2g;
    integer entry;
    integer other;
    integer first;
    reg [BLOCK_W-1:0] group_mask;
    begin
      second_phase_table = {8 * BLOCKS{1'b0}};
      for (log2g = 0; log2g < 5; log2g = log2g + 1) begin
        group_mask = ~(5'h1f << log2g);
        for (entry = 0; entry < BLOCKS; entry = entry + 1) begin
          first = (entry >> log2g) << log2g;
          for (other = first; other < entry; other = other + 1) begin
            if ((PATTERN_INVERSE[BLOCK_W*other+:BLOCK_W] & group_mask) ==
                (PATTERN_INVERSE[BLOCK_W*entry+:BLOCK_W] & group_mask)) begin
              second_phase_table[BLOCKS*log2g+entry] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  localparam [8*BLOCKS-1:0] SECOND_PHASE = second_phase_table(0);

  // Bit 32*log2g + r is set when store row r takes two drain cycles
  function [8*BLOCKS-1:0] two_phase_table;
    input integer unused;
    integer log2g;
    integer entry;
    begin
      two_phase_table = {8 * BLOCKS{1'b0}};
      for (log2g = 0; log2g < 5; log2g = log2g + 1) begin
        for (entry = 0; entry < BLOCKS; entry = entry + 1) begin
          if (SECOND_PHASE[BLOCKS*log2g+entry]) begin
            two_phase_table[BLOCKS*log2g+(entry>>log2g)] = 1'b1;
          end
        end
      end
    end
  endfunction

  localparam [8*BLOCKS-1:0] TWO_PHASE_ROWS = two_phase_table(0);

  // ===========================================================================
  // Job constants
  // ===========================================================================
  reg [LOG2G_W-1:0] log2g_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg [CH_LLR_W-1:0] fill_reg;
  reg [LOG2G_W-1:0] log2g_next;
  wire [LOG2G_W-1:0] log2b;

  // Sub-blocks per store row, log2 (N = 512 has one)
  always @* begin
    case (log2n)
      4'd5:    log2g_next = 3'd4;
      4'd6:    log2g_next = 3'd3;
      4'd7:    log2g_next = 3'd2;
      4'd8:    log2g_next = 3'd1;
      default: log2g_next = 3'd0;
    endcase
  end

  assign log2b = 3'd4 - log2g_reg;

  always @(posedge clk) begin
    if (start) begin
      log2g_reg    <= log2g_next;
      last_row_reg <= 5'h1f >> log2g_next;
      fill_reg     <= fill;
    end
  end

  // ===========================================================================
  // Row and phase counter
  // ===========================================================================
  reg                active_reg;
  reg  [  ROW_W-1:0] row_reg;
  reg                phase_reg;
  reg  [LEVEL_W-1:0] inflight_reg;
  reg                active_next;
  reg  [  ROW_W-1:0] row_next;
  reg                phase_next;
  reg  [LEVEL_W-1:0] inflight_next;
  wire [LEVEL_W-1:0] fifo_level;
  wire               fifo_in_valid;
  wire               fifo_in_ready;
  wire               fifo_out_valid;
  wire               fifo_empty;
  wire [  LEVEL_W:0] credit;
  wire               issue;
  wire               two_phases;
  wire               last_phase;
  wire               final_row;

  // A row is issued only when the FIFO has room for it and every row ahead
  // of it, so the read pipeline never stalls on the store.
  assign credit     = {1'b0, fifo_level} + {1'b0, inflight_reg};
  assign issue      = active_reg && (credit < CREDIT_LIMIT);
  assign two_phases = TWO_PHASE_ROWS[{log2g_reg, row_reg}];
  assign last_phase = phase_reg || !two_phases;
  assign final_row  = last_phase && (row_reg == last_row_reg);

  always @* begin
    active_next   = active_reg;
    row_next      = row_reg;
    phase_next    = phase_reg;
    inflight_next = inflight_reg;

    if (start) begin
      active_next = 1'b1;
      row_next    = {ROW_W{1'b0}};
      phase_next  = 1'b0;
    end else if (issue) begin
      if (final_row) begin
        active_next = 1'b0;
      end else if (last_phase) begin
        row_next   = row_reg + 1'b1;
        phase_next = 1'b0;
      end else begin
        phase_next = 1'b1;
      end
    end

    if (issue && last_phase && !(fifo_in_valid && fifo_in_ready)) begin
      inflight_next = inflight_reg + 1'b1;
    end else if (!(issue && last_phase) && fifo_in_valid && fifo_in_ready) begin
      inflight_next = inflight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      row_reg      <= {ROW_W{1'b0}};
      phase_reg    <= 1'b0;
      inflight_reg <= {LEVEL_W{1'b0}};
    end else begin
      active_reg   <= active_next;
      row_reg      <= row_next;
      phase_reg    <= phase_next;
      inflight_reg <= inflight_next;
    end
  end

  // ===========================================================================
  // Stage 1: issued row and phase
  // ===========================================================================
  reg             issue_valid_reg;
  reg [ROW_W-1:0] issue_row_reg;
  reg             issue_phase_reg;
  reg             issue_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    issue_row_reg   <= row_reg;
    issue_phase_reg <= phase_reg;
    issue_last_reg  <= last_phase;
  end

  // ===========================================================================
  // Stage 2: sub-blocks of the row
  // ===========================================================================
  reg                         block_valid_reg;
  reg     [        ROW_W-1:0] block_row_reg;
  reg                         block_last_reg;
  reg     [        BANKS-1:0] block_active_reg;
  reg     [BANKS*BLOCK_W-1:0] block_source_reg;
  reg     [        BANKS-1:0] block_active_next;
  reg     [BANKS*BLOCK_W-1:0] block_source_next;
  reg     [      BLOCK_W-1:0] block_index;
  integer                     block;

  always @* begin
    for (block = 0; block < BANKS; block = block + 1) begin
      block_index = (issue_row_reg << log2g_reg) | block[BLOCK_W-1:0];
      block_source_next[BLOCK_W*block+:BLOCK_W] = PATTERN_INVERSE[BLOCK_W*block_index+:BLOCK_W];
      block_active_next[block] = issue_valid_reg && (block < (1 << log2g_reg)) &&
          (SECOND_PHASE[{log2g_reg, block_index}] == issue_phase_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      block_valid_reg <= 1'b0;
    end else begin
      block_valid_reg <= issue_valid_reg;
    end
  end

  always @(posedge clk) begin
    block_row_reg    <= issue_row_reg;
    block_last_reg   <= issue_last_reg;
    block_active_reg <= block_active_next;
    block_source_reg <= block_source_next;
  end

  // ===========================================================================
  // Stage 3: bank and accumulator row of each lane
  // ===========================================================================
  reg                           lane_valid_reg;
  reg     [          ROW_W-1:0] lane_row_reg;
  reg                           lane_last_reg;
  reg     [          BANKS-1:0] lane_active_reg;
  reg     [   BANKS*BANK_W-1:0] lane_bank_reg;
  reg     [BANKS*ACC_ROW_W-1:0] lane_acc_row_reg;
  reg     [          BANKS-1:0] lane_active_next;
  reg     [   BANKS*BANK_W-1:0] lane_bank_next;
  reg     [BANKS*ACC_ROW_W-1:0] lane_acc_row_next;
  reg     [         BANK_W-1:0] lane_block;
  reg     [         BANK_W-1:0] lane_offset;
  reg     [        BLOCK_W-1:0] lane_source;
  reg     [         BANK_W-1:0] lane_group;
  integer                       lane;

  always @* begin
    for (lane = 0; lane < BANKS; lane = lane + 1) begin
      lane_block = lane[BANK_W-1:0] >> log2b;
      lane_offset = lane[BANK_W-1:0] & ~(4'hf << log2b);
      lane_source = block_source_reg[BLOCK_W*lane_block+:BLOCK_W];
      lane_group = lane_source[BANK_W-1:0] & ~(4'hf << log2g_reg);
      lane_bank_next[BANK_W*lane+:BANK_W] = (lane_group << log2b) | lane_offset;
      lane_acc_row_next[ACC_ROW_W*lane+:ACC_ROW_W] = lane_source >> log2g_reg;
      lane_active_next[lane] = block_active_reg[lane_block];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= block_valid_reg;
    end
  end

  always @(posedge clk) begin
    lane_row_reg     <= block_row_reg;
    lane_last_reg    <= block_last_reg;
    lane_active_reg  <= lane_active_next;
    lane_bank_reg    <= lane_bank_next;
    lane_acc_row_reg <= lane_acc_row_next;
  end

  // ===========================================================================
  // Stage 4: accumulator row of each bank
  // ===========================================================================
  reg                           read_valid_reg;
  reg     [          ROW_W-1:0] read_row_reg;
  reg                           read_last_reg;
  reg     [          BANKS-1:0] read_active_reg;
  reg     [   BANKS*BANK_W-1:0] read_bank_reg;
  reg     [          BANKS-1:0] read_used_reg;
  reg     [BANKS*ACC_ROW_W-1:0] read_acc_row_next;
  reg     [          BANKS-1:0] read_used_next;
  integer                       bank;
  integer                       source;

  always @* begin
    read_acc_row_next = {BANKS * ACC_ROW_W{1'b0}};
    read_used_next    = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (source = 0; source < BANKS; source = source + 1) begin
        if (lane_active_reg[source] && (lane_bank_reg[BANK_W*source+:BANK_W] == bank[BANK_W-1:0])) begin
          read_acc_row_next[ACC_ROW_W*bank+:ACC_ROW_W] =
              read_acc_row_next[ACC_ROW_W*bank+:ACC_ROW_W] |
              lane_acc_row_reg[ACC_ROW_W*source+:ACC_ROW_W];
          read_used_next[bank] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= lane_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_row_reg    <= lane_row_reg;
    read_last_reg   <= lane_last_reg;
    read_active_reg <= lane_active_reg;
    read_bank_reg   <= lane_bank_reg;
    read_used_reg   <= read_used_next;
  end

  // The accumulator registers this row address, beside its own for the adds
  assign acc_row_next = read_acc_row_next;

  // ===========================================================================
  // Stage 5: bank data
  // ===========================================================================
  reg                    data_valid_reg;
  reg [       ROW_W-1:0] data_row_reg;
  reg                    data_last_reg;
  reg [       BANKS-1:0] data_active_reg;
  reg [BANKS*BANK_W-1:0] data_bank_reg;
  reg [ BANKS*ACC_W-1:0] data_acc_reg;
  reg [       BANKS-1:0] data_written_reg;
  reg [       BANKS-1:0] data_used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    data_row_reg     <= read_row_reg;
    data_last_reg    <= read_last_reg;
    data_active_reg  <= read_active_reg;
    data_bank_reg    <= read_bank_reg;
    data_acc_reg     <= acc_data;
    data_written_reg <= acc_written;
    data_used_reg    <= read_used_reg;
  end

  // ===========================================================================
  // Gain of the adaptive mode
  // ===========================================================================
  // The shift settles a few cycles after the last beat and holds through the
  // drain, so its decode is registered every cycle. A negative value adds one
  // less before the arithmetic shift, which rounds its magnitude exactly as
  // the positive one's.
  reg [GAIN_RIGHT_W-1:0] gain_right_reg;
  reg [ GAIN_LEFT_W-1:0] gain_left_reg;
  reg [GAIN_ROUND_W-1:0] gain_round_reg;
  reg [GAIN_ROUND_W-1:0] gain_round_low_reg;

  always @(posedge clk) begin
    case (shift)
      4'd1: begin
        gain_right_reg     <= 3'd1;
        gain_left_reg      <= 2'd0;
        gain_round_reg     <= 4'd1;
        gain_round_low_reg <= 4'd0;
      end
      4'd2: begin
        gain_right_reg     <= 3'd2;
        gain_left_reg      <= 2'd0;
        gain_round_reg     <= 4'd2;
        gain_round_low_reg <= 4'd1;
      end
      4'd3: begin
        gain_right_reg     <= 3'd3;
        gain_left_reg      <= 2'd0;
        gain_round_reg     <= 4'd4;
        gain_round_low_reg <= 4'd3;
      end
      4'd4: begin
        gain_right_reg     <= 3'd4;
        gain_left_reg      <= 2'd0;
        gain_round_reg     <= 4'd8;
        gain_round_low_reg <= 4'd7;
      end
      4'hf: begin
        gain_right_reg     <= 3'd0;
        gain_left_reg      <= 2'd1;
        gain_round_reg     <= 4'd0;
        gain_round_low_reg <= 4'd0;
      end
      4'he: begin
        gain_right_reg     <= 3'd0;
        gain_left_reg      <= 2'd2;
        gain_round_reg     <= 4'd0;
        gain_round_low_reg <= 4'd0;
      end
      default: begin
        gain_right_reg     <= 3'd0;
        gain_left_reg      <= 2'd0;
        gain_round_reg     <= 4'd0;
        gain_round_low_reg <= 4'd0;
      end
    endcase
  end

  // ===========================================================================
  // Stage 6: channel LLRs, unwritten positions filled
  // ===========================================================================
  reg                      gain_valid_reg;
  reg [         ROW_W-1:0] gain_row_reg;
  reg                      gain_last_reg;
  reg [         BANKS-1:0] gain_active_reg;
  reg [  BANKS*BANK_W-1:0] gain_bank_reg;
  reg [BANKS*CH_LLR_W-1:0] gain_llr_reg;
  reg [         BANKS-1:0] gain_nonzero_reg;
  reg [BANKS*CH_LLR_W-1:0] gain_llr_next;
  reg [         BANKS-1:0] gain_nonzero_next;
  reg [         ACC_W-1:0] acc_value;
  reg [  GAIN_ROUND_W-1:0] round_offset;
  reg [     ROUNDED_W-1:0] rounded;
  reg [     ROUNDED_W-1:0] shifted;
  reg [      SCALED_W-1:0] scaled;
  reg [      CH_LLR_W-1:0] channel_llr;

  // Fill values are never counted, so punctured and shortened positions
  // stay out of the nonzero count.
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      acc_value = data_acc_reg[ACC_W*bank+:ACC_W];
      round_offset = acc_value[ACC_W-1] ? gain_round_low_reg : gain_round_reg;
      rounded = {acc_value[ACC_W-1], acc_value} +
          {{(ROUNDED_W - GAIN_ROUND_W) {1'b0}}, round_offset};
      shifted = $signed(rounded) >>> gain_right_reg;
      scaled = {{(SCALED_W - ROUNDED_W) {shifted[ROUNDED_W-1]}}, shifted} << gain_left_reg;
      if ($signed(scaled) > $signed(SCALED_MAX)) begin
        channel_llr = SCALED_MAX[CH_LLR_W-1:0];
      end else if ($signed(scaled) < $signed(SCALED_MIN)) begin
        channel_llr = SCALED_MIN[CH_LLR_W-1:0];
      end else begin
        channel_llr = scaled[CH_LLR_W-1:0];
      end
      gain_llr_next[CH_LLR_W*bank+:CH_LLR_W] = data_written_reg[bank] ? channel_llr : fill_reg;
      gain_nonzero_next[bank] = data_used_reg[bank] && data_written_reg[bank] &&
          (channel_llr != {CH_LLR_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_valid_reg <= 1'b0;
    end else begin
      gain_valid_reg <= data_valid_reg;
    end
  end

  always @(posedge clk) begin
    gain_row_reg     <= data_row_reg;
    gain_last_reg    <= data_last_reg;
    gain_active_reg  <= data_active_reg;
    gain_bank_reg    <= data_bank_reg;
    gain_llr_reg     <= gain_llr_next;
    gain_nonzero_reg <= gain_nonzero_next;
  end

  // ===========================================================================
  // Stage 7: lane crossbar and row assembly
  // ===========================================================================
  reg [ROW_DATA_W-1:0] row_llr_reg;
  reg [ROW_DATA_W-1:0] row_llr_next;
  reg [    BANK_W-1:0] lane_bank;

  always @* begin
    for (lane = 0; lane < BANKS; lane = lane + 1) begin
      lane_bank = gain_bank_reg[BANK_W*lane+:BANK_W];
      row_llr_next[CH_LLR_W*lane+:CH_LLR_W] =
          gain_active_reg[lane] ? gain_llr_reg[CH_LLR_W*lane_bank+:CH_LLR_W] :
          row_llr_reg[CH_LLR_W*lane+:CH_LLR_W];
    end
  end

  always @(posedge clk) begin
    if (gain_valid_reg) begin
      row_llr_reg <= row_llr_next;
    end
  end

  assign fifo_in_valid = gain_valid_reg && gain_last_reg;

  // ===========================================================================
  // Nonzero count
  // ===========================================================================
  // LLRs of written positions only, final once busy is low
  localparam integer COUNT_W = ROW_W + BANK_W + 1;

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] phase_count;

  always @* begin
    phase_count = {COUNT_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      phase_count = phase_count + {{(COUNT_W - 1) {1'b0}}, gain_nonzero_reg[bank]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (gain_valid_reg) begin
      count_reg <= count_reg + phase_count;
    end
  end

  assign nonzero_count = count_reg;

  // ===========================================================================
  // Store write queue
  // ===========================================================================
  tmg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_row_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_in_valid),
      .s_ready(fifo_in_ready),
      .s_data ({gain_row_reg, row_llr_next}),
      .m_valid(fifo_out_valid),
      .m_ready(st_wr_ready),
      .m_data ({st_wr_row, st_wr_data}),
      // The FIFO never fills, because rows are issued against its level.
      /* verilator lint_off PINCONNECTEMPTY */
      .full   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .empty  (fifo_empty),
      .level  (fifo_level)
  );

  assign st_wr_valid = rst_n && fifo_out_valid;
  assign busy        = active_reg || (inflight_reg != {LEVEL_W{1'b0}}) || !fifo_empty;

endmodule

`default_nettype wire
