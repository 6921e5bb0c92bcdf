// ---------------------------------------------------------------------------
// tmg_bp_core_seq.v : round-trip stage schedule of the BP core
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_core_seq #(
    parameter integer STAGES     = 9,
    parameter integer PASSES     = 2,
    parameter integer LOG2N_W    = 4,
    parameter integer PE_LATENCY = 3
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start_pulse,
    input  wire                         stop_pulse,
    input  wire [          LOG2N_W-1:0] log2n,
    // operand selects, cycle 0
    output reg  [(STAGES-1)*PASSES-1:0] sel_left_reg,
    output reg  [    STAGES*PASSES-1:0] sel_channel_reg,
    output reg  [(STAGES-1)*PASSES-1:0] sel_right_reg,
    output reg  [           PASSES-1:0] sel_prior_reg,
    // element mode, cycle 1
    output reg                          mode_left_reg,
    // bank writes, cycle 3
    output reg  [(STAGES-1)*PASSES-1:0] we_left_reg,
    output reg  [(STAGES-1)*PASSES-1:0] we_right_reg,
    output reg  [           PASSES-1:0] we_u_reg,
    output reg  [    STAGES*PASSES-1:0] we_x_reg,
    output reg                          iter_valid_reg,
    output wire                         busy
);

  localparam integer SLOT_W = 3;
  localparam [LOG2N_W-1:0] LAST_STAGE = STAGES[LOG2N_W-1:0];
  localparam [LOG2N_W-1:0] FIRST_STAGE = 1;
  localparam [SLOT_W-1:0] ONE_PASS_LAST_SLOT = PE_LATENCY[SLOT_W-1:0];
  localparam [SLOT_W-1:0] TWO_PASS_LAST_SLOT = ONE_PASS_LAST_SLOT + 1'b1;

  // ===========================================================================
  // Stage and slot counters
  // ===========================================================================
  // A stage issues its passes in slots 0 and 1 and waits PE_LATENCY slots for
  // the last writes, because the next stage reads what this one writes.
  reg                running_reg;
  reg                left_reg;
  reg                first_reg;
  reg  [LOG2N_W-1:0] stage_reg;
  reg  [ SLOT_W-1:0] slot_reg;
  reg  [LOG2N_W-1:0] log2n_reg;
  reg                two_pass_reg;

  reg                running_next;
  reg                left_next;
  reg                first_next;
  reg  [LOG2N_W-1:0] stage_next;
  reg  [ SLOT_W-1:0] slot_next;
  reg  [LOG2N_W-1:0] log2n_next;
  reg                two_pass_next;

  wire [ SLOT_W-1:0] last_slot;

  assign last_slot = two_pass_reg ? TWO_PASS_LAST_SLOT : ONE_PASS_LAST_SLOT;

  always @(*) begin
    running_next  = running_reg;
    left_next     = left_reg;
    first_next    = first_reg;
    stage_next    = stage_reg;
    slot_next     = slot_reg;
    log2n_next    = log2n_reg;
    two_pass_next = two_pass_reg;

    if (stop_pulse) begin
      running_next = 1'b0;
    end else if (start_pulse) begin
      running_next  = 1'b1;
      left_next     = 1'b1;
      first_next    = 1'b1;
      stage_next    = log2n;
      slot_next     = {SLOT_W{1'b0}};
      log2n_next    = log2n;
      two_pass_next = (log2n == LAST_STAGE);
    end else if (running_reg) begin
      if (slot_reg == last_slot) begin
        slot_next = {SLOT_W{1'b0}};
        if (left_reg) begin
          if (stage_reg == FIRST_STAGE) begin
            left_next  = 1'b0;
            first_next = 1'b0;
          end else begin
            stage_next = stage_reg - 1'b1;
          end
        end else begin
          if (stage_reg == log2n_reg) begin
            left_next = 1'b1;
          end else begin
            stage_next = stage_reg + 1'b1;
          end
        end
      end else begin
        slot_next = slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg  <= 1'b0;
      left_reg     <= 1'b1;
      first_reg    <= 1'b1;
      stage_reg    <= FIRST_STAGE;
      slot_reg     <= {SLOT_W{1'b0}};
      log2n_reg    <= LAST_STAGE;
      two_pass_reg <= 1'b0;
    end else begin
      running_reg  <= running_next;
      left_reg     <= left_next;
      first_reg    <= first_next;
      stage_reg    <= stage_next;
      slot_reg     <= slot_next;
      log2n_reg    <= log2n_next;
      two_pass_reg <= two_pass_next;
    end
  end

  assign busy = running_reg;

  // ===========================================================================
  // Operand selects
  // ===========================================================================
  // Decoded from the next state, so the selects are registers in the cycle
  // that reads the banks. The first leftward sweep reads R as 0, which clears
  // every message of the previous job.
  wire issue_next;
  wire pass_next;

  assign issue_next = running_next && (slot_next == 0 || (slot_next == 1 && two_pass_next));
  assign pass_next  = slot_next[0];

  reg     [(STAGES-1)*PASSES-1:0] sel_left_next;
  reg     [    STAGES*PASSES-1:0] sel_channel_next;
  reg     [(STAGES-1)*PASSES-1:0] sel_right_next;
  reg     [           PASSES-1:0] sel_prior_next;
  integer                         sel_stage;
  integer                         sel_pass;

  always @(*) begin
    sel_left_next    = {((STAGES - 1) * PASSES) {1'b0}};
    sel_channel_next = {(STAGES * PASSES) {1'b0}};
    sel_right_next   = {((STAGES - 1) * PASSES) {1'b0}};
    sel_prior_next   = {PASSES{1'b0}};
    for (sel_stage = 1; sel_stage <= STAGES; sel_stage = sel_stage + 1) begin
      for (sel_pass = 0; sel_pass < PASSES; sel_pass = sel_pass + 1) begin
        if (issue_next && {28'd0, stage_next} == sel_stage && {31'd0, pass_next} == sel_pass) begin
          if (sel_stage < STAGES && stage_next != log2n_next) begin
            sel_left_next[(sel_stage-1)*PASSES+sel_pass] = 1'b1;
          end
          if (stage_next == log2n_next) begin
            sel_channel_next[(sel_stage-1)*PASSES+sel_pass] = 1'b1;
          end
          if (sel_stage == 1) begin
            sel_prior_next[sel_pass] = 1'b1;
          end else if (!(left_next && first_next)) begin
            sel_right_next[(sel_stage-2)*PASSES+sel_pass] = 1'b1;
          end
        end
      end
    end
  end

  reg issue_reg;
  reg pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_left_reg    <= {((STAGES - 1) * PASSES) {1'b0}};
      sel_channel_reg <= {(STAGES * PASSES) {1'b0}};
      sel_right_reg   <= {((STAGES - 1) * PASSES) {1'b0}};
      sel_prior_reg   <= {PASSES{1'b0}};
      issue_reg       <= 1'b0;
      pass_reg        <= 1'b0;
    end else begin
      sel_left_reg    <= sel_left_next;
      sel_channel_reg <= sel_channel_next;
      sel_right_reg   <= sel_right_next;
      sel_prior_reg   <= sel_prior_next;
      issue_reg       <= issue_next;
      pass_reg        <= pass_next;
    end
  end

  // ===========================================================================
  // Element pipeline tags
  // ===========================================================================
  reg                valid_1_reg;
  reg  [LOG2N_W-1:0] stage_1_reg;
  reg                pass_1_reg;
  reg                valid_2_reg;
  reg                left_2_reg;
  reg  [LOG2N_W-1:0] stage_2_reg;
  reg                pass_2_reg;
  reg                last_write_reg;
  wire               flush;

  assign flush = stop_pulse || start_pulse;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_1_reg   <= 1'b0;
      valid_2_reg   <= 1'b0;
      mode_left_reg <= 1'b1;
    end else begin
      valid_1_reg   <= issue_reg;
      valid_2_reg   <= valid_1_reg;
      mode_left_reg <= left_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_1_reg <= FIRST_STAGE;
      pass_1_reg  <= 1'b0;
      left_2_reg  <= 1'b1;
      stage_2_reg <= FIRST_STAGE;
      pass_2_reg  <= 1'b0;
    end else begin
      stage_1_reg <= stage_reg;
      pass_1_reg  <= pass_reg;
      left_2_reg  <= mode_left_reg;
      stage_2_reg <= stage_1_reg;
      pass_2_reg  <= pass_1_reg;
    end
  end

  // ===========================================================================
  // Bank write enables
  // ===========================================================================
  // A leftward stage s writes L(s), or u at s = 1. A rightward stage s writes
  // R(s + 1), or x at s = n.
  reg     [(STAGES-1)*PASSES-1:0] we_left_next;
  reg     [(STAGES-1)*PASSES-1:0] we_right_next;
  reg     [           PASSES-1:0] we_u_next;
  reg     [    STAGES*PASSES-1:0] we_x_next;
  integer                         we_stage;
  integer                         we_pass;
  wire                            at_last_stage;
  wire                            last_pass;

  assign at_last_stage = (stage_2_reg == log2n_reg);
  assign last_pass = (pass_2_reg == two_pass_reg);

  always @(*) begin
    we_left_next  = {((STAGES - 1) * PASSES) {1'b0}};
    we_right_next = {((STAGES - 1) * PASSES) {1'b0}};
    we_u_next     = {PASSES{1'b0}};
    we_x_next     = {(STAGES * PASSES) {1'b0}};
    for (we_stage = 1; we_stage <= STAGES; we_stage = we_stage + 1) begin
      for (we_pass = 0; we_pass < PASSES; we_pass = we_pass + 1) begin
        if (valid_2_reg && {28'd0, stage_2_reg} == we_stage && {31'd0, pass_2_reg} == we_pass) begin
          if (left_2_reg) begin
            if (we_stage == 1) begin
              we_u_next[we_pass] = 1'b1;
            end else begin
              we_left_next[(we_stage-2)*PASSES+we_pass] = 1'b1;
            end
          end else if (at_last_stage) begin
            we_x_next[(we_stage-1)*PASSES+we_pass] = 1'b1;
          end else if (we_stage < STAGES) begin
            we_right_next[(we_stage-1)*PASSES+we_pass] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      we_left_reg    <= {((STAGES - 1) * PASSES) {1'b0}};
      we_right_reg   <= {((STAGES - 1) * PASSES) {1'b0}};
      we_u_reg       <= {PASSES{1'b0}};
      we_x_reg       <= {(STAGES * PASSES) {1'b0}};
      last_write_reg <= 1'b0;
      iter_valid_reg <= 1'b0;
    end else begin
      we_left_reg    <= we_left_next;
      we_right_reg   <= we_right_next;
      we_u_reg       <= we_u_next;
      we_x_reg       <= we_x_next;
      last_write_reg <= valid_2_reg && !left_2_reg && at_last_stage && last_pass;
      iter_valid_reg <= last_write_reg;
    end
  end

endmodule

`default_nettype wire
