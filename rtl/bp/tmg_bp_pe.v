// ---------------------------------------------------------------------------
// tmg_bp_pe.v : pipelined scaled min-sum processing element
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp_pe #(
    parameter integer MSG_W   = 7,
    parameter integer CH_W    = 6,
    parameter integer SCALE_W = 5
) (
    input  wire                      clk,
    input  wire                      mode_left,
    input  wire        [SCALE_W-1:0] scale,
    input  wire signed [  MSG_W-1:0] l_lower,
    input  wire signed [  MSG_W-1:0] l_upper,
    input  wire signed [  MSG_W-1:0] r_lower,
    input  wire signed [  MSG_W-1:0] r_upper,
    output wire        [  MSG_W-1:0] first,
    output wire        [  MSG_W-1:0] second,
    output wire                      first_decision,
    output wire                      second_decision
);

  localparam integer MAG_W = MSG_W - 1;
  localparam integer SCALE_SHIFT = 4;
  localparam integer PRODUCT_W = MAG_W + SCALE_SHIFT;
  localparam [PRODUCT_W-1:0] ROUNDING = 1 << (SCALE_SHIFT - 1);
  localparam signed [MSG_W+1:0] LIMIT = (1 << (MSG_W - 1)) - 1;

  // ===========================================================================
  // Cycle 1: inner sum and minimum magnitudes
  // ===========================================================================
  // The operands are L(s+1, i), L(s+1, i+h), R(s, i) and R(s, i+h) of one
  // element. A leftward pass gives L(s, i) and L(s, i+h), a rightward pass
  // R(s+1, i) and R(s+1, i+h).
  wire signed [  MSG_W:0] inner_sum;
  wire signed [MSG_W-1:0] check_operand;
  wire        [  MSG_W:0] inner_magnitude;
  wire        [MSG_W-1:0] check_magnitude;
  wire        [MSG_W-1:0] l_lower_magnitude;
  wire        [MSG_W-1:0] r_lower_magnitude;
  wire        [MAG_W-1:0] first_min;
  wire        [MAG_W-1:0] second_min;

  assign inner_sum = {l_upper[MSG_W-1], l_upper} + {r_upper[MSG_W-1], r_upper};
  assign check_operand = mode_left ? l_lower : r_lower;

  assign inner_magnitude = inner_sum[MSG_W] ? -inner_sum : inner_sum;
  assign check_magnitude = check_operand[MSG_W-1] ? -check_operand : check_operand;
  assign l_lower_magnitude = l_lower[MSG_W-1] ? -l_lower : l_lower;
  assign r_lower_magnitude = r_lower[MSG_W-1] ? -r_lower : r_lower;

  // A message magnitude is at most 63, so the minimum fits MAG_W bits
  assign first_min = ({1'b0, check_magnitude} < inner_magnitude) ? check_magnitude[MAG_W-1:0] :
      inner_magnitude[MAG_W-1:0];
  assign second_min = (r_lower_magnitude < l_lower_magnitude) ?
      r_lower_magnitude[MAG_W-1:0] : l_lower_magnitude[MAG_W-1:0];

  reg [MAG_W-1:0] first_min_reg;
  reg             first_sign_reg;
  reg [MAG_W-1:0] second_min_reg;
  reg             second_sign_reg;
  reg [MSG_W-1:0] addend_reg;
  reg [ CH_W-1:0] lower_channel_reg;
  reg [ CH_W-1:0] upper_channel_reg;

  always @(posedge clk) begin
    first_min_reg     <= first_min;
    first_sign_reg    <= check_operand[MSG_W-1] ^ inner_sum[MSG_W];
    second_min_reg    <= second_min;
    second_sign_reg   <= r_lower[MSG_W-1] ^ l_lower[MSG_W-1];
    addend_reg        <= mode_left ? l_upper : r_upper;
    lower_channel_reg <= l_lower[CH_W-1:0];
    upper_channel_reg <= l_upper[CH_W-1:0];
  end

  // ===========================================================================
  // Cycle 2: scaling with rounding
  // ===========================================================================
  // The product of a 6-bit magnitude and a scale of at most 16, plus the
  // rounding, stays below 1024. The low bits are the rounded-off fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] first_product;
  wire [PRODUCT_W-1:0] second_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_product  = first_min_reg * scale + ROUNDING;
  assign second_product = second_min_reg * scale + ROUNDING;

  reg [MAG_W-1:0] first_scaled_reg;
  reg             first_negative_reg;
  reg [MAG_W-1:0] second_scaled_reg;
  reg             second_negative_reg;
  reg [MSG_W-1:0] addend_late_reg;
  reg [ CH_W-1:0] lower_channel_late_reg;
  reg [ CH_W-1:0] upper_channel_late_reg;

  always @(posedge clk) begin
    first_scaled_reg       <= first_product[SCALE_SHIFT+:MAG_W];
    first_negative_reg     <= first_sign_reg;
    second_scaled_reg      <= second_product[SCALE_SHIFT+:MAG_W];
    second_negative_reg    <= second_sign_reg;
    addend_late_reg        <= addend_reg;
    lower_channel_late_reg <= lower_channel_reg;
    upper_channel_late_reg <= upper_channel_reg;
  end

  // ===========================================================================
  // Cycle 3: signs, sum and saturation
  // ===========================================================================
  wire signed [MSG_W-1:0] first_value;
  wire signed [MSG_W-1:0] second_check;
  wire signed [MSG_W-1:0] addend;
  wire signed [MSG_W+1:0] second_sum;
  wire signed [MSG_W-1:0] second_value;
  wire signed [  MSG_W:0] lower_total;
  wire signed [  MSG_W:0] upper_total;
  wire signed [  MSG_W:0] lower_channel;
  wire signed [  MSG_W:0] upper_channel;

  assign first_value = first_negative_reg ? -{1'b0, first_scaled_reg} : {1'b0, first_scaled_reg};
  assign second_check = second_negative_reg ? -{1'b0, second_scaled_reg} :
      {1'b0, second_scaled_reg};
  assign addend = addend_late_reg;

  assign second_sum = {{2{addend[MSG_W-1]}}, addend} + {{2{second_check[MSG_W-1]}}, second_check};
  assign second_value = (second_sum > LIMIT) ? LIMIT[MSG_W-1:0] :
      (second_sum < -LIMIT) ? -LIMIT[MSG_W-1:0] : second_sum[MSG_W-1:0];

  // Channel plus R(n+1) decides x at the last stage of a rightward sweep
  assign lower_channel = {
    {(MSG_W + 1 - CH_W) {lower_channel_late_reg[CH_W-1]}}, lower_channel_late_reg
  };
  assign upper_channel = {
    {(MSG_W + 1 - CH_W) {upper_channel_late_reg[CH_W-1]}}, upper_channel_late_reg
  };
  assign lower_total = lower_channel + {first_value[MSG_W-1], first_value};
  assign upper_total = upper_channel + {second_value[MSG_W-1], second_value};

  assign first = first_value;
  assign second = second_value;
  assign first_decision = lower_total[MSG_W];
  assign second_decision = upper_total[MSG_W];

endmodule

`default_nettype wire
