// ---------------------------------------------------------------------------
// tmg_crc_check.v : final CRC24C check of a decoded payload
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_crc_check #(
    parameter integer PAYLOAD_W = 140,
    parameter integer LENGTH_W  = 8,
    parameter integer LATENCY   = 11
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    output wire                 in_ready,
    input  wire [PAYLOAD_W-1:0] in_payload,
    input  wire [ LENGTH_W-1:0] in_length,
    input  wire [         23:0] in_parity,
    input  wire [         15:0] in_rnti,
    input  wire                 in_ones,
    input  wire                 in_scramble,
    output wire                 out_valid,
    output wire                 out_pass
);

  localparam integer BEAT_W = 16;
  localparam integer COUNT_W = 5;
  localparam integer BEATS = (PAYLOAD_W + BEAT_W - 1) / BEAT_W;
  localparam integer BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam integer PADDED_W = BEATS * BEAT_W;
  localparam integer BEATS_MINUS_ONE = BEATS - 1;
  localparam [BEAT_INDEX_W-1:0] BEAT_LAST = BEATS_MINUS_ONE[BEAT_INDEX_W-1:0];
  localparam [LENGTH_W-1:0] LENGTH_BEAT = BEAT_W[LENGTH_W-1:0];
  localparam [1:0] POLY_CRC24C = 2'd0;

  generate
    if (LATENCY != BEATS + 2) begin : g_unsupported_latency
      // The instantiating unit states the latency that it was built for.
      tmg_crc_check_latency_mismatch u_unsupported ();
    end
  endgenerate

  // ===========================================================================
  // Request capture
  // ===========================================================================
  // Every request takes BEATS cycles whatever its length, so the result
  // comes out at a fixed latency.
  reg  [    PADDED_W-1:0] payload_reg;
  reg  [    LENGTH_W-1:0] remaining_reg;
  reg  [            23:0] expected_reg;
  reg                     first_reg;
  reg                     ones_reg;
  reg                     busy_reg;
  reg                     ready_reg;
  reg                     busy_next;
  reg  [BEAT_INDEX_W-1:0] beat_reg;
  reg                     compare_reg;
  wire                    accept;
  wire [            23:0] descrambled;
  genvar parity;

  assign in_ready = ready_reg;
  assign accept   = in_valid && ready_reg;

  // RNTI bit 15 lands on parity bit 8 and RNTI bit 0 on parity bit 23
  generate
    for (parity = 0; parity < 24; parity = parity + 1) begin : g_descramble
      if (parity < 8) begin : g_plain
        assign descrambled[parity] = in_parity[parity];
      end else begin : g_scrambled
        assign descrambled[parity] = in_parity[parity] ^ (in_scramble && in_rnti[23-parity]);
      end
    end
  endgenerate

  always @(*) begin
    if (accept) begin
      busy_next = 1'b1;
    end else if (busy_reg) begin
      busy_next = (beat_reg != BEAT_LAST);
    end else begin
      busy_next = 1'b0;
    end
  end

  // in_ready stays low in reset and rises one cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      ready_reg   <= 1'b0;
      beat_reg    <= {BEAT_INDEX_W{1'b0}};
      compare_reg <= 1'b0;
    end else begin
      busy_reg    <= busy_next;
      ready_reg   <= !busy_next;
      compare_reg <= busy_reg && (beat_reg == BEAT_LAST);
      if (accept) begin
        beat_reg <= {BEAT_INDEX_W{1'b0}};
      end else if (busy_reg) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Beats to the calculator
  // ===========================================================================
  reg                 beat_last_reg;
  reg  [ COUNT_W-1:0] beat_count_reg;
  wire                beat_valid;
  wire [LENGTH_W-1:0] remaining_next;
  wire                beat_last_next;
  wire [        23:0] remainder;
  wire                remainder_valid;

  // The count and last flag of a beat are registered with its remaining
  // length, so the length compare does not sit in front of the calculator.
  assign beat_valid = busy_reg && (remaining_reg != {LENGTH_W{1'b0}});
  assign remaining_next = accept ? in_length
      : (beat_last_reg ? {LENGTH_W{1'b0}} : remaining_reg - LENGTH_BEAT);
  assign beat_last_next = (remaining_next <= LENGTH_BEAT);

  always @(posedge clk) begin
    if (accept) begin
      payload_reg   <= {{(PADDED_W - PAYLOAD_W) {1'b0}}, in_payload};
      remaining_reg <= remaining_next;
      expected_reg  <= descrambled;
      first_reg     <= 1'b1;
      ones_reg      <= in_ones;
    end else if (busy_reg) begin
      payload_reg   <= payload_reg >> BEAT_W;
      remaining_reg <= remaining_next;
      first_reg     <= 1'b0;
    end
    if (accept || busy_reg) begin
      beat_last_reg  <= beat_last_next;
      beat_count_reg <= beat_last_next ? remaining_next[COUNT_W-1:0] : BEAT_W[COUNT_W-1:0];
    end
  end

  tmg_crc_calc #(
      .DATA_W (BEAT_W),
      .COUNT_W(COUNT_W),
      .LATENCY(1)
  ) u_calc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_start (first_reg),
      .in_ones  (ones_reg),
      .in_poly  (POLY_CRC24C),
      .in_data  (payload_reg[BEAT_W-1:0]),
      .in_count (beat_count_reg),
      .in_last  (beat_last_reg),
      .out_valid(remainder_valid),
      .out_crc  (remainder)
  );

  // ===========================================================================
  // Compare
  // ===========================================================================
  // A request of length zero sends no beat and never passes
  reg finished_reg;
  reg out_valid_reg;
  reg out_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      finished_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
      out_pass_reg  <= 1'b0;
    end else begin
      if (accept) begin
        finished_reg <= 1'b0;
      end else if (remainder_valid) begin
        finished_reg <= 1'b1;
      end
      out_valid_reg <= compare_reg;
      out_pass_reg  <= compare_reg && (finished_reg || remainder_valid) &&
          (remainder == expected_reg);
    end
  end

  assign out_valid = out_valid_reg;
  assign out_pass  = out_pass_reg;

endmodule

`default_nettype wire
