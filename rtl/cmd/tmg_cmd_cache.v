// ---------------------------------------------------------------------------
// tmg_cmd_cache.v : occasion outcome cache with SECDED and recheck
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_cache (
    clk,
    rst_n,
    clear,
    wr_valid,
    wr_ready,
    wr_entry,
    wr_outcome,
    wr_found,
    wr_rnti,
    wr_engine,
    wr_bp_iters,
    wr_bp_class,
    wr_retried,
    wr_metric,
    wr_bp_extra,
    wr_q_shift,
    wr_payload,
    wr_length,
    rd_valid,
    rd_ready,
    rd_entry,
    rd_stored,
    rd_rntis,
    rd_rnti_count,
    rd_length,
    rd_done_pulse,
    rd_complete,
    rd_found,
    rd_rnti,
    rd_rnti_idx,
    rd_engine,
    rd_bp_iters,
    rd_bp_class,
    rd_retried,
    rd_metric,
    rd_bp_extra,
    rd_q_shift,
    rd_payload,
    cache_ecc_valid,
    cache_ecc_uncorrectable,
    cache_ecc_entry,
    cache_ecc_syndrome,
    internal_err_pulse,
    cache_inject_arm,
    inject_double,
    inject_bit0,
    inject_bit1,
    cache_inject_taken_pulse
);

  `include "tmg_defs.vh"

  parameter integer DEPTH = CACHE_DEPTH;

  localparam integer ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LENGTH_W = 8;
  localparam integer UNION_W = RNTI_MAX * RNTI_W;
  localparam integer COUNT_W = 3;
  localparam integer BEAT_W = 8;
  localparam integer BEAT_COUNT_W = 4;
  localparam integer PADDED_W = 144;
  localparam integer ONES_W = 24;
  localparam integer FEED_W = PADDED_W + ONES_W + BEAT_W;

  // Entry fields
  localparam integer C_OUTCOME_BIT = 0;
  localparam integer C_FOUND_BIT = 1;
  localparam integer C_RNTI_LSB = 2;
  localparam integer C_ENGINE_LSB = 18;
  localparam integer C_BP_ITERS_LSB = 20;
  localparam integer C_BP_CLASS_LSB = 26;
  localparam integer C_RETRIED_BIT = 29;
  localparam integer C_METRIC_LSB = 30;
  localparam integer C_PARITY_LSB = 40;
  localparam integer C_PAYLOAD_LSB = 64;
  localparam integer C_BP_EXTRA_LSB = C_PAYLOAD_LSB + A_MAX;
  localparam integer C_Q_SHIFT_LSB = C_BP_EXTRA_LSB + BP_LIST_W;
  localparam integer C_USED_W = C_Q_SHIFT_LSB + Q_SHIFT_W;

  // Write states
  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_PARITY = 2'd1;
  localparam [1:0] WRITE_ENCODE = 2'd2;
  localparam [1:0] WRITE_RAM = 2'd3;

  // Read states
  localparam [2:0] READ_IDLE = 3'd0;
  localparam [2:0] READ_RAM = 3'd1;
  localparam [2:0] READ_DECODE = 3'd2;
  localparam [2:0] READ_FILTER = 3'd3;
  localparam [2:0] READ_RECHECK = 3'd4;
  localparam [2:0] READ_WAIT = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Leader outcome at its retirement
  input wire wr_valid;
  output wire wr_ready;
  input wire [OCC_W-1:0] wr_entry;
  input wire wr_outcome;
  input wire wr_found;
  input wire [RNTI_W-1:0] wr_rnti;
  input wire [R_ENGINE_W-1:0] wr_engine;
  input wire [BP_ITER_W-1:0] wr_bp_iters;
  input wire [BP_CLASS_W-1:0] wr_bp_class;
  input wire wr_retried;
  input wire [PM_W-1:0] wr_metric;
  input wire [BP_LIST_W-1:0] wr_bp_extra;
  input wire [Q_SHIFT_W-1:0] wr_q_shift;
  input wire [A_MAX-1:0] wr_payload;
  input wire [LENGTH_W-1:0] wr_length;

  // Follower lookup
  input wire rd_valid;
  output wire rd_ready;
  input wire [OCC_W-1:0] rd_entry;
  output wire rd_stored;
  input wire [UNION_W-1:0] rd_rntis;
  input wire [COUNT_W-1:0] rd_rnti_count;
  input wire [LENGTH_W-1:0] rd_length;
  output wire rd_done_pulse;
  output wire rd_complete;
  output wire rd_found;
  output wire [RNTI_W-1:0] rd_rnti;
  output wire [R_RNTI_IDX_W-1:0] rd_rnti_idx;
  output wire [R_ENGINE_W-1:0] rd_engine;
  output wire [BP_ITER_W-1:0] rd_bp_iters;
  output wire [BP_CLASS_W-1:0] rd_bp_class;
  output wire rd_retried;
  output wire [PM_W-1:0] rd_metric;
  output wire [BP_LIST_W-1:0] rd_bp_extra;
  output wire [Q_SHIFT_W-1:0] rd_q_shift;
  output wire [A_MAX-1:0] rd_payload;

  // Error unit
  output wire cache_ecc_valid;
  output wire cache_ecc_uncorrectable;
  output wire [OCC_W-1:0] cache_ecc_entry;
  output wire [CACHE_CHECK_W-1:0] cache_ecc_syndrome;
  output wire internal_err_pulse;
  input wire cache_inject_arm;
  input wire inject_double;
  input wire [EI_BIT_W-1:0] inject_bit0;
  input wire [EI_BIT_W-1:0] inject_bit1;
  output wire cache_inject_taken_pulse;

  // ===========================================================================
  // Write
  // ===========================================================================
  // The parity bits of a found outcome are recomputed and stored scrambled
  // with its RNTI, so a follower's recheck covers payload and RNTI alike.
  // Both CRCs start from zero and take the 24 leading ones as data, after
  // enough zeros to fill the first beat. Every beat is then whole, which
  // keeps the partial-beat logic off the CRC loop.
  reg  [              1:0] write_state_reg;
  reg  [        OCC_W-1:0] write_entry_reg;
  reg  [ CACHE_DATA_W-1:0] write_data_reg;
  reg  [       FEED_W-1:0] shift_reg;
  reg  [     LENGTH_W-1:0] remaining_reg;
  reg                      first_beat_reg;
  reg  [ CACHE_WORD_W-1:0] code_reg;
  reg                      taken_reg;
  wire                     write_take;
  wire                     beat_valid;
  wire                     beat_last;
  wire [              2:0] write_pad;
  wire                     crc_valid;
  wire [             23:0] crc;
  wire [             23:0] parity;
  wire [CACHE_CHECK_W-1:0] write_check;
  wire                     ram_write;
  wire                     read_start;
  genvar bit_index;

  assign wr_ready   = (write_state_reg == WRITE_IDLE);
  assign write_take = wr_valid && wr_ready;
  assign beat_valid = (write_state_reg == WRITE_PARITY) && (remaining_reg != {LENGTH_W{1'b0}});
  assign beat_last  = (remaining_reg <= BEAT_W[LENGTH_W-1:0]);
  assign write_pad  = 3'd0 - wr_length[2:0];
  assign ram_write  = (write_state_reg == WRITE_RAM) && !read_start;

  // RNTI bit 15 scrambles parity bit 8 and RNTI bit 0 parity bit 23
  generate
    for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin : g_scramble
      if (bit_index < 8) begin : g_plain
        assign parity[bit_index] = crc[bit_index];
      end else begin : g_scrambled
        assign parity[bit_index] = crc[bit_index] ^ write_data_reg[C_RNTI_LSB+23-bit_index];
      end
    end
  endgenerate

  tmg_crc_calc #(
      .DATA_W (BEAT_W),
      .COUNT_W(BEAT_COUNT_W),
      .LATENCY(CRC_CALC_LATENCY)
  ) u_parity (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_start (first_beat_reg),
      .in_ones  (1'b0),
      .in_poly  (CRC_POLY_24C),
      .in_data  (shift_reg[BEAT_W-1:0]),
      .in_count (BEAT_W[BEAT_COUNT_W-1:0]),
      .in_last  (beat_last),
      .out_valid(crc_valid),
      .out_crc  (crc)
  );

  tmg_secded_cache_enc u_encode (
      .data (write_data_reg),
      .check(write_check)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      taken_reg       <= 1'b0;
    end else begin
      taken_reg <= 1'b0;
      case (write_state_reg)
        WRITE_IDLE: begin
          if (write_take && wr_outcome) begin
            write_state_reg <= wr_found ? WRITE_PARITY : WRITE_ENCODE;
          end
        end
        WRITE_PARITY: begin
          if (crc_valid) begin
            write_state_reg <= WRITE_ENCODE;
          end
        end
        WRITE_ENCODE: begin
          write_state_reg <= WRITE_RAM;
          taken_reg       <= cache_inject_arm;
        end
        default: begin
          if (ram_write) begin
            write_state_reg <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  integer flip;

  always @(posedge clk) begin
    if (write_take) begin
      write_entry_reg <= wr_entry;
      write_data_reg <= {CACHE_DATA_W{1'b0}};
      write_data_reg[C_OUTCOME_BIT] <= wr_outcome;
      write_data_reg[C_FOUND_BIT] <= wr_outcome && wr_found;
      write_data_reg[C_RNTI_LSB+:RNTI_W] <= wr_rnti;
      write_data_reg[C_ENGINE_LSB+:R_ENGINE_W] <= wr_engine;
      write_data_reg[C_BP_ITERS_LSB+:BP_ITER_W] <= wr_bp_iters;
      write_data_reg[C_BP_CLASS_LSB+:BP_CLASS_W] <= wr_bp_class;
      write_data_reg[C_RETRIED_BIT] <= wr_retried;
      write_data_reg[C_METRIC_LSB+:PM_W] <= wr_metric;
      write_data_reg[C_BP_EXTRA_LSB+:BP_LIST_W] <= wr_bp_extra;
      write_data_reg[C_Q_SHIFT_LSB+:Q_SHIFT_W] <= wr_q_shift;
      write_data_reg[C_PAYLOAD_LSB+:A_MAX] <= wr_payload;
      shift_reg <= {{(FEED_W - ONES_W - A_MAX) {1'b0}}, wr_payload, {ONES_W{1'b1}}} << write_pad;
      remaining_reg <= wr_length + ONES_W[LENGTH_W-1:0] + {{(LENGTH_W - 3) {1'b0}}, write_pad};
      first_beat_reg <= 1'b1;
    end else if (beat_valid) begin
      shift_reg      <= shift_reg >> BEAT_W;
      remaining_reg  <= beat_last ? {LENGTH_W{1'b0}} : remaining_reg - BEAT_W[LENGTH_W-1:0];
      first_beat_reg <= 1'b0;
    end
    if (write_state_reg == WRITE_PARITY && crc_valid) begin
      write_data_reg[C_PARITY_LSB+:24] <= parity;
    end

    // Injected upsets flip bits of the stored code word. Two flips of one
    // bit cancel, as in the store.
    if (write_state_reg == WRITE_ENCODE) begin
      for (flip = 0; flip < CACHE_WORD_W; flip = flip + 1) begin
        if (flip < CACHE_DATA_W) begin
          code_reg[flip] <= write_data_reg[flip] ^ (cache_inject_arm &&
              ((inject_bit0 == flip[EI_BIT_W-1:0]) !=
               (inject_double && inject_bit1 == flip[EI_BIT_W-1:0])));
        end else begin
          code_reg[flip] <= write_check[flip-CACHE_DATA_W] ^ (cache_inject_arm &&
              ((inject_bit0 == flip[EI_BIT_W-1:0]) !=
               (inject_double && inject_bit1 == flip[EI_BIT_W-1:0])));
        end
      end
    end
  end

  // ===========================================================================
  // Cache RAM
  // ===========================================================================
  wire [CACHE_WORD_W-1:0] ram_rdata;
  wire [     ENTRY_W-1:0] ram_addr;
  wire                    unused_entry;
  reg  [       OCC_W-1:0] read_entry_reg;

  // A reduced build keeps the full position for the error unit and drops
  // the high bits at the RAM
  assign ram_addr = read_start ? rd_entry[ENTRY_W-1:0] : write_entry_reg[ENTRY_W-1:0];
  assign unused_entry = ^write_entry_reg;

  tmg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CACHE_WORD_W),
      .MACRO("fakeram7_64x256")
  ) u_ram (
      .clk  (clk),
      .ce   (ram_write || read_start),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(code_reg),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Stored flags
  // ===========================================================================
  // The RAM is not reset and keeps the words of older occasions, so a word
  // counts only while its flag is set. A leader without an outcome clears
  // its flag and leaves the RAM alone.
  reg     [DEPTH-1:0] stored_reg;
  reg                 stored_read;
  integer             slot;
  integer             word;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored_reg <= {DEPTH{1'b0}};
    end else begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (write_take && wr_entry == slot[OCC_W-1:0]) begin
          stored_reg[slot] <= wr_outcome;
        end else if (clear) begin
          stored_reg[slot] <= 1'b0;
        end
      end
    end
  end

  // A position past the last word reads as not stored
  always @(*) begin
    stored_read = 1'b0;
    for (word = 0; word < DEPTH; word = word + 1) begin
      if (rd_entry == word[OCC_W-1:0]) begin
        stored_read = stored_reg[word];
      end
    end
  end

  assign rd_stored = stored_read;

  // ===========================================================================
  // Follower lookup
  // ===========================================================================
  reg  [              2:0] read_state_reg;
  reg  [      UNION_W-1:0] own_rntis_reg;
  reg  [      COUNT_W-1:0] own_count_reg;
  reg  [     LENGTH_W-1:0] read_length_reg;
  reg                      done_reg;
  reg                      complete_reg;
  reg                      found_reg;
  reg  [ R_RNTI_IDX_W-1:0] rnti_idx_reg;
  reg  [ CACHE_DATA_W-1:0] entry_reg;
  reg                      ecc_valid_reg;
  reg                      ecc_uncorrectable_reg;
  reg  [CACHE_CHECK_W-1:0] ecc_syndrome_reg;
  reg                      internal_reg;
  wire                     decoded_valid;
  wire [ CACHE_DATA_W-1:0] decoded_data;
  wire                     decoded_corrected;
  wire                     decoded_uncorrectable;
  wire [CACHE_CHECK_W-1:0] decoded_syndrome;
  wire                     unused_decoded;

  // A read waits for a write in progress, and a write for a read in its
  // first cycle, so the one port is never asked twice.
  assign rd_ready = (read_state_reg == READ_IDLE) && (write_state_reg == WRITE_IDLE) && !wr_valid;
  assign read_start = rd_valid && rd_ready;
  assign unused_decoded = ^decoded_data[CACHE_DATA_W-1:C_USED_W];

  tmg_secded_cache_dec #(
      .LATENCY(SECDED_DEC_LATENCY)
  ) u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (read_state_reg == READ_RAM),
      .in_data          (ram_rdata[CACHE_DATA_W-1:0]),
      .in_check         (ram_rdata[CACHE_WORD_W-1:CACHE_DATA_W]),
      .out_valid        (decoded_valid),
      .out_data         (decoded_data),
      .out_corrected    (decoded_corrected),
      .out_uncorrectable(decoded_uncorrectable),
      .out_syndrome     (decoded_syndrome)
  );

  // Lowest index of the matched RNTI in the follower's own list
  reg                        in_list;
  reg     [R_RNTI_IDX_W-1:0] own_index;
  integer                    item;

  always @(*) begin
    in_list   = 1'b0;
    own_index = {R_RNTI_IDX_W{1'b0}};
    for (item = RNTI_MAX - 1; item >= 0; item = item - 1) begin
      if (item < own_count_reg &&
          own_rntis_reg[item*RNTI_W+:RNTI_W] == entry_reg[C_RNTI_LSB+:RNTI_W]) begin
        in_list   = 1'b1;
        own_index = item[R_RNTI_IDX_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Recheck
  // ===========================================================================
  // The stored payload runs through the same narrow CRC as at the write, and
  // the result, scrambled with the stored RNTI, must equal the stored parity.
  reg  [  FEED_W-1:0] check_shift_reg;
  reg  [LENGTH_W-1:0] check_remaining_reg;
  reg                 check_first_reg;
  wire                check_beat_valid;
  wire                check_beat_last;
  wire [         2:0] check_pad;
  wire                recheck_done;
  wire [        23:0] check_crc;
  wire [        23:0] check_parity;
  wire                recheck_pass;

  assign check_beat_valid = (read_state_reg == READ_RECHECK) &&
      (check_remaining_reg != {LENGTH_W{1'b0}});
  assign check_beat_last = (check_remaining_reg <= BEAT_W[LENGTH_W-1:0]);
  assign check_pad = 3'd0 - read_length_reg[2:0];
  assign recheck_pass = (check_parity == entry_reg[C_PARITY_LSB+:24]);

  generate
    for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin : g_check_scramble
      if (bit_index < 8) begin : g_plain
        assign check_parity[bit_index] = check_crc[bit_index];
      end else begin : g_scrambled
        assign check_parity[bit_index] = check_crc[bit_index] ^ entry_reg[C_RNTI_LSB+23-bit_index];
      end
    end
  endgenerate

  tmg_crc_calc #(
      .DATA_W (BEAT_W),
      .COUNT_W(BEAT_COUNT_W),
      .LATENCY(CRC_CALC_LATENCY)
  ) u_recheck (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_beat_valid),
      .in_start (check_first_reg),
      .in_ones  (1'b0),
      .in_poly  (CRC_POLY_24C),
      .in_data  (check_shift_reg[BEAT_W-1:0]),
      .in_count (BEAT_W[BEAT_COUNT_W-1:0]),
      .in_last  (check_beat_last),
      .out_valid(recheck_done),
      .out_crc  (check_crc)
  );

  always @(posedge clk) begin
    if (read_state_reg == READ_FILTER) begin
      check_shift_reg <= {
        {(FEED_W - ONES_W - A_MAX) {1'b0}}, entry_reg[C_PAYLOAD_LSB+:A_MAX], {ONES_W{1'b1}}
      } << check_pad;
      check_remaining_reg <= read_length_reg + ONES_W[LENGTH_W-1:0] +
          {{(LENGTH_W - 3) {1'b0}}, check_pad};
      check_first_reg <= 1'b1;
    end else if (check_beat_valid) begin
      check_shift_reg <= check_shift_reg >> BEAT_W;
      check_remaining_reg <= check_beat_last ? {LENGTH_W{1'b0}} :
          check_remaining_reg - BEAT_W[LENGTH_W-1:0];
      check_first_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg        <= READ_IDLE;
      done_reg              <= 1'b0;
      ecc_valid_reg         <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
      internal_reg          <= 1'b0;
    end else begin
      done_reg              <= 1'b0;
      ecc_valid_reg         <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
      internal_reg          <= 1'b0;
      case (read_state_reg)
        READ_IDLE: begin
          if (read_start) begin
            read_state_reg <= READ_RAM;
          end
        end
        READ_RAM: read_state_reg <= READ_DECODE;
        READ_DECODE: begin
          if (decoded_valid) begin
            ecc_valid_reg         <= decoded_corrected || decoded_uncorrectable;
            ecc_uncorrectable_reg <= decoded_uncorrectable;
            if (decoded_uncorrectable || !decoded_data[C_OUTCOME_BIT]) begin
              read_state_reg <= READ_IDLE;
              done_reg       <= 1'b1;
              complete_reg   <= 1'b0;
            end else begin
              read_state_reg <= READ_FILTER;
            end
          end
        end
        READ_FILTER: begin
          // Only a match in the follower's own list is rechecked and reported
          if (entry_reg[C_FOUND_BIT] && in_list) begin
            read_state_reg <= READ_RECHECK;
          end else begin
            read_state_reg <= READ_IDLE;
            done_reg       <= 1'b1;
            complete_reg   <= 1'b1;
          end
        end
        READ_RECHECK: begin
          if (check_beat_valid && check_beat_last) begin
            read_state_reg <= READ_WAIT;
          end
        end
        default: begin
          if (recheck_done) begin
            read_state_reg        <= READ_IDLE;
            done_reg              <= 1'b1;
            complete_reg          <= recheck_pass;
            internal_reg          <= !recheck_pass;
            ecc_valid_reg         <= !recheck_pass;
            ecc_uncorrectable_reg <= !recheck_pass;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_start) begin
      read_entry_reg  <= rd_entry;
      own_rntis_reg   <= rd_rntis;
      own_count_reg   <= rd_rnti_count;
      read_length_reg <= rd_length;
    end
    if (read_state_reg == READ_DECODE && decoded_valid) begin
      entry_reg        <= decoded_data;
      ecc_syndrome_reg <= decoded_syndrome;
    end
    if (read_state_reg == READ_FILTER) begin
      found_reg    <= entry_reg[C_FOUND_BIT] && in_list;
      rnti_idx_reg <= own_index;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rd_done_pulse            = done_reg;
  assign rd_complete              = complete_reg;
  assign rd_found                 = found_reg;
  assign rd_rnti                  = found_reg ? entry_reg[C_RNTI_LSB+:RNTI_W] : {RNTI_W{1'b0}};
  assign rd_rnti_idx              = found_reg ? rnti_idx_reg : {R_RNTI_IDX_W{1'b0}};
  assign rd_engine                = entry_reg[C_ENGINE_LSB+:R_ENGINE_W];
  assign rd_bp_iters              = entry_reg[C_BP_ITERS_LSB+:BP_ITER_W];
  assign rd_bp_class              = entry_reg[C_BP_CLASS_LSB+:BP_CLASS_W];
  assign rd_retried               = entry_reg[C_RETRIED_BIT];
  assign rd_metric                = entry_reg[C_METRIC_LSB+:PM_W];
  assign rd_bp_extra              = entry_reg[C_BP_EXTRA_LSB+:BP_LIST_W];
  assign rd_q_shift               = entry_reg[C_Q_SHIFT_LSB+:Q_SHIFT_W];
  assign rd_payload               = found_reg ? entry_reg[C_PAYLOAD_LSB+:A_MAX] : {A_MAX{1'b0}};
  assign cache_ecc_valid          = ecc_valid_reg;
  assign cache_ecc_uncorrectable  = ecc_uncorrectable_reg;
  assign cache_ecc_entry          = read_entry_reg;
  assign cache_ecc_syndrome       = ecc_syndrome_reg;
  assign internal_err_pulse       = internal_reg;
  assign cache_inject_taken_pulse = taken_reg;

endmodule

`default_nettype wire
