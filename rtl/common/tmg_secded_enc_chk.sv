// ---------------------------------------------------------------------------
// tmg_secded_enc_chk.sv : assertions of the SECDED encoder
// ---------------------------------------------------------------------------

module tmg_secded_enc_chk #(
    parameter int DATA_W  = 96,
    parameter int CHECK_W = 8
) (
    input logic [ DATA_W-1:0] data,
    input logic [CHECK_W-1:0] check
);

  // Every column has odd weight, so the check bits sum to the data bits
  always_comb begin
    if (!$isunknown(data)) begin
      a_odd_columns :
      assert final (^check == ^data)
      else $error("check bits %h break the odd-weight rule for data %h", check, data);
    end
  end

endmodule
