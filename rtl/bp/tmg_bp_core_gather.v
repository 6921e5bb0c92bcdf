// ---------------------------------------------------------------------------
// tmg_bp_core_gather.v : operand selection of one processing element
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_core_gather #(
    parameter integer PE         = 0,
    parameter integer STAGES     = 9,
    parameter integer MIN_STAGES = 5,
    parameter integer PES        = 128,
    parameter integer PASSES     = 2,
    parameter integer MSG_W      = 7,
    parameter integer CH_W       = 6,
    parameter integer PRIOR      = 63
) (
    input  wire                                    clk,
    // An element reads a few positions of each bank
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [(STAGES-1)*(1<<STAGES)*MSG_W-1:0] left_banks,
    input  wire [(STAGES-1)*(1<<STAGES)*MSG_W-1:0] right_banks,
    input  wire [            (1<<STAGES)*CH_W-1:0] channel,
    input  wire [                 (1<<STAGES)-1:0] frozen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           (STAGES-1)*PASSES-1:0] sel_left,
    input  wire [               STAGES*PASSES-1:0] sel_channel,
    input  wire [           (STAGES-1)*PASSES-1:0] sel_right,
    input  wire [                      PASSES-1:0] sel_prior,
    output reg  [                       MSG_W-1:0] l_lower_reg,
    output reg  [                       MSG_W-1:0] l_upper_reg,
    output reg  [                       MSG_W-1:0] r_lower_reg,
    output reg  [                       MSG_W-1:0] r_upper_reg
);

  localparam integer POSITIONS = 1 << STAGES;
  localparam integer BANK_W = POSITIONS * MSG_W;
  localparam integer EXTEND_W = MSG_W - CH_W;
  localparam [MSG_W-1:0] PRIOR_VALUE = PRIOR[MSG_W-1:0];

  // Lower position i of the element's pair at a stage and pass; the upper
  // one is i + 2^(stage - 1)
  function integer lower_of;
    input integer pair_stage;
    input integer pair_pass;
    integer pair;
    begin
      pair = pair_pass * PES + PE;
      lower_of = ((pair >> (pair_stage - 1)) << pair_stage) |
          (pair & ((1 << (pair_stage - 1)) - 1));
    end
  endfunction

  function [MSG_W-1:0] extend;
    input [CH_W-1:0] llr;
    begin
      extend = {{EXTEND_W{llr[CH_W-1]}}, llr};
    end
  endfunction

  // Every candidate is gated by its one-hot select and the gated terms are
  // ORed. A stage reads L(s+1) and R(s) at the element's pair i, i + h.
  reg     [MSG_W-1:0] l_lower_next;
  reg     [MSG_W-1:0] l_upper_next;
  reg     [MSG_W-1:0] r_lower_next;
  reg     [MSG_W-1:0] r_upper_next;
  integer             stage;
  integer             pass;
  integer             lower;
  integer             upper;

  always @(*) begin
    l_lower_next = {MSG_W{1'b0}};
    l_upper_next = {MSG_W{1'b0}};
    r_lower_next = {MSG_W{1'b0}};
    r_upper_next = {MSG_W{1'b0}};
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      for (pass = 0; pass < PASSES; pass = pass + 1) begin
        lower = lower_of(stage, pass);
        upper = lower + (1 << (stage - 1));

        // L operands from the L(s+1) banks and the channel
        if (stage < STAGES && sel_left[(stage-1)*PASSES+pass]) begin
          l_lower_next = l_lower_next | left_banks[(stage-1)*BANK_W+lower*MSG_W+:MSG_W];
          l_upper_next = l_upper_next | left_banks[(stage-1)*BANK_W+upper*MSG_W+:MSG_W];
        end
        // The channel is stage n + 1, reached from stage n only
        if (stage >= MIN_STAGES && (pass == 0 || stage == STAGES) &&
            sel_channel[(stage-1)*PASSES+pass]) begin
          l_lower_next = l_lower_next | extend(channel[lower*CH_W+:CH_W]);
          l_upper_next = l_upper_next | extend(channel[upper*CH_W+:CH_W]);
        end

        // R operands from the frozen prior and the R(s) banks
        if (stage == 1) begin
          if (sel_prior[pass] && frozen[lower]) r_lower_next = r_lower_next | PRIOR_VALUE;
          if (sel_prior[pass] && frozen[upper]) r_upper_next = r_upper_next | PRIOR_VALUE;
        end else if (sel_right[(stage-2)*PASSES+pass]) begin
          r_lower_next = r_lower_next | right_banks[(stage-2)*BANK_W+lower*MSG_W+:MSG_W];
          r_upper_next = r_upper_next | right_banks[(stage-2)*BANK_W+upper*MSG_W+:MSG_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    l_lower_reg <= l_lower_next;
    l_upper_reg <= l_upper_next;
    r_lower_reg <= r_lower_next;
    r_upper_reg <= r_upper_next;
  end

endmodule

`default_nettype wire
