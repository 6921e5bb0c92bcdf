// ---------------------------------------------------------------------------
// tmg_bp.v : BP engine control around the message core
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_bp (
    clk,
    rst_n,
    tbl_valid,
    tbl_sel,
    tbl_addr,
    tbl_data,
    next_free,
    next_discard_pulse,
    job_valid,
    job_ready,
    job_slot,
    job_log2n,
    job_k,
    job_e,
    job_type,
    job_rnti_cnt,
    job_rnti,
    job_term,
    job_iter_cap,
    job_scale,
    job_list,
    job_attempt,
    cfg_shift,
    cfg_stable,
    cfg_osc,
    cfg_noprog,
    cfg_wdog,
    cfg_amp,
    cfg_seed,
    cfg_gate_flips,
    cfg_gate_conv,
    cfg_gate_osc,
    ld_req_valid,
    ld_req_ready,
    ld_req_slot,
    ld_req_row,
    ld_rsp_valid,
    ld_rsp_data,
    ld_rsp_corrected,
    ld_rsp_uncorrectable,
    res_valid,
    res_ready,
    res_status,
    res_found,
    res_rnti_idx,
    res_iters,
    res_class,
    res_payload,
    res_extra,
    abort_pulse,
    internal_err_pulse,
    wdog_pulse,
    busy,
    trace_valid,
    trace_iter,
    trace_u,
    trace_x,
    trace_flips,
    trace_g_pass,
    trace_crc_pass,
    trace_attempt
);

  `include "tmg_defs.vh"

  localparam integer ITER_W = BP_ITER_W + 1;
  localparam integer ENTRY_TAG_W = 9;
  localparam integer GROUP_W = 6;

  input wire clk;
  input wire rst_n;

  // Code tables
  input wire tbl_valid;
  input wire [TBL_SEL_W-1:0] tbl_sel;
  input wire [TBL_ADDR_W-1:0] tbl_addr;
  input wire [TBL_DATA_W-1:0] tbl_data;
  output wire next_free;
  input wire next_discard_pulse;

  // Job
  input wire job_valid;
  output wire job_ready;
  input wire [SLOT_W-1:0] job_slot;
  input wire [LOG2N_W-1:0] job_log2n;
  input wire [K_W-1:0] job_k;
  input wire [E_W-1:0] job_e;
  input wire [3:0] job_type;
  input wire [2:0] job_rnti_cnt;
  input wire [4*RNTI_W-1:0] job_rnti;
  input wire [1:0] job_term;
  input wire [BP_ITER_W-1:0] job_iter_cap;
  input wire [BP_SCALE_W-1:0] job_scale;
  input wire [BP_LIST_W-1:0] job_list;
  input wire [BP_LIST_W-1:0] job_attempt;
  input wire [1:0] cfg_shift;
  input wire [BP_THRESH_W-1:0] cfg_stable;
  input wire [BP_THRESH_W-1:0] cfg_osc;
  input wire [BP_THRESH_W-1:0] cfg_noprog;
  input wire [WDOG_W-1:0] cfg_wdog;
  input wire [BP_AMP_W-1:0] cfg_amp;
  input wire [BP_SEED_W-1:0] cfg_seed;
  input wire [BP_FLIPS_W-1:0] cfg_gate_flips;
  input wire cfg_gate_conv;
  input wire cfg_gate_osc;

  // Store loader
  output wire ld_req_valid;
  input wire ld_req_ready;
  output wire [SLOT_W-1:0] ld_req_slot;
  output wire [ROW_W-1:0] ld_req_row;
  input wire ld_rsp_valid;
  input wire [ROW_DATA_W-1:0] ld_rsp_data;
  input wire ld_rsp_corrected;
  input wire ld_rsp_uncorrectable;

  // Result
  output wire res_valid;
  input wire res_ready;
  output wire [7:0] res_status;
  output wire res_found;
  output wire [1:0] res_rnti_idx;
  output wire [BP_ITER_W-1:0] res_iters;
  output wire [BP_CLASS_W-1:0] res_class;
  output wire [PAYLOAD_W-1:0] res_payload;
  output wire [BP_LIST_W-1:0] res_extra;

  input wire abort_pulse;
  output wire internal_err_pulse;
  output wire wdog_pulse;
  output wire busy;

  // Iteration trace
  output wire trace_valid;
  output wire [BP_ITER_W-1:0] trace_iter;
  output wire [NMAX_DEC-1:0] trace_u;
  output wire [NMAX_DEC-1:0] trace_x;
  output wire [BP_FLIPS_W-1:0] trace_flips;
  output wire trace_g_pass;
  output wire [RNTI_MAX-1:0] trace_crc_pass;
  output wire [BP_LIST_W-1:0] trace_attempt;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD = 3'd1;
  localparam [2:0] STATE_RUN = 3'd2;
  localparam [2:0] STATE_FINAL = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_RESULT = 3'd5;
  localparam [2:0] STATE_NEXT = 3'd6;

  // ===========================================================================
  // Job settings
  // ===========================================================================
  reg  [            2:0] state_reg;
  reg                    start_reg;
  reg  [     SLOT_W-1:0] slot_reg;
  reg  [    LOG2N_W-1:0] log2n_reg;
  reg  [        K_W-1:0] k_reg;
  reg                    scrambled_reg;
  reg  [            2:0] rnti_count_reg;
  reg  [   4*RNTI_W-1:0] rnti_reg;
  reg  [            1:0] term_reg;
  reg  [  BP_ITER_W-1:0] iter_cap_reg;
  reg  [ BP_SCALE_W-1:0] scale_reg;
  reg  [            1:0] shift_reg;
  reg  [BP_THRESH_W-1:0] stable_reg;
  reg  [BP_THRESH_W-1:0] osc_reg;
  reg  [BP_THRESH_W-1:0] noprog_reg;
  reg  [     WDOG_W-1:0] wdog_limit_reg;
  reg  [        E_W-1:0] e_reg;
  reg  [  BP_LIST_W-1:0] list_reg;
  reg  [   BP_AMP_W-1:0] amp_reg;
  reg  [  BP_SEED_W-1:0] seed_reg;
  reg  [ BP_FLIPS_W-1:0] gate_flips_reg;
  reg                    gate_conv_reg;
  reg                    gate_osc_reg;
  wire                   accept;
  wire                   restart;
  wire                   core_busy;

  assign job_ready = rst_n && (state_reg == STATE_IDLE) && !core_busy;
  assign accept    = job_valid && job_ready;

  always @(posedge clk) begin
    if (accept) begin
      slot_reg       <= job_slot;
      log2n_reg      <= job_log2n;
      k_reg          <= job_k;
      scrambled_reg  <= (job_type == JOB_DCI);
      rnti_count_reg <= job_rnti_cnt;
      rnti_reg       <= job_rnti;
      term_reg       <= job_term;
      iter_cap_reg   <= job_iter_cap;
      scale_reg      <= job_scale;
      shift_reg      <= cfg_shift;
      stable_reg     <= cfg_stable;
      osc_reg        <= cfg_osc;
      noprog_reg     <= cfg_noprog;
      wdog_limit_reg <= cfg_wdog;
      e_reg          <= job_e;
      list_reg       <= job_list;
      amp_reg        <= cfg_amp;
      seed_reg       <= cfg_seed;
      gate_flips_reg <= cfg_gate_flips;
      gate_conv_reg  <= cfg_gate_conv;
      gate_osc_reg   <= cfg_gate_osc;
    end
  end

  // ===========================================================================
  // Attempt
  // ===========================================================================
  // A job offered on a retry starts at the attempt whose reload failed
  reg [BP_LIST_W-1:0] attempt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      attempt_reg <= {BP_LIST_W{1'b0}};
    end else if (accept) begin
      attempt_reg <= job_attempt;
    end else if (restart) begin
      attempt_reg <= attempt_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Tables
  // ===========================================================================
  wire [             NMAX_DEC-1:0] frozen;
  wire [     INFO_MAX*CRC24_W-1:0] columns;
  wire [              CRC24_W-1:0] constant;
  wire [              GROUP_W-1:0] tag_rd_group;
  wire [TBL_LANES*ENTRY_TAG_W-1:0] tag_rd_data;

  tmg_bp_tables u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_valid   (tbl_valid),
      .tbl_sel     (tbl_sel),
      .tbl_addr    (tbl_addr),
      .tbl_data    (tbl_data),
      .next_free   (next_free),
      .swap        (accept),
      .discard     (next_discard_pulse),
      .frozen      (frozen),
      .columns     (columns),
      .constant    (constant),
      .tag_rd_group(tag_rd_group),
      .tag_rd_data (tag_rd_data)
  );

  // ===========================================================================
  // Channel load
  // ===========================================================================
  wire                  ch_wr_valid;
  wire [     ROW_W-1:0] ch_wr_row;
  wire [ROW_DATA_W-1:0] ch_wr_data;
  wire                  load_done;
  wire                  load_finished;
  reg                   load_finished_reg;
  wire                  load_all_zero;
  wire                  load_error;
  wire                  load_quiet;

  tmg_bp_load u_load (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (accept || restart),
      .active              (state_reg == STATE_LOAD),
      .slot                (slot_reg),
      .log2n               (log2n_reg),
      .k                   (k_reg),
      .e                   (e_reg),
      .shift               (shift_reg),
      .attempt             (attempt_reg),
      .seed                (seed_reg),
      .amp                 (amp_reg),
      .ld_req_valid        (ld_req_valid),
      .ld_req_ready        (ld_req_ready),
      .ld_req_slot         (ld_req_slot),
      .ld_req_row          (ld_req_row),
      .ld_rsp_valid        (ld_rsp_valid),
      .ld_rsp_data         (ld_rsp_data),
      .ld_rsp_uncorrectable(ld_rsp_uncorrectable),
      .ch_wr_valid         (ch_wr_valid),
      .ch_wr_row           (ch_wr_row),
      .ch_wr_data          (ch_wr_data),
      .done                (load_finished),
      .all_zero            (load_all_zero),
      .uncorrectable       (load_error),
      .quiet               (load_quiet)
  );

  // The load ends once per attempt, so its level is taken as a one-cycle event
  always @(posedge clk) begin
    if (!rst_n) begin
      load_finished_reg <= 1'b0;
    end else begin
      load_finished_reg <= load_finished;
    end
  end

  assign load_done = load_finished && !load_finished_reg;

  // ===========================================================================
  // Message core
  // ===========================================================================
  // The core takes the job's mask from the checker, where it is held in a
  // register from the second cycle of the job, well before the core starts.
  wire [NMAX_DEC-1:0] core_frozen;
  reg                 core_start_reg;
  reg                 core_stop_reg;
  wire                iter_valid;
  wire [NMAX_DEC-1:0] iter_u;
  wire [NMAX_DEC-1:0] iter_x;

  tmg_bp_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_pulse(core_start_reg),
      .stop_pulse (core_stop_reg),
      .log2n      (log2n_reg),
      .scale      (scale_reg),
      .frozen     (core_frozen),
      .ch_wr_valid(ch_wr_valid),
      .ch_wr_row  (ch_wr_row),
      .ch_wr_data (ch_wr_data),
      .iter_valid (iter_valid),
      .iter_u     (iter_u),
      .iter_x     (iter_x),
      .busy       (core_busy)
  );

  // ===========================================================================
  // Checks and termination
  // ===========================================================================
  wire                  running;
  wire                  check_busy;
  wire                  check_valid;
  wire [    ITER_W-1:0] check_iter;
  wire                  check_g_pass;
  wire [  RNTI_MAX-1:0] check_crc_pass;
  wire [BP_FLIPS_W-1:0] check_flips;
  wire                  check_repeat;
  wire [  INFO_MAX-1:0] check_bits;
  wire [ BP_ITER_W-1:0] traced;
  wire                  decide;
  wire [BP_CLASS_W-1:0] decide_class;
  wire [           1:0] decide_rnti_idx;
  wire [BP_FLIPS_W-1:0] fewest;

  tmg_bp_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start_reg),
      .enable      (running),
      .flush       (state_reg != STATE_RUN),
      .log2n       (log2n_reg),
      .k           (k_reg),
      .frozen      (frozen),
      .columns     (columns),
      .constant    (constant),
      .scrambled   (scrambled_reg),
      .rnti_cnt    (rnti_count_reg),
      .rnti        (rnti_reg),
      .iter_valid  (iter_valid),
      .iter_u      (iter_u),
      .iter_x      (iter_x),
      .busy        (check_busy),
      .out_valid   (check_valid),
      .out_iter    (check_iter),
      .out_g_pass  (check_g_pass),
      .out_crc_pass(check_crc_pass),
      .out_flips   (check_flips),
      .out_repeat  (check_repeat),
      .decided_u   (trace_u),
      .decided_x   (trace_x),
      .bits        (check_bits),
      .held_frozen (core_frozen)
  );

  tmg_bp_term u_term (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_reg),
      .enable         (running),
      .term           (term_reg),
      .iter_cap       (iter_cap_reg),
      .stable_limit   (stable_reg),
      .osc_limit      (osc_reg),
      .noprog_limit   (noprog_reg),
      .in_valid       (check_valid),
      .in_iter        (check_iter),
      .in_g_pass      (check_g_pass),
      .in_crc_pass    (check_crc_pass),
      .in_flips       (check_flips),
      .in_repeat      (check_repeat),
      .trace_valid    (trace_valid),
      .trace_iter     (trace_iter),
      .trace_flips    (trace_flips),
      .trace_g_pass   (trace_g_pass),
      .trace_crc_pass (trace_crc_pass),
      .traced         (traced),
      .decide         (decide),
      .decide_class   (decide_class),
      .decide_rnti_idx(decide_rnti_idx),
      .fewest         (fewest)
  );

  // ===========================================================================
  // Final check of a resolved pass
  // ===========================================================================
  wire             final_idle;
  wire             final_done;
  wire             final_found;
  wire [A_MAX-1:0] final_payload;
  wire             aborting;

  tmg_bp_final u_final (
      .clk(clk),
      .rst_n(rst_n),
      .go((state_reg == STATE_RUN) && decide && (decide_class == BPC_RESOLVED) && !aborting),
      .abandon(aborting),
      .k(k_reg),
      .scrambled(scrambled_reg),
      .rnti(rnti_reg),
      .rnti_index(decide_rnti_idx),
      .bits(check_bits),
      .tag_rd_group(tag_rd_group),
      .tag_rd_data(tag_rd_data),
      .idle(final_idle),
      .done(final_done),
      .found(final_found),
      .payload(final_payload)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  reg  [WDOG_W-1:0] wdog_count_reg;
  wire              watched;
  wire              expired;

  assign watched = (state_reg == STATE_LOAD) || (state_reg == STATE_RUN);
  assign expired = watched && (wdog_count_reg == wdog_limit_reg);

  always @(posedge clk) begin
    if (!rst_n || accept || restart) begin
      wdog_count_reg <= {WDOG_W{1'b0}};
    end else if (watched && !expired) begin
      wdog_count_reg <= wdog_count_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Gate of another attempt
  // ===========================================================================
  reg  gate_class;
  wire gate_open;

  always @(*) begin
    case (decide_class)
      BPC_CONVERGED:   gate_class = gate_conv_reg;
      BPC_OSCILLATION: gate_class = gate_osc_reg;
      BPC_UNCONVERGED: gate_class = (fewest <= gate_flips_reg);
      default:         gate_class = 1'b0;
    endcase
  end

  assign gate_open = (attempt_reg < list_reg) && gate_class;

  // ===========================================================================
  // Job sequence
  // ===========================================================================
  // An abort ends the job first, then the job's own outcome, then the
  // watchdog, so a pass that decided in time is never reported as expired.
  // An abort also replaces an outcome that waits in the drain.
  reg  [           7:0] status_reg;
  reg                   found_reg;
  reg  [           1:0] rnti_index_reg;
  reg  [BP_CLASS_W-1:0] class_reg;
  reg  [ BP_ITER_W-1:0] iters_reg;
  reg  [     A_MAX-1:0] payload_reg;
  reg                   internal_err_reg;
  reg                   wdog_pulse_reg;
  reg  [           7:0] end_status;
  reg  [BP_CLASS_W-1:0] end_class;
  reg                   end_now;
  reg                   expire_now;
  wire                  first_attempt;
  wire                  run_ends;
  wire                  run_retries;
  wire                  final_retries;
  wire                  quiet;

  assign aborting = abort_pulse && (state_reg != STATE_IDLE) && (state_reg != STATE_RESULT);
  assign first_attempt = (attempt_reg == {BP_LIST_W{1'b0}});
  assign run_ends = decide && (decide_class != BPC_RESOLVED) && !gate_open;
  assign run_retries = decide && (decide_class != BPC_RESOLVED) && gate_open;
  // A final-check mismatch reports a converged miss, so the converged rule
  // also decides whether it takes another attempt.
  assign final_retries = final_done && !final_found && gate_conv_reg && (attempt_reg < list_reg);
  assign running = (state_reg == STATE_RUN) && !aborting && !expired;
  assign quiet = load_quiet && final_idle && !core_busy && !core_stop_reg && !check_busy;
  assign restart = (state_reg == STATE_NEXT) && quiet && !aborting;

  always @(*) begin
    end_now    = 1'b0;
    expire_now = 1'b0;
    end_status = ST_NOT_FOUND;
    end_class  = BPC_NOT_RUN;
    if (aborting) begin
      end_now    = 1'b1;
      end_status = ST_ABORTED;
    end else if ((state_reg == STATE_LOAD) && load_error && load_quiet) begin
      end_now    = 1'b1;
      end_status = ST_ERR_ECC;
    end else if ((state_reg == STATE_LOAD) && load_done && load_all_zero && first_attempt) begin
      end_now = 1'b1;
    end else if ((state_reg == STATE_RUN) && run_ends) begin
      end_now   = 1'b1;
      end_class = decide_class;
    end else if (expired && !((state_reg == STATE_RUN) && decide)) begin
      end_now    = 1'b1;
      expire_now = 1'b1;
      end_class  = BPC_WATCHDOG;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      start_reg        <= 1'b0;
      core_start_reg   <= 1'b0;
      core_stop_reg    <= 1'b0;
      internal_err_reg <= 1'b0;
      wdog_pulse_reg   <= 1'b0;
    end else begin
      start_reg        <= accept || restart;
      core_start_reg   <= (state_reg == STATE_LOAD) && load_done && !end_now;
      core_stop_reg    <= (state_reg == STATE_RUN) && (end_now || decide);
      internal_err_reg <= (state_reg == STATE_FINAL) && final_done && !final_found && !aborting;
      wdog_pulse_reg   <= expire_now;
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          if (end_now) begin
            state_reg <= STATE_DRAIN;
          end else if (load_done) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (end_now) begin
            state_reg <= STATE_DRAIN;
          end else if (run_retries) begin
            state_reg <= STATE_NEXT;
          end else if (decide) begin
            state_reg <= STATE_FINAL;
          end
        end
        STATE_FINAL: begin
          if (aborting) begin
            state_reg <= STATE_DRAIN;
          end else if (final_retries) begin
            state_reg <= STATE_NEXT;
          end else if (final_done) begin
            state_reg <= STATE_DRAIN;
          end
        end
        STATE_NEXT: begin
          if (aborting) begin
            state_reg <= STATE_DRAIN;
          end else if (restart) begin
            state_reg <= STATE_LOAD;
          end
        end
        STATE_DRAIN: begin
          if (quiet && !aborting) begin
            state_reg <= STATE_RESULT;
          end
        end
        STATE_RESULT: begin
          if (res_ready) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // A final-check mismatch turns the pass into a converged miss
  always @(posedge clk) begin
    if (accept) begin
      status_reg     <= ST_NOT_FOUND;
      found_reg      <= 1'b0;
      rnti_index_reg <= 2'd0;
      class_reg      <= BPC_NOT_RUN;
      payload_reg    <= {A_MAX{1'b0}};
    end else if (end_now) begin
      status_reg     <= end_status;
      class_reg      <= end_class;
      found_reg      <= 1'b0;
      rnti_index_reg <= 2'd0;
      payload_reg    <= {A_MAX{1'b0}};
    end else if ((state_reg == STATE_FINAL) && final_done) begin
      status_reg     <= final_found ? ST_OK : ST_NOT_FOUND;
      found_reg      <= final_found;
      rnti_index_reg <= final_found ? decide_rnti_idx : 2'd0;
      class_reg      <= final_found ? BPC_RESOLVED : BPC_CONVERGED;
      payload_reg    <= final_payload;
    end
    if ((state_reg == STATE_DRAIN) && quiet && !aborting) begin
      iters_reg <= traced;
    end
  end

  assign busy               = (state_reg != STATE_IDLE) || core_busy;
  assign res_valid          = (state_reg == STATE_RESULT);
  assign res_status         = status_reg;
  assign res_found          = found_reg;
  assign res_rnti_idx       = rnti_index_reg;
  assign res_iters          = iters_reg;
  assign res_class          = class_reg;
  assign res_payload        = {{(PAYLOAD_W - A_MAX) {1'b0}}, payload_reg};
  assign internal_err_pulse = internal_err_reg;
  assign wdog_pulse         = wdog_pulse_reg;
  assign res_extra          = attempt_reg;
  assign trace_attempt      = attempt_reg;

endmodule

`default_nettype wire
