// ---------------------------------------------------------------------------
// tmg_cmd_chk.sv : handshake and record-order assertions
// ---------------------------------------------------------------------------
`include "tmg_chk.svh"

module tmg_cmd_chk #(
    parameter int ADDR_W   = 40,
    parameter int BYTES_W  = 14,
    parameter int JOB_W    = 272,
    parameter int RESULT_W = 209,
    parameter int HP_DEPTH = 16,
    parameter int NP_DEPTH = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] desc_rd_req_valid,
    input logic [          1:0] desc_rd_req_ready,
    input logic [ 2*ADDR_W-1:0] desc_rd_req_addr,
    input logic [2*BYTES_W-1:0] desc_rd_req_bytes,
    input logic [          1:0] desc_rd_rsp_valid,
    input logic [          1:0] desc_rd_rsp_ready,
    input logic [        255:0] desc_rd_rsp_data,
    input logic [          1:0] desc_rd_rsp_last,
    input logic [          3:0] desc_rd_rsp_err,
    input logic                 rec_wr_req_valid,
    input logic                 rec_wr_req_ready,
    input logic [   ADDR_W-1:0] rec_wr_req_addr,
    input logic [          4:0] rec_wr_req_beats,
    input logic                 rec_wr_dat_valid,
    input logic                 rec_wr_dat_ready,
    input logic [        127:0] rec_wr_dat_data,
    input logic [         15:0] rec_wr_dat_strb,
    input logic                 rec_wr_dat_last,
    input logic                 rec_wr_rsp_valid,
    input logic [          1:0] rec_wr_rsp_err,
    input logic                 job_valid,
    input logic                 job_ready,
    input logic [    JOB_W-1:0] job_data,
    input logic                 res_valid,
    input logic                 res_ready,
    input logic [ RESULT_W-1:0] res_data,
    input logic                 hp_drained,
    input logic                 np_drained,
    input logic                 abort_hp,
    input logic                 abort_np,
    input logic [          1:0] fetch_req_take,
    input logic [          1:0] fetch_last_take
);

  `TMG_CHK_ARMED(clk, rst_n)

  localparam int J_RING_LSB = 0;
  localparam int J_ROB_LSB = 1;
  localparam int Q_RING_LSB = 0;
  localparam int Q_ROB_LSB = 1;

  // The coverage simulator settles the model at time 0 with random inputs and
  // a clock edge, before the testbench drives reset, so every check is off at
  // time 0.

  // ===========================================================================
  // Stream handshakes
  // ===========================================================================
  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    a_desc_req_hold :
    assert property (@(posedge clk) disable iff (!chk_armed) 
        rst_n && desc_rd_req_valid[ring] && !desc_rd_req_ready[ring] |=> desc_rd_req_valid[ring] &&
        $stable(
        desc_rd_req_addr[ring*ADDR_W+:ADDR_W]
    ) && $stable(
        desc_rd_req_bytes[ring*BYTES_W+:BYTES_W]
    ));

    // Scan reads of the high-priority ring take words 0 to 7 only
    a_desc_req_size :
    assert property (@(posedge clk) disable iff (!chk_armed) 
        rst_n && desc_rd_req_valid[ring] |-> (desc_rd_req_bytes[ring*BYTES_W+:BYTES_W] == BYTES_W'(64) ||
        (ring == 0 && desc_rd_req_bytes[ring*BYTES_W+:BYTES_W] == BYTES_W'(32))) &&
        desc_rd_req_addr[ring*ADDR_W+:6] == 6'd0);

    a_desc_rsp_hold :
    assert property (@(posedge clk) disable iff (!chk_armed) 
        rst_n && desc_rd_rsp_valid[ring] && !desc_rd_rsp_ready[ring] |=> desc_rd_rsp_valid[ring] &&
        $stable(
        desc_rd_rsp_data[ring*128+:128]
    ) && $stable(
        desc_rd_rsp_last[ring]
    ) && $stable(
        desc_rd_rsp_err[ring*2+:2]
    ));
  end

  a_rec_req_hold :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_req_valid && !rec_wr_req_ready |=> rec_wr_req_valid && $stable(
      rec_wr_req_addr
  ) && $stable(
      rec_wr_req_beats
  ));

  a_rec_dat_hold :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_dat_valid && !rec_wr_dat_ready |=> rec_wr_dat_valid && $stable(
      rec_wr_dat_data
  ) && $stable(
      rec_wr_dat_strb
  ) && $stable(
      rec_wr_dat_last
  ));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && job_valid && !job_ready |=> job_valid && $stable(
      job_data
  ));

  a_res_hold :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));

  // ===========================================================================
  // Jobs at the scheduler
  // ===========================================================================
  // One result per job, for an entry that was given out and not yet answered
  logic [1:0][15:0] given_reg;
  logic             job_take;
  logic             res_take;
  logic             job_ring;
  logic [3:0]       job_entry;
  logic             res_ring;
  logic [3:0]       res_entry;

  assign job_take  = job_valid && job_ready;
  assign res_take  = res_valid && res_ready;
  assign job_ring  = job_data[J_RING_LSB];
  assign job_entry = job_data[J_ROB_LSB+:4];
  assign res_ring  = res_data[Q_RING_LSB];
  assign res_entry = res_data[Q_ROB_LSB+:4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_reg <= '0;
    end else begin
      if (res_take) begin
        given_reg[res_ring][res_entry] <= 1'b0;
      end
      if (job_take) begin
        given_reg[job_ring][job_entry] <= 1'b1;
      end
    end
  end

  a_job_entry_free :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && job_take |-> !given_reg[job_ring][job_entry] || (res_take && res_ring == job_ring &&
      res_entry == job_entry));

  a_job_entry_range :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && job_valid |-> job_entry < (job_ring ? NP_DEPTH : HP_DEPTH));

  a_result_for_job :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && res_take |-> given_reg[res_ring][res_entry]);

  // ===========================================================================
  // Record writes
  // ===========================================================================
  // A record is a two-beat body with the old phase, then after the body's
  // response a one-beat rewrite of word 0 with the new phase.
  logic              body_open_reg;
  logic              phase_due_reg;
  logic              phase_open_reg;
  logic [ 1:0]       beats_left_reg;
  logic [63:0]       body_low_reg;
  logic [ 1:0][15:0] accepted_reg;
  logic [ 1:0][15:0] records_reg;
  logic [ 1:0][ 4:0] reads_open_reg;
  logic              req_take;
  logic              dat_take;
  logic              body_rsp_ok;
  logic              phase_rsp_ok;
  logic              record_ring;
  logic [15:0]       record_seq;

  assign req_take     = rec_wr_req_valid && rec_wr_req_ready;
  assign dat_take     = rec_wr_dat_valid && rec_wr_dat_ready;
  assign body_rsp_ok  = rec_wr_rsp_valid && body_open_reg && !rec_wr_rsp_err[1];
  assign phase_rsp_ok = rec_wr_rsp_valid && phase_open_reg && !rec_wr_rsp_err[1];
  assign record_ring  = body_low_reg[1];
  assign record_seq   = body_low_reg[47:32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      body_open_reg  <= 1'b0;
      phase_due_reg  <= 1'b0;
      phase_open_reg <= 1'b0;
      beats_left_reg <= 2'd0;
      accepted_reg   <= '0;
      records_reg    <= '0;
      reads_open_reg <= '0;
    end else begin
      if (req_take) begin
        beats_left_reg <= rec_wr_req_beats[1:0];
        body_open_reg  <= (rec_wr_req_beats == 5'd2);
        phase_open_reg <= (rec_wr_req_beats == 5'd1);
        if (rec_wr_req_beats == 5'd1) begin
          phase_due_reg <= 1'b0;
        end
      end else if (dat_take) begin
        beats_left_reg <= beats_left_reg - 1'b1;
      end
      if (rec_wr_rsp_valid) begin
        body_open_reg  <= 1'b0;
        phase_open_reg <= 1'b0;
      end
      if (body_rsp_ok) begin
        phase_due_reg <= 1'b1;
      end
      if (phase_rsp_ok) begin
        records_reg[record_ring] <= records_reg[record_ring] + 1'b1;
      end
      for (int ring = 0; ring < 2; ring++) begin
        // Descriptor fetches only; scan reads of the high-priority ring
        // are checked by the scan's own checker
        if (fetch_last_take[ring]) begin
          accepted_reg[ring] <= accepted_reg[ring] + 1'b1;
        end
        reads_open_reg[ring] <= reads_open_reg[ring] + 5'(fetch_req_take[ring]) -
            5'(fetch_last_take[ring]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take && body_open_reg && beats_left_reg == 2'd2) begin
      body_low_reg <= rec_wr_dat_data[63:0];
    end
  end

  a_request_beats :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_req_valid |-> rec_wr_req_beats == 5'd1 || rec_wr_req_beats == 5'd2);

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_req_valid |-> rec_wr_req_addr[4:0] == 5'd0);

  a_body_when_idle :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_req_valid && rec_wr_req_beats == 5'd2 |->
      !body_open_reg && !phase_due_reg && !phase_open_reg);

  a_phase_after_body_response :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_req_valid && rec_wr_req_beats == 5'd1 |-> phase_due_reg && !body_open_reg);

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_dat_valid |-> beats_left_reg != 2'd0 && !req_take);

  a_data_last :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_dat_valid |-> rec_wr_dat_last == (beats_left_reg == 2'd1));

  a_body_strobes :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_dat_valid && body_open_reg |-> rec_wr_dat_strb == 16'hFFFF);

  a_phase_word :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_dat_valid && phase_open_reg |-> rec_wr_dat_strb == 16'h000F &&
      rec_wr_dat_data[127:32] == '0 && rec_wr_dat_data[31:1] == body_low_reg[31:1] &&
      rec_wr_dat_data[0] != body_low_reg[0]);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && rec_wr_rsp_valid |-> (body_open_reg || phase_open_reg) && beats_left_reg == 2'd0);

  // ===========================================================================
  // Completion order
  // ===========================================================================
  // Each ring's records carry consecutive sequence numbers, and no record is
  // written for a descriptor that was not accepted.
  a_ring_order :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && phase_rsp_ok |-> record_seq == records_reg[record_ring]);

  a_record_accepted :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && phase_rsp_ok |-> records_reg[record_ring] != accepted_reg[record_ring]);

  // Each record carries the tag of the descriptor that it reports, or 0 when
  // the fetch of that descriptor returned a read error. Descriptors are
  // fetched in ring order, so the n-th fetch of a ring is its n-th record.
  localparam int TAGS = 64;

  logic [ 1:0]                 first_beat_reg;
  logic [ 1:0][    15:0]       read_tag_reg;
  logic [ 1:0]                 read_err_reg;
  logic [ 1:0][TAGS-1:0][15:0] fetched_tag_reg;
  logic [ 1:0][    15:0]       beat_tag;
  logic [ 1:0]                 beat_err;
  logic [15:0]                 record_tag;
  logic [15:0]                 expected_tag;

  assign record_tag   = body_low_reg[31:16];
  assign expected_tag = fetched_tag_reg[record_ring][records_reg[record_ring][5:0]];

  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      beat_tag[ring] = first_beat_reg[ring] ? desc_rd_rsp_data[ring*128+16+:16] : read_tag_reg[ring];
      beat_err[ring] = desc_rd_rsp_err[ring*2+1] || (!first_beat_reg[ring] && read_err_reg[ring]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat_reg <= '1;
      read_err_reg   <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (desc_rd_rsp_valid[ring] && desc_rd_rsp_ready[ring]) begin
          first_beat_reg[ring] <= desc_rd_rsp_last[ring];
          read_tag_reg[ring]   <= beat_tag[ring];
          read_err_reg[ring]   <= beat_err[ring];
        end
      end
    end
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && fetch_last_take[ring]) begin
        fetched_tag_reg[ring][accepted_reg[ring][5:0]] <= beat_err[ring] ? 16'd0 : beat_tag[ring];
      end
    end
  end

  a_record_tag :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      rst_n && phase_rsp_ok |-> record_tag == expected_tag)
  else $error("record tag %h, descriptor tag %h", $sampled(record_tag), $sampled(expected_tag));

  a_tags_kept :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      !rst_n || (accepted_reg[0] - records_reg[0] < 16'(TAGS) &&
                 accepted_reg[1] - records_reg[1] < 16'(TAGS)));

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!chk_armed) 
      !rst_n || reads_open_reg[0] <= 5'(HP_DEPTH) && reads_open_reg[1] <= 5'(NP_DEPTH));

  // ===========================================================================
  // Drain
  // ===========================================================================
  a_hp_drained_empty :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && $rose(
      hp_drained
  ) |-> given_reg[0] == '0 && reads_open_reg[0] == '0 && records_reg[0] == accepted_reg[0]);

  a_np_drained_empty :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && $rose(
      np_drained
  ) |-> given_reg[1] == '0 && reads_open_reg[1] == '0 && records_reg[1] == accepted_reg[1]);

  a_hp_abort_fetch_stops :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && abort_hp && $past(
      abort_hp
  ) && !$past(
      desc_rd_req_valid[0]
  ) |-> !desc_rd_req_valid[0]);

  a_np_abort_fetch_stops :
  assert property (@(posedge clk) disable iff (!chk_armed) rst_n && abort_np && $past(
      abort_np
  ) && !$past(
      desc_rd_req_valid[1]
  ) |-> !desc_rd_req_valid[1]);

endmodule
