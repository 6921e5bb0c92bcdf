// ---------------------------------------------------------------------------
// tmg_ratercv_chk.sv : rate-recovery handshake and accumulator checks
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_ratercv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] quant_m,
    input logic        rr_start_valid,
    input logic        rr_start_ready,
    input logic [ 2:0] rr_start_slot,
    input logic [39:0] rr_start_in_addr,
    input logic        rr_start_link,
    input logic [39:0] rr_start_link_addr,
    input logic [13:0] rr_start_e,
    input logic [ 3:0] rr_start_log2n,
    input logic [10:0] rr_start_k,
    input logic        rr_start_quant,
    input logic        rr_done_valid,
    input logic        rr_done_ready,
    input logic [ 2:0] rr_done_slot,
    input logic [ 1:0] rr_done_err,
    input logic        rr_done_all_zero,
    input logic [ 3:0] rr_done_q_shift,
    input logic        llr_rd_req_valid,
    input logic        llr_rd_req_ready,
    input logic [39:0] llr_rd_req_addr,
    input logic [13:0] llr_rd_req_bytes,
    input logic        llr_rd_rsp_valid,
    input logic        llr_rd_rsp_ready,
    input logic        st_wr_valid,
    input logic        st_wr_ready,
    input logic [ 2:0] st_wr_slot,
    input logic [ 4:0] st_wr_row,
    input logic [95:0] st_wr_data,
    input logic [ 3:0] log2n_reg,
    input logic [ 1:0] requests_reg,
    input logic [ 1:0] lasts_reg,
    input logic [ 2:0] state_reg,
    input logic        in_valid_reg,
    input logic [15:0] in_lane_en_reg,
    input logic [ 3:0] rotation,
    input logic        bank_valid_reg,
    input logic [15:0] bank_en_reg,
    input logic [127:0] bank_llr_reg,
    input logic [79:0] acc_row_reg,
    input logic [ 4:0] row_mask_reg,
    input logic [ 9:0] drain_nonzero,
    input logic        quant_reg,
    input logic [159:0] acc_llr,
    input logic [15:0] acc_written,
    input logic [20:0] magnitude_sum_reg,
    input logic [ 3:0] shift_reg
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam logic [2:0] STATE_DRAIN = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  // Checks start with the first reset, because the registers hold anything
  // before it. The flag needs its initial value for that.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  // Hold properties also sample rst_n in the antecedent. A sender may drop
  // its request in the last reset cycle, where disable iff already sees the
  // reset released.
  a_start_hold :
  assert property (disable iff (!checking)
    rst_n && rr_start_valid && !rr_start_ready |=> rr_start_valid &&
      $stable(
      {rr_start_slot, rr_start_in_addr, rr_start_link, rr_start_link_addr,
               rr_start_e, rr_start_log2n, rr_start_k, rr_start_quant}
  ));

  a_done_hold :
  assert property (disable iff (!checking)
    rst_n && rr_done_valid && !rr_done_ready |=> rr_done_valid &&
      $stable(
      {rr_done_slot, rr_done_err, rr_done_all_zero, rr_done_q_shift}
  ));

  a_request_hold :
  assert property (disable iff (!checking)
    rst_n && llr_rd_req_valid && !llr_rd_req_ready |=> llr_rd_req_valid &&
      $stable(
      {llr_rd_req_addr, llr_rd_req_bytes}
  ));

  a_row_hold :
  assert property (disable iff (!checking)
    rst_n && st_wr_valid && !st_wr_ready |=> st_wr_valid && $stable(
      {st_wr_slot, st_wr_row, st_wr_data}
  ));

  // A beat never arrives without a request in flight, and is always taken
  a_beat_requested :
  assert property (disable iff (!checking) llr_rd_rsp_valid |-> requests_reg != lasts_reg);

  a_beat_taken :
  assert property (disable iff (!checking) llr_rd_rsp_valid |-> llr_rd_rsp_ready);

  // Nothing offered or taken in reset
  a_reset_quiet :
  assert property (!rst_n |-> !rr_start_ready && !rr_done_valid && !llr_rd_req_valid &&
      !llr_rd_rsp_ready && !st_wr_valid);

  // ===========================================================================
  // Accumulator banks
  // ===========================================================================
  // Lane l of a beat goes to bank (l + rotation) mod 16. Each bank takes at
  // most one lane, and exactly the banks with a lane are written next cycle.
  function automatic logic [15:0] lanes_of_bank(input logic [15:0] enable, input logic [3:0] rotate,
                                                input logic [3:0] bank);
    logic [15:0] lanes;
    for (int lane = 0; lane < 16; lane++) begin
      lanes[lane] = enable[lane] && (4'(lane + rotate) == bank);
    end
    return lanes;
  endfunction

  // $past in this loop reads module signals with the bank as a constant, never
  // a signal of the loop, which the coverage simulator would share between
  // banks.
  for (genvar bank = 0; bank < 16; bank++) begin : g_bank
    a_one_lane_per_bank :
    assert property (disable iff (!checking) in_valid_reg |-> $countones(
        lanes_of_bank(in_lane_en_reg, rotation, 4'(bank))
    ) <= 1);

    a_bank_written :
    assert property (disable iff (!checking) 1'b1 |=> bank_en_reg[bank] == $past(
        in_valid_reg && |lanes_of_bank(in_lane_en_reg, rotation, 4'(bank))
    ));

    a_bank_row_in_range :
    assert property (disable iff (!checking)
      bank_en_reg[bank] |-> acc_row_reg[5*bank+:5] <= row_mask_reg);
  end

  // Saturated bytes and accumulator values stay in the ranges of the mode
  function automatic logic in_range(input int value, input int limit);
    return value >= -limit && value <= limit;
  endfunction

  for (genvar bank = 0; bank < 16; bank++) begin : g_range
    a_byte_range :
    assert property (disable iff (!checking) bank_en_reg[bank] |->
      in_range(int'($signed(bank_llr_reg[8*bank+:8])), quant_reg ? 127 : 31));

    a_acc_range :
    assert property (disable iff (!checking) acc_written[bank] |->
      in_range(int'($signed(acc_llr[10*bank+:10])), quant_reg ? 511 : 31));
  end

  // The accumulator writes an add one cycle after bank_en_reg
  a_no_write_in_drain :
  assert property (disable iff (!checking)
    state_reg == STATE_DRAIN |-> !bank_valid_reg && !$past(|bank_en_reg));

  // ===========================================================================
  // Store rows
  // ===========================================================================
  // Rows leave in order, once each, and a good job writes N/16 of them.
  int unsigned next_row;

  always_ff @(posedge clk) begin
    if (!rst_n || (rr_start_valid && rr_start_ready)) begin
      next_row <= 0;
    end else if (st_wr_valid && st_wr_ready) begin
      next_row <= next_row + 1;
    end
  end

  // Channel LLRs never take -32
  function automatic logic row_in_range(input logic [95:0] data);
    for (int lane = 0; lane < 16; lane++) begin
      if (data[6*lane+:6] == 6'h20) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_row_range :
  assert property (disable iff (!checking) st_wr_valid |-> row_in_range(st_wr_data));

  a_row_order :
  assert property (disable iff (!checking) st_wr_valid |-> st_wr_row == 5'(next_row));

  a_rows_complete :
  assert property (disable iff (!checking)
    rr_done_valid |-> next_row == ((rr_done_err == 2'b00) ? (1 << (log2n_reg - 4)) : 0));

  // ===========================================================================
  // Empty slot
  // ===========================================================================
  // Nonzero LLRs are counted here from the store rows. Every shortened
  // position holds +31 and every punctured one 0, so the received nonzero
  // count is the row count less N - E when the job is shortened.
  int unsigned job_n;
  int unsigned job_e;
  int unsigned job_k;
  int unsigned stored_nonzero;
  int unsigned unreceived_nonzero;
  int unsigned received_nonzero;
  bit          shortened;

  function automatic int unsigned row_nonzero(input logic [95:0] data);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < 16; lane++) begin
      if (data[6*lane+:6] != 6'd0) begin
        count++;
      end
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (rr_start_valid && rr_start_ready) begin
      job_n <= 1 << rr_start_log2n;
      job_e <= int'(rr_start_e);
      job_k <= int'(rr_start_k);
    end
    if (!rst_n || (rr_start_valid && rr_start_ready)) begin
      stored_nonzero <= 0;
    end else if (st_wr_valid && st_wr_ready) begin
      stored_nonzero <= stored_nonzero + row_nonzero(st_wr_data);
    end
  end

  assign shortened          = (job_e < job_n) && (16 * job_k > 7 * job_e);
  assign unreceived_nonzero = shortened ? job_n - job_e : 0;
  assign received_nonzero   = stored_nonzero - unreceived_nonzero;

  a_shortened_rows :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err == 2'b00) |-> stored_nonzero >= unreceived_nonzero);

  a_nonzero_count :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err == 2'b00) |-> int'(drain_nonzero) == received_nonzero);

  a_empty_rule :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err == 2'b00) |-> rr_done_all_zero == (received_nonzero < job_k));

  a_all_zero_is_empty :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err == 2'b00) && (stored_nonzero == 0) |-> rr_done_all_zero);

  a_no_empty_on_error :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err != 2'b00) |-> !rr_done_all_zero);

  // ===========================================================================
  // Shift of the adaptive mode
  // ===========================================================================
  // The rule is checked on the magnitude sum of the RTL with P and M taken
  // here from the start. The testbench checks the sum through the model.
  longint unsigned job_target;
  bit              job_linked;
  longint unsigned job_positions;
  longint unsigned scaled_sum;
  int              done_shift;

  always_ff @(posedge clk) begin
    if (rr_start_valid && rr_start_ready) begin
      job_target <= longint'(quant_m);
      job_linked <= rr_start_link;
    end
  end

  assign job_positions = (job_e < job_n) ? job_e : job_n;
  assign scaled_sum    = 4 * longint'(magnitude_sum_reg);
  assign done_shift    = int'($signed(rr_done_q_shift));

  function automatic logic shift_holds(input int shift);
    return scaled_sum >= job_positions * job_target * (longint'(1) << (shift + 2));
  endfunction

  a_shift_range :
  assert property (disable iff (!checking) rr_done_valid |-> done_shift >= -2 && done_shift <= 4);

  a_shift_mode0 :
  assert property (disable iff (!checking) rr_done_valid && !quant_reg |-> rr_done_q_shift == 4'd0);

  a_shift_error :
  assert property (disable iff (!checking)
    rr_done_valid && (rr_done_err != 2'b00) |-> rr_done_q_shift == 4'd0);

  a_shift_rule :
  assert property (disable iff (!checking)
    rr_done_valid && quant_reg && (rr_done_err == 2'b00) |->
      (shift_holds(done_shift) || done_shift == -2) &&
      (done_shift == 4 || !shift_holds(done_shift + 1)));

  a_sum_bound :
  assert property (disable iff (!checking) rr_done_valid |->
      longint'(magnitude_sum_reg) <= (job_linked ? 2 : 1) * longint'(job_e) * 127);

  a_shift_held :
  assert property (disable iff (!checking)
    state_reg == STATE_DRAIN && $past(state_reg == STATE_DRAIN) |-> $stable(magnitude_sum_reg));

endmodule
