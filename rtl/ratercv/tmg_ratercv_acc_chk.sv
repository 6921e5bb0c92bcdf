// ---------------------------------------------------------------------------
// tmg_ratercv_acc_chk.sv : accumulator reference and forwarding checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_ratercv_acc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         wide,
    input logic [ 79:0] row,
    input logic [ 15:0] add_en,
    input logic [127:0] add_llr,
    input logic [159:0] rd_llr,
    input logic [ 15:0] rd_written,
    input logic [ 15:0] write_en_reg,
    input logic [159:0] write_sum
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Reference accumulator
  // ===========================================================================
  // Every add is applied here in the cycle it arrives, and its sum is held
  // for the cycle the RTL writes it. A missed forward shows as a wrong sum.
  int   reference  [16][32];
  logic referenced [16][32];
  int   expected   [16];

  function automatic int saturate(input int value, input logic mode);
    int limit;
    limit = mode ? 511 : 31;
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  function automatic int updated(input int bank);
    int row_index;
    int old_value;
    row_index = int'(row[5*bank+:5]);
    old_value = referenced[bank][row_index] ? reference[bank][row_index] : 0;
    return saturate(old_value + int'($signed(add_llr[8*bank+:8])), wide);
  endfunction

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 16; bank++) begin
      if (!rst_n || clear) begin
        for (int index = 0; index < 32; index++) begin
          referenced[bank][index] <= 1'b0;
        end
      end else if (add_en[bank]) begin
        reference[bank][int'(row[5*bank+:5])]  <= updated(bank);
        referenced[bank][int'(row[5*bank+:5])] <= 1'b1;
      end
      if (add_en[bank]) begin
        expected[bank] <= updated(bank);
      end
    end
  end

  // ===========================================================================
  // Sums and read port
  // ===========================================================================
  // The read port is compared only with no write in flight, because the
  // reference runs one cycle ahead of the memory, and only once a row has
  // been loaded after reset.
  for (genvar bank = 0; bank < 16; bank++) begin : g_bank
    a_write_sum :
    assert property (write_en_reg[bank] |-> int'($signed(write_sum[10*bank+:10])) == expected[bank]);

    a_write_follows_add :
    assert property (1'b1 |=> write_en_reg[bank] == $past(add_en[bank]));

    a_no_clear_in_flight :
    assert property (clear |-> !write_en_reg[bank] && !add_en[bank]);

    a_read_written :
    assert property (!write_en_reg[bank] && !$isunknown(row[5*bank+:5]) |->
      rd_written[bank] == referenced[bank][int'(row[5*bank+:5])]);

    a_read_value :
    assert property (!write_en_reg[bank] && rd_written[bank] |->
      int'($signed(rd_llr[10*bank+:10])) == reference[bank][int'(row[5*bank+:5])]);
  end

endmodule
