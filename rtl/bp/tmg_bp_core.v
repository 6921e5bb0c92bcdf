// ---------------------------------------------------------------------------
// tmg_bp_core.v : BP message banks, processing elements and schedule
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_core (
    clk,
    rst_n,
    start_pulse,
    stop_pulse,
    log2n,
    scale,
    frozen,
    ch_wr_valid,
    ch_wr_row,
    ch_wr_data,
    iter_valid,
    iter_u,
    iter_x,
    busy
);

  `include "tmg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start_pulse;
  input wire stop_pulse;
  input wire [LOG2N_W-1:0] log2n;
  input wire [BP_SCALE_W-1:0] scale;
  input wire [NMAX_DEC-1:0] frozen;
  input wire ch_wr_valid;
  input wire [ROW_W-1:0] ch_wr_row;
  input wire [ROW_LLRS*CH_LLR_W-1:0] ch_wr_data;
  output wire iter_valid;
  output wire [NMAX_DEC-1:0] iter_u;
  output wire [NMAX_DEC-1:0] iter_x;
  output wire busy;

  localparam integer STAGES = LOG2N_MAX_DEC;
  localparam integer PASSES = NMAX_DEC / (2 * BP_PES);
  localparam integer BANKS = STAGES - 1;
  localparam integer ROW_BITS = ROW_LLRS * CH_LLR_W;
  localparam integer BANK_W = NMAX_DEC * BP_MSG_W;
  localparam integer PE_LATENCY = 3;

  // ===========================================================================
  // Supported sizes
  // ===========================================================================
  // The schedule takes one or two passes a stage. Other element counts stop
  // elaboration here on a module that does not exist, because Verilog-2005 has
  // no elaboration error and every tool reports the missing module by name.
  generate
    if (4 * BP_PES < NMAX_DEC) begin : g_pes_below_n_over_4
      tmg_unsupported_bp_pes_below_n_over_4 u_unsupported ();
    end
    if (2 * BP_PES > NMAX_DEC) begin : g_pes_above_n_over_2
      tmg_unsupported_bp_pes_above_n_over_2 u_unsupported ();
    end
  endgenerate

  // ===========================================================================
  // Schedule
  // ===========================================================================
  wire [BANKS*PASSES-1:0] sel_left;
  wire [STAGES*PASSES-1:0] sel_channel;
  wire [BANKS*PASSES-1:0] sel_right;
  wire [PASSES-1:0] sel_prior;
  wire mode_left;
  wire [BANKS*PASSES-1:0] we_left;
  wire [BANKS*PASSES-1:0] we_right;
  wire [PASSES-1:0] we_u;
  wire [STAGES*PASSES-1:0] we_x;

  tmg_bp_core_seq #(
      .STAGES    (STAGES),
      .PASSES    (PASSES),
      .LOG2N_W   (LOG2N_W),
      .PE_LATENCY(PE_LATENCY)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_pulse    (start_pulse),
      .stop_pulse     (stop_pulse),
      .log2n          (log2n),
      .sel_left_reg   (sel_left),
      .sel_channel_reg(sel_channel),
      .sel_right_reg  (sel_right),
      .sel_prior_reg  (sel_prior),
      .mode_left_reg  (mode_left),
      .we_left_reg    (we_left),
      .we_right_reg   (we_right),
      .we_u_reg       (we_u),
      .we_x_reg       (we_x),
      .iter_valid_reg (iter_valid),
      .busy           (busy)
  );

  // The scale is sampled with the start of a job
  reg [BP_SCALE_W-1:0] scale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_reg <= {BP_SCALE_W{1'b0}};
    end else if (start_pulse) begin
      scale_reg <= scale;
    end
  end

  // ===========================================================================
  // Channel bank
  // ===========================================================================
  reg [NMAX_DEC*CH_LLR_W-1:0] channel_reg;

  always @(posedge clk) begin
    if (ch_wr_valid) channel_reg[ch_wr_row*ROW_BITS+:ROW_BITS] <= ch_wr_data;
  end

  // ===========================================================================
  // Message banks L(2..n) and R(2..n)
  // ===========================================================================
  // L(1) and R(n+1) feed only the decisions, so they are kept as u and x bits.
  wire [BP_PES*BP_MSG_W-1:0] pe_first;
  wire [BP_PES*BP_MSG_W-1:0] pe_second;
  wire [BP_PES-1:0] pe_first_decision;
  wire [BP_PES-1:0] pe_second_decision;
  wire [BANKS*BANK_W-1:0] left_banks;
  wire [BANKS*BANK_W-1:0] right_banks;
  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      // L(bank + 2) is written by stage bank + 2, R(bank + 2) by stage bank + 1
      tmg_bp_core_bank #(
          .PAIR_STAGE(bank + 2),
          .POSITIONS (NMAX_DEC),
          .PES       (BP_PES),
          .PASSES    (PASSES),
          .MSG_W     (BP_MSG_W)
      ) u_left (
          .clk      (clk),
          .wr_en    (we_left[bank*PASSES+:PASSES]),
          .wr_first (pe_first),
          .wr_second(pe_second),
          .bank_reg (left_banks[bank*BANK_W+:BANK_W])
      );

      tmg_bp_core_bank #(
          .PAIR_STAGE(bank + 1),
          .POSITIONS (NMAX_DEC),
          .PES       (BP_PES),
          .PASSES    (PASSES),
          .MSG_W     (BP_MSG_W)
      ) u_right (
          .clk      (clk),
          .wr_en    (we_right[bank*PASSES+:PASSES]),
          .wr_first (pe_first),
          .wr_second(pe_second),
          .bank_reg (right_banks[bank*BANK_W+:BANK_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Processing elements
  // ===========================================================================
  genvar pe;

  generate
    for (pe = 0; pe < BP_PES; pe = pe + 1) begin : g_pe
      wire [BP_MSG_W-1:0] l_lower;
      wire [BP_MSG_W-1:0] l_upper;
      wire [BP_MSG_W-1:0] r_lower;
      wire [BP_MSG_W-1:0] r_upper;

      tmg_bp_core_gather #(
          .PE        (pe),
          .STAGES    (STAGES),
          .MIN_STAGES(LOG2N_MIN),
          .PES       (BP_PES),
          .PASSES    (PASSES),
          .MSG_W     (BP_MSG_W),
          .CH_W      (CH_LLR_W),
          .PRIOR     (BP_MSG_MAX)
      ) u_gather (
          .clk        (clk),
          .left_banks (left_banks),
          .right_banks(right_banks),
          .channel    (channel_reg),
          .frozen     (frozen),
          .sel_left   (sel_left),
          .sel_channel(sel_channel),
          .sel_right  (sel_right),
          .sel_prior  (sel_prior),
          .l_lower_reg(l_lower),
          .l_upper_reg(l_upper),
          .r_lower_reg(r_lower),
          .r_upper_reg(r_upper)
      );

      tmg_bp_pe #(
          .MSG_W  (BP_MSG_W),
          .CH_W   (CH_LLR_W),
          .SCALE_W(BP_SCALE_W)
      ) u_pe (
          .clk            (clk),
          .mode_left      (mode_left),
          .scale          (scale_reg),
          .l_lower        (l_lower),
          .l_upper        (l_upper),
          .r_lower        (r_lower),
          .r_upper        (r_upper),
          .first          (pe_first[pe*BP_MSG_W+:BP_MSG_W]),
          .second         (pe_second[pe*BP_MSG_W+:BP_MSG_W]),
          .first_decision (pe_first_decision[pe]),
          .second_decision(pe_second_decision[pe])
      );
    end
  endgenerate

  // ===========================================================================
  // Decisions
  // ===========================================================================
  // u comes from stage 1, whose pairs are fixed. x comes from stage n, so
  // each position picks its element by n.
  reg     [NMAX_DEC-1:0] u_reg;
  reg     [NMAX_DEC-1:0] x_reg;
  integer                u_position;
  integer                x_position;
  integer                x_stage;

  // Pass, element and side that hold a position at a stage. The element
  // pair is the position with bit stage - 1 taken out.
  function integer pair_of;
    input integer position;
    input integer stage;
    begin
      pair_of = ((position >> stage) << (stage - 1)) | (position & ((1 << (stage - 1)) - 1));
    end
  endfunction

  function integer pass_of;
    input integer position;
    input integer stage;
    begin
      pass_of = pair_of(position, stage) / BP_PES;
    end
  endfunction

  function integer element_of;
    input integer position;
    input integer stage;
    begin
      element_of = pair_of(position, stage) % BP_PES;
    end
  endfunction

  function is_upper;
    input integer position;
    input integer stage;
    begin
      is_upper = ((position >> (stage - 1)) & 1) != 0;
    end
  endfunction

  always @(posedge clk) begin
    for (u_position = 0; u_position < NMAX_DEC; u_position = u_position + 1) begin
      if (we_u[pass_of(u_position, 1)]) begin
        u_reg[u_position] <= is_upper(u_position, 1) ?
            pe_second[element_of(u_position, 1)*BP_MSG_W+BP_MSG_W-1] :
            pe_first[element_of(u_position, 1)*BP_MSG_W+BP_MSG_W-1];
      end
    end
  end

  // Only N = 512 has a second pass
  function x_written;
    input [STAGES*PASSES-1:0] enables;
    input integer position;
    input integer stage;
    begin
      x_written = (pass_of(position, stage) == 0 || stage == STAGES) &&
          enables[(stage-1)*PASSES+pass_of(position, stage)];
    end
  endfunction

  function x_decision;
    input [BP_PES-1:0] first_decisions;
    input [BP_PES-1:0] second_decisions;
    input integer position;
    input integer stage;
    begin
      x_decision = is_upper(position, stage) ? second_decisions[element_of(position, stage)] :
          first_decisions[element_of(position, stage)];
    end
  endfunction

  // The x enables are one-hot, so at most one stage writes a position
  always @(posedge clk) begin
    for (x_position = 0; x_position < NMAX_DEC; x_position = x_position + 1) begin
      for (x_stage = LOG2N_MIN; x_stage <= STAGES; x_stage = x_stage + 1) begin
        if (x_written(we_x, x_position, x_stage)) begin
          x_reg[x_position] <=
              x_decision(pe_first_decision, pe_second_decision, x_position, x_stage);
        end
      end
    end
  end

  assign iter_u = u_reg & ~frozen;
  assign iter_x = x_reg;

endmodule

`default_nettype wire
