// ---------------------------------------------------------------------------
// tmg_secded_dec_chk.sv : assertions of the SECDED decoder
// ---------------------------------------------------------------------------

`include "tmg_chk.svh"

module tmg_secded_dec_chk #(
    parameter int DATA_W  = 96,
    parameter int CHECK_W = 8,
    parameter int LATENCY = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [ DATA_W-1:0] in_data,
    input logic               out_valid,
    input logic [ DATA_W-1:0] out_data,
    input logic               out_corrected,
    input logic               out_uncorrectable,
    input logic [CHECK_W-1:0] out_syndrome
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  `include "tmg_secded_code.vh"

  // A corrected word differs from the received one in the bit whose column
  // equals the syndrome, or in no data bit when a check bit was in error
  function automatic logic correction_ok(logic [DATA_W-1:0] changed, logic [CHECK_W-1:0] syndrome);
    if (changed == '0) return $countones(syndrome) == 1;
    if ($countones(changed) != 1) return 1'b0;
    for (int position = 0; position < DATA_W; position++) begin
      if (changed[position]) return secded_column(position) == syndrome;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Pipeline
  // ===========================================================================
  a_latency :
  assert property (@(posedge clk) in_valid |-> ##LATENCY out_valid)
  else $error("input valid not followed by output valid");

  a_no_spurious_output :
  assert property (@(posedge clk) out_valid |-> $past(in_valid, LATENCY))
  else $error("output valid without an input");

  a_flags_quiet :
  assert property (@(posedge clk)
                   !out_valid |-> !out_corrected && !out_uncorrectable)
  else $error("flag raised without output valid");

  // ===========================================================================
  // Decoding rules
  // ===========================================================================
  a_flags_exclusive :
  assert property (@(posedge clk) !(out_corrected && out_uncorrectable))
  else $error("corrected and uncorrectable together");

  a_flags_match_syndrome :
  assert property (@(posedge clk)
                   out_valid |-> (out_syndrome != '0) == (out_corrected || out_uncorrectable))
  else $error("syndrome %h and flags disagree", $sampled(out_syndrome));

  a_clean_passes :
  assert property (@(posedge clk)
                   out_valid && out_syndrome == '0 |-> out_data == $past(
      in_data, LATENCY
  ))
  else $error("data changed with a zero syndrome");

  a_correction_odd :
  assert property (@(posedge clk) out_corrected |-> ^out_syndrome)
  else $error("correction with an even syndrome %h", $sampled(out_syndrome));

  a_correction_at_syndrome :
  assert property (@(posedge clk) out_corrected |-> correction_ok(
      out_data ^ $past(in_data, LATENCY), out_syndrome
  ))
  else $error("correction does not match syndrome %h", $sampled(out_syndrome));

  a_uncorrectable_untouched :
  assert property (@(posedge clk) out_uncorrectable |-> out_data == $past(
      in_data, LATENCY
  ))
  else $error("data changed on an uncorrectable word");

endmodule
