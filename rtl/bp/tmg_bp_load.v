// ---------------------------------------------------------------------------
// tmg_bp_load.v : channel load with input shift
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_load (
    clk,
    rst_n,
    start,
    active,
    slot,
    log2n,
    k,
    e,
    shift,
    attempt,
    seed,
    amp,
    ld_req_valid,
    ld_req_ready,
    ld_req_slot,
    ld_req_row,
    ld_rsp_valid,
    ld_rsp_data,
    ld_rsp_uncorrectable,
    ch_wr_valid,
    ch_wr_row,
    ch_wr_data,
    done,
    all_zero,
    uncorrectable,
    quiet
);

  `include "tmg_defs.vh"

  input wire clk;
  input wire rst_n;
  // a job or an attempt begins, its fields are valid from the next cycle
  input wire start;
  // rows are requested only while the engine is loading
  input wire active;
  input wire [SLOT_W-1:0] slot;
  input wire [LOG2N_W-1:0] log2n;
  input wire [K_W-1:0] k;
  input wire [E_W-1:0] e;
  input wire [1:0] shift;
  // perturbation of an extra attempt
  input wire [BP_LIST_W-1:0] attempt;
  input wire [BP_SEED_W-1:0] seed;
  input wire [BP_AMP_W-1:0] amp;
  // store loader
  output wire ld_req_valid;
  input wire ld_req_ready;
  output wire [SLOT_W-1:0] ld_req_slot;
  output wire [ROW_W-1:0] ld_req_row;
  input wire ld_rsp_valid;
  input wire [ROW_DATA_W-1:0] ld_rsp_data;
  input wire ld_rsp_uncorrectable;
  // shifted rows to the core
  output wire ch_wr_valid;
  output wire [ROW_W-1:0] ch_wr_row;
  output wire [ROW_DATA_W-1:0] ch_wr_data;
  // status
  output wire done;
  output wire all_zero;
  output wire uncorrectable;
  output wire quiet;

  reg  [       ROW_W:0] request_count_reg;
  reg  [       ROW_W:0] response_count_reg;
  reg  [       ROW_W:0] write_count_reg;
  reg                   request_held_reg;
  reg                   uncorrectable_reg;
  reg                   nonzero_reg;
  reg                   write_valid_reg;
  reg  [     ROW_W-1:0] write_row_reg;
  reg  [ROW_DATA_W-1:0] write_data_reg;
  wire [       ROW_W:0] rows;
  wire [ROW_DATA_W-1:0] shifted;
  wire [  ROW_LLRS-1:0] lane_nonzero;
  wire                  perturbed_valid;
  wire [     ROW_W-1:0] perturbed_row;
  wire [ROW_DATA_W-1:0] perturbed_data;
  wire                  perturb_busy;

  // ===========================================================================
  // Row requests
  // ===========================================================================
  // A request stays up until the store takes it, also after an abort or an
  // uncorrectable row, so the store never sees a request withdrawn.
  assign rows = {{ROW_W{1'b0}}, 1'b1} << (log2n - 4'd4);
  assign ld_req_valid = request_held_reg || (active && !start &&
      (request_count_reg < rows) && !uncorrectable_reg);
  assign ld_req_slot = slot;
  assign ld_req_row = request_count_reg[ROW_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      request_count_reg  <= {(ROW_W + 1) {1'b0}};
      response_count_reg <= {(ROW_W + 1) {1'b0}};
      write_count_reg    <= {(ROW_W + 1) {1'b0}};
      request_held_reg   <= 1'b0;
      uncorrectable_reg  <= 1'b0;
      nonzero_reg        <= 1'b0;
      write_valid_reg    <= 1'b0;
    end else begin
      request_held_reg <= ld_req_valid && !ld_req_ready;
      write_valid_reg  <= perturbed_valid;
      if (ld_req_valid && ld_req_ready) begin
        request_count_reg <= request_count_reg + 1'b1;
      end
      if (ld_rsp_valid) begin
        response_count_reg <= response_count_reg + 1'b1;
        if (ld_rsp_uncorrectable && active) begin
          uncorrectable_reg <= 1'b1;
        end
      end
      if (perturbed_valid && (|lane_nonzero)) begin
        nonzero_reg <= 1'b1;
      end
      if (write_valid_reg) begin
        write_count_reg <= write_count_reg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Perturbation
  // ===========================================================================
  tmg_bp_perturb u_perturb (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .log2n    (log2n),
      .k        (k),
      .e        (e),
      .attempt  (attempt),
      .seed     (seed),
      .amp      (amp),
      .in_valid (ld_rsp_valid && active),
      .in_row   (response_count_reg[ROW_W-1:0]),
      .in_data  (ld_rsp_data),
      .out_valid(perturbed_valid),
      .out_row  (perturbed_row),
      .out_data (perturbed_data),
      .busy     (perturb_busy)
  );

  // ===========================================================================
  // Input shift, symmetric rounding on the magnitude
  // ===========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < ROW_LLRS; lane = lane + 1) begin : g_lane
      wire [CH_LLR_W-1:0] value;
      wire                negative;
      wire [  CH_LLR_W:0] magnitude;
      wire [  CH_LLR_W:0] rounding;
      wire [  CH_LLR_W:0] scaled;
      wire [CH_LLR_W-1:0] negated;

      assign value = perturbed_data[lane*CH_LLR_W+:CH_LLR_W];
      assign negative = value[CH_LLR_W-1];
      assign magnitude = negative ? ({1'b0, ~value} + 1'b1) : {1'b0, value};
      assign rounding = (shift == 2'd0) ? {(CH_LLR_W + 1) {1'b0}} :
          ({{CH_LLR_W{1'b0}}, 1'b1} << (shift - 2'd1));
      assign scaled = (magnitude + rounding) >> shift;
      assign negated = ~scaled[CH_LLR_W-1:0] + 1'b1;
      assign shifted[lane*CH_LLR_W+:CH_LLR_W] = negative ? negated : scaled[CH_LLR_W-1:0];
      assign lane_nonzero[lane] = (scaled != {(CH_LLR_W + 1) {1'b0}});
    end
  endgenerate

  always @(posedge clk) begin
    if (perturbed_valid) begin
      write_row_reg  <= perturbed_row;
      write_data_reg <= shifted;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  assign ch_wr_valid = write_valid_reg && !uncorrectable_reg;
  assign ch_wr_row = write_row_reg;
  assign ch_wr_data = write_data_reg;
  assign done = (write_count_reg == rows) && !uncorrectable_reg && !write_valid_reg;
  assign all_zero = !nonzero_reg;
  assign uncorrectable = uncorrectable_reg;
  assign quiet = (response_count_reg == request_count_reg) && !request_held_reg &&
      !perturb_busy && !write_valid_reg;

endmodule

`default_nettype wire
