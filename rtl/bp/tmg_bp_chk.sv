// ---------------------------------------------------------------------------
// tmg_bp_chk.sv : bound assertions of the BP engine control
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_bp_chk #(
    parameter int PAYLOAD   = 144,
    parameter int ABORT_MAX = 64
) (
    input logic               clk,
    input logic               rst_n,
    // ports
    input logic               tbl_valid,
    input logic               job_valid,
    input logic               job_ready,
    input logic [      192:0] job_fields,
    input logic [        5:0] job_iter_cap,
    input logic [        3:0] job_log2n,
    input logic [       10:0] job_k,
    input logic [       13:0] job_e,
    input logic [        1:0] job_list,
    input logic [        1:0] job_attempt,
    input logic               scrambled,
    input logic [        9:0] cfg_gate_flips,
    input logic               cfg_gate_conv,
    input logic               cfg_gate_osc,
    input logic               ld_req_valid,
    input logic               ld_req_ready,
    input logic [        7:0] ld_req_fields,
    input logic               ld_rsp_valid,
    input logic               res_valid,
    input logic               res_ready,
    input logic [        7:0] res_status,
    input logic               res_found,
    input logic [        1:0] res_rnti_idx,
    input logic [        5:0] res_iters,
    input logic [        2:0] res_class,
    input logic [PAYLOAD-1:0] res_payload,
    input logic [        1:0] res_extra,
    input logic               abort_pulse,
    input logic               internal_err_pulse,
    input logic               wdog_pulse,
    input logic               busy,
    input logic               trace_valid,
    input logic [        5:0] trace_iter,
    input logic [        9:0] trace_flips,
    input logic               trace_g_pass,
    input logic [        3:0] trace_crc_pass,
    input logic [        1:0] trace_attempt,
    // internal state
    input logic [        5:0] request_count,
    input logic [        5:0] response_count,
    input logic               iter_taken,
    input logic [        3:0] chunks,
    input logic               core_busy,
    input logic               decide,
    input logic [        2:0] decide_class,
    input logic [        9:0] fewest,
    input logic [        1:0] attempt,
    input logic               restart,
    input logic [       19:0] wdog_count,
    input logic               perturb_valid,
    input logic [        4:0] perturb_row,
    input logic [       95:0] perturb_in,
    input logic [       95:0] perturb_out
);

  `TMG_CHK_ARMED(clk, rst_n)
  default disable iff (!chk_armed);

  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_NOT_FOUND = 8'h01;
  localparam logic [7:0] ST_ERR_ECC = 8'h30;
  localparam logic [7:0] ST_ABORTED = 8'h40;
  localparam logic [2:0] BPC_NOT_RUN = 3'd0;
  localparam logic [2:0] BPC_RESOLVED = 3'd1;
  localparam logic [2:0] BPC_CONVERGED = 3'd2;
  localparam logic [2:0] BPC_OSCILLATION = 3'd3;
  localparam logic [2:0] BPC_UNCONVERGED = 3'd4;
  localparam logic [2:0] BPC_WATCHDOG = 3'd5;

  logic job_accept;
  logic res_accept;

  assign job_accept = job_valid && job_ready;
  assign res_accept = res_valid && res_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_held :
  assert property (@(posedge clk) job_valid && !job_ready |=> job_valid && $stable(job_fields))
  else $error("job offer withdrawn or changed before acceptance");

  a_load_held :
  assert property (@(posedge clk) ld_req_valid && !ld_req_ready |=> ld_req_valid && $stable(
      ld_req_fields
  ))
  else $error("store request withdrawn or changed before acceptance");

  a_result_held :
  assert property (@(posedge clk) res_valid && !res_ready |=> res_valid && $stable(
      {res_status, res_found, res_rnti_idx, res_iters, res_class, res_payload}
  ))
  else $error("result withdrawn or changed before acceptance");

  a_table_not_at_accept :
  assert property (@(posedge clk) !(tbl_valid && job_accept))
  else $error("table write in the cycle that swaps the sets");

  a_response_expected :
  assert property (@(posedge clk) ld_rsp_valid |-> (response_count < request_count))
  else $error("store response without an outstanding request");

  a_ready_only_idle :
  assert property (@(posedge clk) job_ready |-> !busy && !core_busy)
  else $error("job ready while the engine or its core is busy");

  // ===========================================================================
  // One result per accepted job
  // ===========================================================================
  logic       open_job;
  logic [6:0] beats;
  logic [5:0] cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_job <= 1'b0;
      beats    <= '0;
    end else begin
      if (job_accept) begin
        open_job <= 1'b1;
        beats    <= '0;
        cap      <= job_iter_cap;
      end else if (res_accept) begin
        open_job <= 1'b0;
      end
      if (job_accept || restart) beats <= '0;
      else if (trace_valid) beats <= beats + 1'b1;
    end
  end

  a_result_needs_job :
  assert property (@(posedge clk) res_valid |-> open_job)
  else $error("result without an accepted job");

  a_one_job_at_a_time :
  assert property (@(posedge clk) job_accept |-> !open_job)
  else $error("second job accepted before the first result");

  a_abort_bound :
  assert property (@(posedge clk) (abort_pulse && open_job && !res_valid) |->
                   ##[1:ABORT_MAX] res_valid && (res_status == ST_ABORTED))
  else $error("aborted job returned no aborted result in time");

  a_idle_after_result :
  assert property (@(posedge clk) res_accept |=> !busy)
  else $error("engine still busy after its result was taken");

  // ===========================================================================
  // Trace
  // ===========================================================================
  a_trace_in_job :
  assert property (@(posedge clk) trace_valid |-> open_job && !res_valid)
  else $error("trace beat outside a job or after its result");

  a_trace_in_order :
  assert property (@(posedge clk) trace_valid |-> (trace_iter == beats[5:0] + 1'b1))
  else $error("trace beat %0d out of order", $sampled(trace_iter));

  a_trace_within_cap :
  assert property (@(posedge clk) trace_valid |-> (trace_iter <= cap))
  else $error("trace beat past the iteration cap");

  a_trace_count :
  assert property (@(posedge clk) res_valid |-> ({1'b0, res_iters} == beats))
  else
    $error(
        "result reports %0d iterations after %0d trace beats", $sampled(res_iters), $sampled(beats)
    );

  // ===========================================================================
  // Result fields
  // ===========================================================================
  logic legal;

  always_comb begin
    case (res_status)
      ST_OK: legal = res_found && (res_class == BPC_RESOLVED) && (res_iters != 0);
      ST_NOT_FOUND:
      legal = !res_found && (res_class != BPC_RESOLVED) && (res_class <= BPC_WATCHDOG) &&
          ((res_class == BPC_NOT_RUN) == (res_iters == 0) || (res_class == BPC_WATCHDOG));
      ST_ERR_ECC: legal = !res_found && (res_class == BPC_NOT_RUN) && (res_iters == 0);
      ST_ABORTED: legal = !res_found && (res_class == BPC_NOT_RUN);
      default: legal = 1'b0;
    endcase
  end

  a_result_legal :
  assert property (@(posedge clk) res_valid |-> legal)
  else
    $error(
        "illegal result: status %0h class %0d iterations %0d",
        $sampled(
            res_status
        ),
        $sampled(
            res_class
        ),
        $sampled(
            res_iters
        )
    );

  // A word is resolved only on its own CRC pass and a second test, the
  // G-matrix test or no flip since the previous iteration
  a_resolved_tested :
  assert property (@(posedge clk) decide && (decide_class == BPC_RESOLVED) |->
                   trace_valid && (trace_crc_pass != '0) &&
                   (trace_g_pass || ((trace_flips == '0) && (trace_iter > 6'd1))))
  else $error("iteration %0d resolved without a CRC pass and a second test", $sampled(trace_iter));

  // The all-zero PBCH word passes its CRC on any input, so BP never counts it
  a_pbch_not_zero :
  assert property (@(posedge clk) res_valid && res_found && !scrambled |-> (res_payload != '0))
  else $error("PBCH resolved with an all-zero payload");

  a_miss_empty :
  assert property (@(posedge clk)
                   res_valid && !res_found |-> (res_payload == '0) && (res_rnti_idx == '0))
  else $error("miss with a payload or an RNTI index");

  a_watchdog_result :
  assert property (@(posedge clk) wdog_pulse |-> ##[1:ABORT_MAX] res_valid &&
                   (res_class == BPC_WATCHDOG))
  else $error("watchdog expiry without a watchdog result");

  a_internal_error_result :
  assert property (@(posedge clk) internal_err_pulse |-> ##[0:ABORT_MAX] res_valid &&
                   ((res_status == ST_ABORTED) ||
                    ((res_status == ST_NOT_FOUND) && (res_class == BPC_CONVERGED))))
  else $error("final-check mismatch without a converged miss");

  a_pulses_single :
  assert property (@(posedge clk) (wdog_pulse |=> !wdog_pulse) and
                   (internal_err_pulse |=> !internal_err_pulse))
  else $error("watchdog or internal-error pulse longer than one cycle");

  // ===========================================================================
  // Core pace
  // ===========================================================================
  // The trace beat of an iteration reads the decisions that the next one
  // overwrites, so iterations must be at least chunks + 8 cycles apart.
  logic [7:0] since_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || job_accept) since_taken <= 8'hFF;
    else if (iter_taken) since_taken <= 8'd1;
    else if (since_taken != 8'hFF) since_taken <= since_taken + 1'b1;
  end

  a_core_pace :
  assert property (@(posedge clk) iter_taken |-> (since_taken >= {4'd0, chunks} + 8'd8))
  else
    $error(
        "iterations %0d cycles apart, the checker needs %0d",
        $sampled(
            since_taken
        ),
        $sampled(
            chunks
        ) + 8
    );

  c_unconverged :
  cover property (@(posedge clk) res_valid && (res_class == BPC_UNCONVERGED));

  // ===========================================================================
  // Attempt loop
  // ===========================================================================
  logic [1:0] list_held;
  logic [1:0] attempts_seen;
  logic [9:0] flips_limit;
  logic       conv_on;
  logic       osc_on;
  logic       gated_miss;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      list_held     <= job_list;
      attempts_seen <= job_attempt;
      flips_limit   <= cfg_gate_flips;
      conv_on       <= cfg_gate_conv;
      osc_on        <= cfg_gate_osc;
    end else if (restart) begin
      attempts_seen <= attempts_seen + 1'b1;
    end
  end

  // The gate is rebuilt here from the settings taken at acceptance
  always_ff @(posedge clk) begin
    if (!rst_n || job_accept || restart) begin
      gated_miss <= 1'b0;
    end else if (decide) begin
      gated_miss <= (attempt < list_held) &&
          (((decide_class == BPC_CONVERGED) && conv_on) ||
           ((decide_class == BPC_OSCILLATION) && osc_on) ||
           ((decide_class == BPC_UNCONVERGED) && (fewest <= flips_limit)));
    end else if (internal_err_pulse) begin
      gated_miss <= (attempt < list_held) && conv_on;
    end
  end

  a_attempt_offer :
  assert property (@(posedge clk) job_valid |-> (job_attempt <= job_list))
  else $error("job offered at attempt %0d with %0d allowed", $sampled(job_attempt),
              $sampled(job_list));

  a_attempt_within_list :
  assert property (@(posedge clk) open_job && !job_accept |-> (attempt <= list_held) &&
                   (attempt == attempts_seen))
  else $error("attempt %0d with %0d allowed, %0d counted", $sampled(attempt),
              $sampled(list_held), $sampled(attempts_seen));

  a_attempt_gated :
  assert property (@(posedge clk) restart |-> open_job && gated_miss)
  else $error("attempt %0d started without a gated miss", $sampled(attempt) + 1);

  a_watchdog_restarts :
  assert property (@(posedge clk) restart |=> (wdog_count == '0))
  else $error("watchdog count not cleared at the reload");

  a_extra_count :
  assert property (@(posedge clk) res_valid |-> (res_extra == attempts_seen))
  else $error("result reports %0d extra attempts after %0d", $sampled(res_extra),
              $sampled(attempts_seen));

  a_trace_attempt :
  assert property (@(posedge clk) trace_valid |-> (trace_attempt == attempts_seen))
  else $error("trace beat of attempt %0d during attempt %0d", $sampled(trace_attempt),
              $sampled(attempts_seen));

  a_all_zero_first :
  assert property (@(posedge clk) res_valid && (res_status == ST_NOT_FOUND) &&
                   (res_class == BPC_NOT_RUN) |-> (res_extra == '0))
  else $error("all-zero miss in extra attempt %0d", $sampled(res_extra));

  c_extra_attempt :
  cover property (@(posedge clk) restart);

  c_last_attempt :
  cover property (@(posedge clk) res_valid && (res_extra == 2'd3));

  c_reload_error :
  cover property (@(posedge clk) res_valid && (res_status == ST_ERR_ECC) && (res_extra != '0));

  // ===========================================================================
  // Fixed positions
  // ===========================================================================
  // The pattern is the forward one of the standard, searched here, so the
  // engine's inverse table is checked against it.
  localparam logic [4:0] PATTERN[32] = '{
      5'd0, 5'd1, 5'd2, 5'd4, 5'd3, 5'd5, 5'd6, 5'd7, 5'd8, 5'd16, 5'd9, 5'd17, 5'd10, 5'd18,
      5'd11, 5'd19, 5'd12, 5'd20, 5'd13, 5'd21, 5'd14, 5'd22, 5'd15, 5'd23, 5'd24, 5'd25,
      5'd26, 5'd28, 5'd27, 5'd29, 5'd30, 5'd31
  };

  logic [ 3:0] log2n_held;
  logic [10:0] k_held;
  logic [13:0] e_held;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      log2n_held <= job_log2n;
      k_held     <= job_k;
      e_held     <= job_e;
    end
  end

  function automatic logic fixed_position(input int position, input int log2n, input int k,
                                          input int e);
    int length;
    int block_size;
    int block;
    int index;
    length     = 1 << log2n;
    block_size = length / 32;
    block      = position / block_size;
    index      = 0;
    for (int p = 0; p < 32; p++) if (PATTERN[p] == block) index = p * block_size;
    index = index + position % block_size;
    if (e >= length) return 1'b0;
    if (16 * k <= 7 * e) return index < length - e;
    return index >= e;
  endfunction

  logic [15:0] keep_lanes;

  always_comb begin
    for (int lane = 0; lane < 16; lane++) begin
      keep_lanes[lane] = (attempt == '0) ||
          fixed_position(16 * perturb_row + lane, log2n_held, k_held, e_held);
    end
  end

  logic [95:0] keep_bits;

  always_comb begin
    for (int lane = 0; lane < 16; lane++) keep_bits[lane*6+:6] = {6{keep_lanes[lane]}};
  end

  a_fixed_kept :
  assert property (@(posedge clk) perturb_valid |=>
                   (((perturb_out ^ $past(perturb_in)) & $past(keep_bits)) == '0))
  else $error("row %0d: a punctured or shortened LLR, or one of attempt 0, was changed",
              $past(perturb_row));

  c_fixed_row :
  cover property (@(posedge clk) perturb_valid && (attempt != '0) && (keep_lanes != '0) &&
                  (keep_lanes != '1));

endmodule
