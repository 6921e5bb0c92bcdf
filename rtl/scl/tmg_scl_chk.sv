// ---------------------------------------------------------------------------
// tmg_scl_chk.sv : bound assertions of the SCL engine
// ---------------------------------------------------------------------------
`default_nettype none

`include "tmg_chk.svh"

module tmg_scl_chk #(
    parameter int PATHS     = 8,
    parameter int PATH_W    = 3,
    parameter int STAGES    = 8,
    parameter int PM_W      = 10,
    parameter int LANES     = 16,
    parameter int PAYLOAD   = 144,
    parameter int ABORT_MAX = 32
) (
    input logic                           clk,
    input logic                           rst_n,
    // ports
    input logic                           tbl_valid,
    input logic                           job_valid,
    input logic                           job_ready,
    input logic [                   90:0] job_fields,
    input logic                           start,
    input logic                           ld_req_valid,
    input logic                           ld_req_rule,
    input logic                           ld_req_ready,
    input logic [                    7:0] ld_req_fields,
    input logic                           ld_rsp_valid,
    input logic                           res_valid,
    input logic                           res_ready,
    input logic [           PAYLOAD+20:0] res_fields,
    input logic                           abort_pulse,
    input logic                           busy,
    // load counters
    input logic [                    5:0] request_count,
    input logic [                    5:0] response_count,
    // step and leaf events
    input logic                           rd_valid,
    input logic [                    3:0] rd_stage,
    input logic [                    3:0] log2n,
    input logic                           wr_valid,
    input logic [                    3:0] wr_stage,
    input logic                           copy_valid,
    input logic [       PATHS*PATH_W-1:0] copy_origin,
    input logic [PATHS*STAGES*PATH_W-1:0] pointers,
    input logic                           rate0_finish,
    input logic                           finishing,
    input logic [              PATHS-1:0] slot_valid,
    // dead marks, leaf checks and the final choice
    input logic [              PATHS-1:0] slot_dead,
    input logic                           leaf_done,
    input logic [              PATHS-1:0] kill_mask,
    input logic                           decode_end,
    input logic                           final_pick,
    input logic                           final_best_valid,
    input logic [             PATH_W-1:0] final_best,
    // sorter at its use
    input logic                           sort_valid,
    input logic [         LANES*PM_W-1:0] sort_in_metric,
    input logic [              LANES-1:0] sort_in_mask,
    input logic [                    1:0] list_log2,
    input logic [            PATHS*4-1:0] sort_out_index,
    input logic [         PATHS*PM_W-1:0] sort_out_metric,
    input logic [              PATHS-1:0] sort_out_mask
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  property held(valid, ready, payload);
    @(posedge clk) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  job_held :
  assert property (held(job_valid, job_ready, job_fields))
  else $error("job offer withdrawn or changed before acceptance");
  load_held :
  assert property (held(ld_req_valid, ld_req_ready, ld_req_fields))
  else $error("store request withdrawn or changed before acceptance");
  result_held :
  assert property (held(res_valid, res_ready, res_fields))
  else $error("result withdrawn or changed before acceptance");

  // The request valid is registered ahead from the request rule
  load_rule :
  assert property (@(posedge clk) ld_req_valid == ld_req_rule)
  else $error("store request valid differs from the request rule");

  table_not_at_accept :
  assert property (@(posedge clk) !(tbl_valid && job_valid && job_ready))
  else $error("table write in the cycle that swaps the sets");

  response_expected :
  assert property (
    @(posedge clk) ld_rsp_valid |-> (response_count < request_count))
  else $error("store response without an outstanding request");

  ready_only_idle :
  assert property (@(posedge clk) job_ready |-> !busy)
  else $error("job accepted while busy");

  // One result per accepted job
  logic open_job;
  always_ff @(posedge clk) begin
    if (!rst_n) open_job <= 1'b0;
    else if (job_valid && job_ready) open_job <= 1'b1;
    else if (res_valid && res_ready) open_job <= 1'b0;
  end

  result_needs_job :
  assert property (@(posedge clk) res_valid |-> open_job)
  else $error("result without an accepted job");
  one_job_at_a_time :
  assert property (@(posedge clk) (job_valid && job_ready) |-> !open_job)
  else $error("second job accepted before the first result");
  abort_bound :
  assert property (
    @(posedge clk) (abort_pulse && busy && !res_valid) |-> ##[1:ABORT_MAX] res_valid)
  else $error("aborted job returned no result in time");

  // ===========================================================================
  // Pointer memory: no alias
  // ===========================================================================
  // stale[j][s] is set when the block that path j's stage-s pointer names is
  // overwritten after the pointer was set. Every step write rewrites every
  // path's own block of its stage, so a pointer survives it only by naming
  // its own path.
  logic [PATHS-1:0][STAGES-1:0] stale;
  logic [PATHS-1:0][STAGES-1:0] stale_copied;
  logic [PATHS-1:0][STAGES-1:0] stale_next;

  function automatic logic [PATH_W-1:0] pointer_of(input int path, input int stage);
    return pointers[(path*STAGES+stage)*PATH_W+:PATH_W];
  endfunction

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      stale_copied[path] = copy_valid ? stale[copy_origin[path*PATH_W+:PATH_W]] : stale[path];
    end
    stale_next = stale_copied;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      for (int path = 0; path < PATHS; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          stale[path][stage] <= stale_copied[path][stage];
        end
      end
      if (wr_valid && (wr_stage >= 1) && (wr_stage <= STAGES)) begin
        for (int path = 0; path < PATHS; path++) begin
          stale[path][wr_stage-1] <= 1'b0;
        end
      end
    end
  end

  // After a step write every pointer of that stage names its own path
  logic [PATHS-1:0] own_after_write;
  logic [      3:0] wr_stage_q;

  always_ff @(posedge clk) wr_stage_q <= wr_stage;

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      own_after_write[path] = (pointer_of(path, wr_stage_q - 1) == path[PATH_W-1:0]);
    end
  end

  write_names_own_block :
  assert property (
    @(posedge clk)
    (wr_valid && (wr_stage >= 1) && (wr_stage <= STAGES)) |=> &own_after_write)
  else $error("a step write left a pointer on another path's rewritten block");

  // A live path never reads through a stale pointer
  logic [PATHS-1:0] stale_read;
  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      stale_read[path] = rd_valid && (rd_stage != log2n) && (rd_stage >= 1) &&
          (rd_stage <= STAGES) && slot_valid[path] && stale[path][rd_stage-1];
    end
  end

  no_alias :
  assert property (@(posedge clk) stale_read == '0)
  else $error("a live path read a block overwritten after its pointer was set");

  finishes_apart :
  assert property (@(posedge clk) !(copy_valid && (wr_valid || rate0_finish)))
  else $error("leaf finish in the cycle of a step write");

  // The partial sums register the source of a finish one cycle ahead
  finishes_spaced :
  assert property (@(posedge clk) (copy_valid || rate0_finish) |=> !(copy_valid || rate0_finish))
  else $error("two leaf finishes in consecutive cycles");
  rate0_after_list :
  assert property (@(posedge clk) rate0_finish |-> !$past(finishing))
  else $error("Rate-0 finish in the cycle after the list was finishing");

  // ===========================================================================
  // Dead marks
  // ===========================================================================
  // A dead path keeps its slot. Its children inherit the mark, a check only
  // adds marks, and the sort sees every occupied slot whatever its mark, so
  // every valid candidate that the sorter returns survives.
  logic [PATHS-1:0] children_dead;
  logic [PATHS-1:0] children_dead_q;
  logic [PATHS-1:0] sort_mask_q;
  logic [PATHS-1:0] dead_q;
  logic [PATHS-1:0] valid_q;
  logic [PATHS-1:0] killed_q;
  logic             check_q;
  logic             start_q;
  logic             sort_q;
  logic             occupied_sorted;

  always_comb begin
    occupied_sorted = 1'b1;
    for (int slot = 0; slot < PATHS; slot++) begin
      children_dead[slot] = sort_out_mask[slot] &&
          slot_dead[sort_out_index[slot*4+1+:PATH_W]];
      if ((sort_in_mask[2*slot] != slot_valid[slot]) ||
          (sort_in_mask[2*slot+1] != slot_valid[slot])) begin
        occupied_sorted = 1'b0;
      end
    end
  end

  // A reset counts as a job start, because the list comes out of it with
  // path 0 alive whatever the marks sampled at the reset edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      start_q <= 1'b1;
      sort_q  <= 1'b0;
    end else begin
      check_q <= leaf_done && !start;
      start_q <= start;
      sort_q  <= sort_valid;
    end
    children_dead_q <= children_dead;
    sort_mask_q     <= sort_out_mask;
    dead_q          <= slot_dead;
    valid_q         <= slot_valid;
    killed_q        <= slot_valid & kill_mask;
  end

  dead_occupies_slot :
  assert property (@(posedge clk) (slot_dead & ~slot_valid) == '0)
  else $error("a dead mark on a free slot");

  sort_by_metric_alone :
  assert property (@(posedge clk) sort_valid |-> occupied_sorted)
  else $error("a sort candidate masked for another reason than a free slot");

  survivors_all_kept :
  assert property (@(posedge clk) sort_valid |=> slot_valid == sort_mask_q)
  else $error("a valid candidate returned by the sorter did not survive");

  dead_children_dead :
  assert property (@(posedge clk) sort_valid |=> slot_dead == children_dead_q)
  else $error("a survivor's dead mark differs from its parent's");

  check_marks_dead :
  assert property (@(posedge clk) (check_q && !start) |->
      (slot_valid == valid_q) && (slot_dead == killed_q))
  else $error("a leaf check freed a slot or marked other paths than the tracker's");

  dead_stays_dead :
  assert property (@(posedge clk)
      (!start_q && !sort_q) |-> (dead_q & slot_valid & ~slot_dead) == '0)
  else $error("a dead path came back alive away from a sort");

  ends_when_none_alive :
  assert property (@(posedge clk)
      (leaf_done && !start && ((slot_valid & ~kill_mask) == '0)) |-> decode_end)
  else $error("the decode went on after a check left no path alive");

  ends_when_sort_empties :
  assert property (@(posedge clk)
      (sort_valid && ((sort_out_mask & ~children_dead) == '0)) |=> decode_end || start)
  else $error("the decode went on after a sort left no path alive");

  pick_is_alive :
  assert property (@(posedge clk) (final_pick && final_best_valid) |->
      slot_valid[final_best] && !slot_dead[final_best])
  else $error("the final choice is not an alive path");

  pick_when_alive :
  assert property (@(posedge clk) final_pick |-> final_best_valid == ((slot_valid & ~slot_dead) != '0))
  else $error("the final choice missed an alive path or took a dead one");

  // ===========================================================================
  // Sorter outputs at their use
  // ===========================================================================
  // Survivors come in (metric, index) order, fill the list from slot 0, and
  // every valid candidate left out is not smaller than the last survivor.
  // The bind leaves out a sort that ends in the start cycle of a job: the
  // list engine of an aborted job runs on until that start, which discards
  // its survivors, and the list size already belongs to the new job.
  function automatic logic [PM_W+3:0] key_out(input int slot);
    return {sort_out_metric[slot*PM_W+:PM_W], sort_out_index[slot*4+:4]};
  endfunction

  // The candidates stay in their registers until the survivors are taken
  logic [LANES*PM_W-1:0] held_metric_q;
  logic [     LANES-1:0] held_mask_q;
  logic [           1:0] held_list_q;

  assign held_metric_q = sort_in_metric;
  assign held_mask_q   = sort_in_mask;
  assign held_list_q   = list_log2;

  logic ordered;
  logic complete;
  logic smallest;
  int survivors;
  int list_size;
  logic [LANES-1:0] chosen;

  always_comb begin
    ordered   = 1'b1;
    complete  = 1'b1;
    smallest  = 1'b1;
    survivors = 0;
    chosen    = '0;
    list_size = 1 << held_list_q;
    for (int slot = 0; slot < PATHS; slot++) begin
      if (sort_out_mask[slot]) begin
        survivors++;
        chosen[sort_out_index[slot*4+:4]] = 1'b1;
        if (held_metric_q[sort_out_index[slot*4+:4]*PM_W+:PM_W] != sort_out_metric[slot*PM_W+:PM_W]
            || !held_mask_q[sort_out_index[slot*4+:4]]) begin
          complete = 1'b0;
        end
      end
      if (slot > 0 && sort_out_mask[slot] && !sort_out_mask[slot-1]) ordered = 1'b0;
      if (slot > 0 && sort_out_mask[slot] && (key_out(slot) <= key_out(slot - 1))) ordered = 1'b0;
      if (slot >= list_size && sort_out_mask[slot]) ordered = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (held_mask_q[lane] && !chosen[lane]) begin
        if (survivors < list_size) smallest = 1'b0;
        else if ({held_metric_q[lane*PM_W+:PM_W], lane[3:0]} < key_out(survivors - 1))
          smallest = 1'b0;
      end
    end
  end

  sorter_ordered :
  assert property (@(posedge clk) sort_valid |-> ordered)
  else $error("survivors out of order or past the list size");
  sorter_true :
  assert property (@(posedge clk) sort_valid |-> complete)
  else $error("survivor metric differs from its candidate");
  sorter_smallest :
  assert property (@(posedge clk) sort_valid |-> smallest)
  else $error("a smaller valid candidate was left out");

endmodule

`default_nettype wire
