// ---------------------------------------------------------------------------
// tmg_bsched_chk.sv : scheduler handshakes, slots, results and fairness
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bsched_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         job_valid,
    input wire         job_ready,
    input wire [271:0] job_data,
    input wire         res_valid,
    input wire         res_ready,
    input wire [208:0] res_data,
    input wire         rr_start_valid,
    input wire         rr_start_ready,
    input wire [  2:0] rr_start_slot,
    input wire [ 39:0] rr_start_in_addr,
    input wire         rr_start_link,
    input wire [ 39:0] rr_start_link_addr,
    input wire [ 13:0] rr_start_e,
    input wire [  3:0] rr_start_log2n,
    input wire [ 10:0] rr_start_k,
    input wire         rr_done_valid,
    input wire         rr_done_ready,
    input wire [  2:0] rr_done_slot,
    input wire [  1:0] rr_done_err,
    input wire         rr_done_all_zero,
    input wire         cc_req_valid,
    input wire         cc_req_ready,
    input wire [ 34:0] cc_req_payload,
    input wire         cc_done_pulse,
    input wire         scl_job_valid,
    input wire         scl_job_ready,
    input wire [  2:0] scl_job_slot,
    input wire [ 87:0] scl_job_payload,
    input wire         scl_res_valid,
    input wire         scl_res_ready,
    input wire [164:0] scl_res_payload,
    input wire         scl_abort_pulse,
    input wire [  7:0] alloc_one_hot,
    input wire [  7:0] release_mask,
    input wire         commit_fire,
    input wire [  7:0] commit_choice,
    input wire [  2:0] commit_slot,
    input wire [  7:0] hp_mask,
    input wire [  7:0] np_head,
    input wire [  7:0] hp_ready
);

  `include "tmg_defs.vh"

  localparam integer PASS_LIMIT = 8;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  logic        job_fire;
  logic        res_fire;
  logic        rr_start_fire;
  logic        rr_done_fire;
  logic        cc_fire;
  logic        scl_job_fire;
  logic        scl_res_fire;
  logic [ 7:0] owned;
  logic [ 7:0] fetching;
  logic [ 7:0] filled;
  logic [15:0] outstanding   [0:1];
  logic        cc_open;
  logic        tables_ready;
  logic [ 2:0] table_slot;
  logic        engine_busy;
  logic [ 3:0] passes        [0:7];
  logic        job_ring;
  logic [ 3:0] job_rob;
  logic        res_ring;
  logic [ 3:0] res_rob;
  logic        commit_hp;
  logic [ 2:0] head_slot;
  logic [ 3:0] passes_now;
  logic        slot_ring     [0:7];
  logic [ 3:0] slot_rob      [0:7];
  logic [ 7:0] res_match;
  logic [ 7:0] offered;

  assign job_fire = job_valid && job_ready;
  assign res_fire = res_valid && res_ready;
  assign rr_start_fire = rr_start_valid && rr_start_ready;
  assign rr_done_fire = rr_done_valid && rr_done_ready;
  assign cc_fire = cc_req_valid && cc_req_ready;
  assign scl_job_fire = scl_job_valid && scl_job_ready;
  assign scl_res_fire = scl_res_valid && scl_res_ready;
  assign job_ring = job_data[J_RING_LSB];
  assign job_rob = job_data[J_ROB_LSB+:4];
  assign res_ring = res_data[Q_RING_LSB];
  assign res_rob = res_data[Q_ROB_LSB+:4];
  assign commit_hp = (commit_choice & hp_mask) != 8'd0;
  assign head_slot = (np_head[1] ? 3'd1 : 3'd0) | (np_head[2] ? 3'd2 : 3'd0)
                   | (np_head[3] ? 3'd3 : 3'd0) | (np_head[4] ? 3'd4 : 3'd0)
                   | (np_head[5] ? 3'd5 : 3'd0) | (np_head[6] ? 3'd6 : 3'd0)
                   | (np_head[7] ? 3'd7 : 3'd0);
  assign passes_now = passes[head_slot];
  assign offered = rr_start_valid ? (8'd1 << rr_start_slot) : 8'd0;

  // Slot of each job, read while the slot is owned
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 8; slot++) begin
      if (job_fire && alloc_one_hot[slot]) begin
        slot_ring[slot] <= job_ring;
        slot_rob[slot]  <= job_rob;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < 8; slot++) begin
      res_match[slot] = owned[slot] && (slot_ring[slot] == res_ring) && (slot_rob[slot] == res_rob);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned          <= '0;
      fetching       <= '0;
      filled         <= '0;
      outstanding[0] <= '0;
      outstanding[1] <= '0;
      cc_open        <= 1'b0;
      tables_ready   <= 1'b0;
      engine_busy    <= 1'b0;
      for (int slot = 0; slot < 8; slot++) begin
        passes[slot] <= '0;
      end
    end else begin
      owned <= (owned | (job_fire ? alloc_one_hot : 8'd0)) & ~release_mask;
      if (rr_start_fire) begin
        fetching[rr_start_slot] <= 1'b1;
        filled[rr_start_slot]   <= 1'b0;
      end
      if (rr_done_fire) begin
        fetching[rr_done_slot] <= 1'b0;
        filled[rr_done_slot]   <= !rr_done_err[1] && !rr_done_all_zero;
      end
      if (job_fire) begin
        outstanding[job_ring][job_rob] <= 1'b1;
      end
      if (res_fire) begin
        outstanding[res_ring][res_rob] <= 1'b0;
      end
      if (cc_fire) begin
        cc_open      <= 1'b1;
        tables_ready <= 1'b0;
        table_slot   <= commit_slot;
      end
      if (cc_done_pulse) begin
        cc_open      <= 1'b0;
        tables_ready <= 1'b1;
      end
      if (scl_job_fire) begin
        tables_ready <= 1'b0;
        engine_busy  <= 1'b1;
      end
      if (scl_res_fire) begin
        engine_busy <= 1'b0;
      end
      for (int slot = 0; slot < 8; slot++) begin
        if (rr_start_fire && (rr_start_slot == 3'(slot))) begin
          passes[slot] <= '0;
        end else if (commit_fire && commit_hp && np_head[slot]) begin
          passes[slot] <= passes[slot] + 4'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !rr_done_ready && !scl_res_ready);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_data
  ));

  a_res_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));

  a_rr_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_start_valid && !rr_start_ready |=> rr_start_valid
      && $stable(
      {rr_start_slot, rr_start_in_addr, rr_start_link, rr_start_link_addr,
                  rr_start_e, rr_start_log2n, rr_start_k}
  ));

  a_rr_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_done_valid && !rr_done_ready |=> rr_done_valid
      && $stable(
      {rr_done_slot, rr_done_err, rr_done_all_zero}
  ));

  a_cc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req_valid && !cc_req_ready |=> cc_req_valid && $stable(
      cc_req_payload
  ));

  a_scl_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scl_job_valid && !scl_job_ready |=> scl_job_valid
      && $stable(
      {scl_job_slot, scl_job_payload}
  ));

  a_scl_res_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scl_res_valid && !scl_res_ready |=> scl_res_valid && $stable(
      scl_res_payload
  ));

  // ===========================================================================
  // Slot ownership
  // ===========================================================================
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> ($countones(
      alloc_one_hot
  ) == 1) && ((alloc_one_hot & owned) == 8'd0));

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~owned) == 8'd0);

  a_rr_start_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_start_fire |-> owned[rr_start_slot] && !fetching[rr_start_slot]);

  a_rr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rr_done_fire |-> fetching[rr_done_slot]);

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & fetching) == 8'd0);

  // ===========================================================================
  // Results
  // ===========================================================================
  a_job_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> !outstanding[job_ring][job_rob]);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) res_fire |-> outstanding[res_ring][res_rob]);

  // A job reports only when no LLR read of it can follow, so a drained ring
  // has no read left in flight
  a_result_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_fire |-> (res_match & (fetching | offered)) == 8'd0);

  a_rr_start_unreported :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_start_fire |-> outstanding[slot_ring[rr_start_slot]][slot_rob[rr_start_slot]]);

  a_result_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> (res_data[Q_BP_CLASS_LSB+:3] == BPC_NOT_RUN)
      && ((res_data[Q_ENGINE_LSB+:2] == ENG_NONE) || (res_data[Q_ENGINE_LSB+:2] == ENG_SCL))
      && (!res_data[Q_FOUND_LSB] || (res_data[Q_STATUS_LSB+:8] == ST_OK))
      && !res_data[Q_FOLLOWER_LSB]);

  // ===========================================================================
  // Code construction and engine
  // ===========================================================================
  a_cc_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) cc_fire |-> !cc_open);

  a_cc_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cc_done_pulse |-> cc_open);

  // The engine is only started on the tables built for that very job
  a_scl_job_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      scl_job_fire |-> tables_ready && (scl_job_slot == table_slot) && filled[scl_job_slot]
      && owned[scl_job_slot] && !engine_busy);

  a_scl_res_expected :
  assert property (@(posedge clk) disable iff (!rst_n) scl_res_valid |-> engine_busy);

  a_abort_running :
  assert property (@(posedge clk) disable iff (!rst_n) scl_abort_pulse |-> engine_busy);

  // ===========================================================================
  // Priority
  // ===========================================================================
  a_normal_passed_at_most_8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire && commit_hp && (np_head != 8'd0) |-> passes_now < 4'(PASS_LIMIT));

  a_high_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_fire && !commit_hp && (passes_now < 4'(PASS_LIMIT)) |-> (hp_ready == 8'd0));

  a_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n) commit_fire |-> $countones(
      commit_choice
  ) == 1);

endmodule

`default_nettype wire
