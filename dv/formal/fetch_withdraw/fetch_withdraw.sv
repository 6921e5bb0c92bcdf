// ---------------------------------------------------------------------------
// fetch_withdraw.sv : descriptor fetch proof with withdrawn reads
// ---------------------------------------------------------------------------
`default_nettype none

module fetch_withdraw #(
    parameter int ENTRIES  = 4,
    parameter int SIZE_MAX = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         aborting,
    input logic         halted,
    input logic [ 39:0] base,
    input logic [ 10:0] size,
    input logic [  9:0] pi_step,
    input logic         setup_pulse,
    input logic         stop,
    input logic         client_stop_more,
    input logic         rob_free,
    input logic [  3:0] rob_accept_entry,
    input logic         rd_req_ready,
    input logic         offer,
    input logic         rd_rsp_valid,
    input logic [127:0] rd_rsp_data,
    input logic [  1:0] rd_rsp_err,
    input logic         desc_ready
);

  `include "tmg_defs.vh"

  localparam int LEVEL_W = $clog2(ENTRIES + 1);
  localparam int PTR_W = $clog2(ENTRIES);
  localparam int COUNT_W = 8;
  localparam int BEATS = DESC_BYTES / 16;
  localparam int CLIENT_HELD_MAX = 2;

  // Power-of-two depths keep the tracker pointers free of a wrap compare
  if ((ENTRIES & (ENTRIES - 1)) != 0 || ENTRIES < 2) begin : g_entries_not_power_of_two
    fetch_withdraw_entries_unsupported u_unsupported ();
  end

  logic [RING_IDX_W-1:0] pi;
  logic [RING_IDX_W-1:0] ci;
  logic [           1:0] withdrawn;
  logic                  rob_reserve;
  logic [           1:0] rob_cancel;
  logic                  rob_accept;
  logic                  rd_req_valid;
  logic [    ADDR_W-1:0] rd_req_addr;
  logic [   BYTES_W-1:0] rd_req_bytes;
  logic                  rd_rsp_ready;
  logic                  rd_rsp_last;
  logic                  desc_valid;
  logic [RING_IDX_W-1:0] desc_index;

  tmg_cmd_fetch #(
      .ENTRIES    (ENTRIES),
      .HOLD_STARTS(0)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .aborting        (aborting),
      .halted          (halted),
      .base            (base),
      .size            (size),
      .pi              (pi),
      .setup_pulse     (setup_pulse),
      .stop            (stop),
      .withdrawn       (withdrawn),
      .ci              (ci),
      .start_taken     (1'b0),
      .rob_free        (rob_free),
      .rob_reserve     (rob_reserve),
      .rob_cancel      (rob_cancel),
      .rob_accept      (rob_accept),
      .rob_accept_entry(rob_accept_entry),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (rd_req_addr),
      .rd_req_bytes    (rd_req_bytes),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_ready    (rd_rsp_ready),
      .rd_rsp_data     (rd_rsp_data),
      .rd_rsp_last     (rd_rsp_last),
      .rd_rsp_err      (rd_rsp_err),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_words      (),
      .desc_err        (),
      .desc_entry      (),
      .desc_index      (desc_index),
      .desc_visible    ()
  );

  // ===========================================================================
  // Reset and ring
  // ===========================================================================
  logic first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (first) assume (!rst_n);
    else assume (rst_n);
  end

  // Ring position arithmetic, for a and b below size
  function automatic logic [RING_IDX_W-1:0] ring_add(input logic [RING_IDX_W-1:0] a,
                                                     input logic [RING_IDX_W-1:0] b);
    logic [RING_IDX_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= size) sum = sum - size;
    return sum[RING_IDX_W-1:0];
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_distance(input logic [RING_IDX_W-1:0] from,
                                                          input logic [RING_IDX_W-1:0] to);
    logic [RING_IDX_W:0] distance;
    distance = (to >= from) ? {1'b0, to} - {1'b0, from} : {1'b0, to} + size - {1'b0, from};
    return distance[RING_IDX_W-1:0];
  endfunction

  // Base and size stay as set, and the base is 64-byte aligned
  always @* begin
    assume (size >= 11'd2 && size <= 11'(SIZE_MAX));
    assume (base[5:0] == 6'd0);
  end

  always @(posedge clk) begin
    if (!first) assume (size == $past(size) && base == $past(base));
  end

  // ===========================================================================
  // Stop history
  // ===========================================================================
  // Stop in the two cycles before, set at reset as the high-priority client's
  // own stop register is
  logic [1:0] stop_run_reg;

  always @(posedge clk) begin
    if (!rst_n) stop_run_reg <= 2'b11;
    else stop_run_reg <= {stop_run_reg[0], stop};
  end

  // ===========================================================================
  // Read client
  // ===========================================================================
  // The client holds at most two requests that it has not offered on AR (its
  // holding register and the splitter before the first grant). A stop
  // withdraws all of them and reports their count in the next cycle. The
  // high-priority client is stopped in the first cycle of the fetch stop, the
  // normal one in every cycle of it, so the client stop is free after the first.
  logic                  client_stop;
  logic [           1:0] held_reg;
  logic [   LEVEL_W-1:0] offered_reg;
  logic [           1:0] withdrawn_reg;
  logic [           1:0] beat_reg;
  logic                  rsp_wait_reg;
  logic                  req_take;
  logic                  offer_take;
  logic                  rsp_take;
  logic                  last_take;

  assign client_stop = stop && (!stop_run_reg[0] || client_stop_more);
  assign req_take    = rd_req_valid && rd_req_ready;
  assign offer_take  = offer && !client_stop && held_reg != 2'd0;
  assign rsp_take    = rd_rsp_valid && rd_rsp_ready;
  assign last_take   = rsp_take && rd_rsp_last;
  assign rd_rsp_last = beat_reg == 2'(BEATS - 1);
  assign withdrawn   = withdrawn_reg;

  always @* begin
    if (rd_req_ready) assume (!client_stop && held_reg < 2'(CLIENT_HELD_MAX));
    if (rd_rsp_valid) assume (offered_reg != '0);
    if (rsp_wait_reg) assume (rd_rsp_valid);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg      <= 2'd0;
      offered_reg   <= '0;
      withdrawn_reg <= 2'd0;
      beat_reg      <= 2'd0;
      rsp_wait_reg  <= 1'b0;
    end else begin
      if (client_stop) begin
        held_reg      <= 2'd0;
        withdrawn_reg <= held_reg;
      end else begin
        held_reg      <= held_reg + 2'(req_take) - 2'(offer_take);
        withdrawn_reg <= 2'd0;
      end
      offered_reg  <= offered_reg + LEVEL_W'(offer_take) - LEVEL_W'(last_take);
      beat_reg     <= last_take ? 2'd0 : beat_reg + 2'(rsp_take);
      rsp_wait_reg <= rd_rsp_valid && !rd_rsp_ready;
    end
  end

  // ===========================================================================
  // Firmware
  // ===========================================================================
  // PI only advances, and never so far that the ring holds SIZE descriptors.
  // A set-up comes only to a disabled ring whose stop began two cycles
  // before, as the register file makes it.
  logic [RING_IDX_W-1:0] pi_reg;
  logic [RING_IDX_W-1:0] ci_model;

  assign pi = pi_reg;

  always @* begin
    assume (pi_step <= size - 11'd1 - 11'(ring_distance(ci_model, pi_reg)));
    if (setup_pulse) assume (stop && !enable && !aborting && stop_run_reg == 2'b11);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pi_reg <= '0;
    end else begin
      pi_reg <= setup_pulse ? '0 : ring_add(pi_reg, pi_step);
    end
  end

  // ===========================================================================
  // Model
  // ===========================================================================
  // Reads of the current ring not yet completed, counted from the consumer
  // index: those offered, those the client holds, those withdrawn but not
  // yet reported and the request that the fetch has raised. Reads issued
  // before a set-up complete as stale ones.
  logic [   LEVEL_W-1:0] stale_model;
  logic                  raised_model;
  logic [   COUNT_W-1:0] rob_reserved;
  logic [   COUNT_W-1:0] live;
  logic [RING_IDX_W-1:0] current_live;
  logic [RING_IDX_W-1:0] next_index;
  logic [    ADDR_W-1:0] next_addr;
  logic [           1:0] dropped;
  logic                  done_stale_reg;
  logic [RING_IDX_W-1:0] done_index_reg;
  logic                  stale_done_reg;
  logic                  req_wait_reg;
  logic [    ADDR_W-1:0] req_addr_past_reg;

  assign live = COUNT_W'(raised_model) + COUNT_W'(held_reg) + COUNT_W'(offered_reg) +
      COUNT_W'(withdrawn_reg);
  assign current_live = RING_IDX_W'(offered_reg - stale_model) + RING_IDX_W'(held_reg);
  assign next_index = ring_add(ci_model, current_live);
  assign next_addr = base + (ADDR_W'(next_index) << 6);
  assign dropped = rob_cancel - withdrawn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ci_model       <= '0;
      stale_model    <= '0;
      raised_model   <= 1'b0;
      rob_reserved   <= '0;
      req_wait_reg   <= 1'b0;
      stale_done_reg <= 1'b0;
    end else begin
      if (setup_pulse) begin
        ci_model    <= '0;
        stale_model <= offered_reg - LEVEL_W'(last_take);
      end else if (last_take) begin
        if (stale_model != '0) stale_model <= stale_model - 1'b1;
        else ci_model <= ring_add(ci_model, 10'd1);
      end
      raised_model <= rob_reserve || (raised_model && !req_take && !stop);
      rob_reserved <= rob_reserved + COUNT_W'(rob_reserve) - COUNT_W'(rob_cancel) -
          COUNT_W'(rob_accept);
      req_wait_reg <= rd_req_valid && !rd_req_ready;
      if (last_take && stale_model != '0) stale_done_reg <= 1'b1;
    end
    if (last_take) begin
      done_stale_reg <= stale_model != '0;
      done_index_reg <= ci_model;
    end
    req_addr_past_reg <= rd_req_addr;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @* begin
    if (rst_n && !first) begin
      // Completions in ring order from CI, and CI only past completed reads
      a_ci : assert (ci == ci_model);
      if (last_take && stale_model == '0) begin
        a_complete_index : assert (dut.track_head[RING_IDX_W-1:0] == ci_model);
      end
      if (desc_valid && !done_stale_reg) a_desc_index : assert (desc_index == done_index_reg);

      // Reads reach the client in ring order, each one visible
      if (req_take) begin
        a_req_addr : assert (rd_req_addr == next_addr);
        a_req_visible : assert (current_live < ring_distance(ci_model, pi_reg));
        a_req_bytes : assert (rd_req_bytes == BYTES_W'(DESC_BYTES));
      end

      // A stop drops exactly the raised request, the client's count is
      // released in the cycle that it is reported, and nothing else
      a_cancel_reported : assert (rob_cancel >= withdrawn_reg);
      a_cancel_dropped : assert (dropped == 2'(stop && raised_model));

      // Tracker and reorder reservations match the reads still owed
      a_track_level : assert (COUNT_W'(dut.track_level_reg) == live);
      a_rob_reserved : assert (rob_reserved == live);

      // Nothing is raised or offered while the ring is stopped
      if (stop) a_stop_quiet : assert (!rd_req_valid && !rob_reserve);
      if (rob_reserve) a_reserve_runs : assert (enable && !aborting && !halted && !stop);
      if (rob_reserve) a_reserve_one : assert (!raised_model || req_take);

      // A raised request is held until taken or stopped
      if (req_wait_reg && !stop) begin
        a_req_held : assert (rd_req_valid && rd_req_addr == req_addr_past_reg);
      end
    end
  end

  // ===========================================================================
  // Strengthening
  // ===========================================================================
  logic [RING_IDX_W-1:0] issue_model;
  logic                  track_ok;

  assign issue_model = ring_add(next_index, RING_IDX_W'(withdrawn_reg) + RING_IDX_W'(raised_model));

  always @* begin
    track_ok = 1'b1;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot >= stale_model && slot < dut.track_level_reg &&
          dut.track_mem[PTR_W'(dut.track_head_reg + PTR_W'(slot))][RING_IDX_W-1:0] !=
          ring_add(ci_model, RING_IDX_W'(slot - stale_model))) begin
        track_ok = 1'b0;
      end
    end
  end

  always @* begin
    if (rst_n && !first) begin
      s_held : assert (held_reg <= 2'(CLIENT_HELD_MAX));
      s_stale : assert (stale_model <= offered_reg);
      s_live : assert (live <= COUNT_W'(ENTRIES));
      s_pi : assert (pi_reg < size);
      s_ci : assert (ci_model < size);
      s_window :
      assert (current_live + RING_IDX_W'(withdrawn_reg) + RING_IDX_W'(raised_model) <=
              ring_distance(ci_model, pi_reg));
      s_raised : assert (dut.req_valid_reg == raised_model);
      s_raised_alone : assert (!raised_model || withdrawn_reg == 2'd0);
      s_withdrawn_stopped : assert (withdrawn_reg == 2'd0 || stop_run_reg[0]);
      s_issue : assert (dut.issue_index_reg == issue_model);
      if (raised_model) s_req_addr : assert (rd_req_addr == next_addr);
      s_tail : assert (dut.track_tail_reg == PTR_W'(dut.track_head_reg + dut.track_level_reg));
      s_track : assert (track_ok);
      s_beat : assert (dut.beat_reg == beat_reg);
      s_ci_reg : assert (dut.ci_reg == ci_model);
      s_stale_reg : assert (dut.stale_reg == stale_model);
      s_no_holds : assert (dut.held_count_reg == '0 && dut.skip_count_reg == '0);
      s_rsp_owed : assert (!rsp_wait_reg || offered_reg != '0);
      s_setup_quiet :
      assert (stop_run_reg != 2'b11 ||
              (held_reg == 2'd0 && withdrawn_reg == 2'd0 && !raised_model));
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================
  // A withdrawn read is marked with its index, and the marks are cleared by
  // a set-up, so a mark that completes was read again in ring order.
  logic                  mark_valid_reg;
  logic [RING_IDX_W-1:0] mark_index_reg;
  logic [           1:0] mark_count_reg;

  always @(posedge clk) begin
    if (!rst_n || setup_pulse) begin
      mark_valid_reg <= 1'b0;
      mark_count_reg <= 2'd0;
    end else if (withdrawn_reg != 2'd0) begin
      mark_valid_reg <= 1'b1;
      mark_index_reg <= ring_add(ci_model, RING_IDX_W'(offered_reg - stale_model));
      mark_count_reg <= withdrawn_reg;
    end else if (last_take && stale_model == '0 && ci_model == mark_index_reg) begin
      mark_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      c_withdraw_one : cover (withdrawn_reg == 2'd1);
      c_withdraw_two : cover (withdrawn_reg == 2'd2);
      c_drop_raised : cover (stop && raised_model);
      c_reread :
      cover (last_take && stale_model == '0 && mark_valid_reg && ci_model == mark_index_reg);
      c_reread_after_two :
      cover (last_take && stale_model == '0 && mark_valid_reg && mark_count_reg == 2'd2 &&
             ci_model == mark_index_reg);
      c_stale : cover (last_take && stale_model != '0);
      c_after_stale : cover (last_take && stale_model == '0 && stale_done_reg);
      c_ci_wrap : cover (last_take && stale_model == '0 && ci_model == RING_IDX_W'(size - 11'd1));
    end
  end

endmodule

`default_nettype wire
