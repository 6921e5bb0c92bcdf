// ---------------------------------------------------------------------------
// cmd_order.sv : completion-order proof harness of the command processor
// ---------------------------------------------------------------------------
module cmd_order #(
    parameter int DEPTH     = 2,
    parameter int RING_SIZE = 4,
    parameter int CQ_SIZE   = 4,
    parameter int GROUPS    = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [  9:0]                            hp_pi,
    input logic [  9:0]                            np_pi,
    input logic [  9:0]                            cq_ci,
    input logic                                    hp_enable,
    input logic                                    np_enable,
    input logic                                    hp_abort_pulse,
    input logic                                    np_abort_pulse,
    input logic [  1:0]                            desc_rd_req_ready,
    input logic [  1:0]                            desc_rd_rsp_valid,
    input logic [  3:0]                            desc_rd_rsp_err,
    input logic [  1:0][RING_SIZE-1:0][3:0][127:0] ring_contents,
    input logic                                    rec_wr_req_ready,
    input logic                                    rec_wr_dat_ready,
    input logic                                    rec_wr_rsp_valid,
    input logic [  1:0]                            rec_wr_rsp_err,
    input logic                                    job_ready,
    input logic                                    uci_ready,
    input logic                                    res_valid,
    input logic [214:0]                            res_data
);

  localparam int INDEX_W = $clog2(RING_SIZE);
  localparam int READS = 8;

  logic [  1:0] desc_rd_req_valid;
  logic [ 79:0] desc_rd_req_addr;
  logic [ 27:0] desc_rd_req_bytes;
  logic [  1:0] desc_rd_rsp_ready;
  logic [255:0] desc_rd_rsp_data;
  logic [  1:0] desc_rd_rsp_last;
  logic         rec_wr_req_valid;
  logic [ 39:0] rec_wr_req_addr;
  logic [  4:0] rec_wr_req_beats;
  logic         rec_wr_dat_valid;
  logic [127:0] rec_wr_dat_data;
  logic [ 15:0] rec_wr_dat_strb;
  logic         rec_wr_dat_last;
  logic         job_valid;
  logic [274:0] job_data;
  logic         res_ready;

  tmg_cmd #(
      .HP_ROB_DEPTH (DEPTH),
      .NP_ROB_DEPTH (DEPTH),
      .OCC_ENTRIES  (GROUPS),
      .CACHE_ENTRIES(GROUPS),
      .SCAN_READS   (2)
  ) u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hp_base                 (40'd0),
      .np_base                 (40'h1000),
      .cq_base                 (40'h2000),
      .hp_size                 (11'(RING_SIZE)),
      .np_size                 (11'(RING_SIZE)),
      .cq_size                 (11'(CQ_SIZE)),
      .hp_pi                   (hp_pi),
      .np_pi                   (np_pi),
      .cq_ci                   (cq_ci),
      .hp_enable               (hp_enable),
      .np_enable               (np_enable),
      .hp_run                  (hp_enable),
      .np_run                  (np_enable),
      .hp_setup_ahead          (1'b0),
      .hp_abort_pulse          (hp_abort_pulse),
      .np_abort_pulse          (np_abort_pulse),
      .hp_setup_pulse          (1'b0),
      .np_setup_pulse          (1'b0),
      .cq_setup_pulse          (1'b0),
      .hp_ci                   (),
      .np_ci                   (),
      .cq_pi                   (),
      .hp_busy                 (),
      .np_busy                 (),
      .hp_drained              (),
      .np_drained              (),
      .hp_aborting             (),
      .np_aborting             (),
      .halted                  (),
      .fatal                   (),
      .cq_full                 (),
      .event_pulse             (),
      .desc_rd_req_valid       (desc_rd_req_valid),
      .desc_rd_req_ready       (desc_rd_req_ready),
      .desc_rd_req_addr        (desc_rd_req_addr),
      .desc_rd_req_bytes       (desc_rd_req_bytes),
      .desc_rd_stop            (),
      .desc_rd_withdrawn       (4'd0),
      .desc_rd_rsp_valid       (desc_rd_rsp_valid),
      .desc_rd_rsp_ready       (desc_rd_rsp_ready),
      .desc_rd_rsp_data        (desc_rd_rsp_data),
      .desc_rd_rsp_last        (desc_rd_rsp_last),
      .desc_rd_rsp_err         (desc_rd_rsp_err),
      .rec_wr_req_valid        (rec_wr_req_valid),
      .rec_wr_req_ready        (rec_wr_req_ready),
      .rec_wr_req_addr         (rec_wr_req_addr),
      .rec_wr_req_beats        (rec_wr_req_beats),
      .rec_wr_dat_valid        (rec_wr_dat_valid),
      .rec_wr_dat_ready        (rec_wr_dat_ready),
      .rec_wr_dat_data         (rec_wr_dat_data),
      .rec_wr_dat_strb         (rec_wr_dat_strb),
      .rec_wr_dat_last         (rec_wr_dat_last),
      .rec_wr_rsp_valid        (rec_wr_rsp_valid),
      .rec_wr_rsp_err          (rec_wr_rsp_err),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_data                (job_data),
      .uci_ready               (uci_ready),
      .res_valid               (res_valid),
      .res_ready               (res_ready),
      .res_data                (res_data),
      .abort_hp                (),
      .abort_np                (),
      .cache_ecc_valid         (),
      .cache_ecc_uncorrectable (),
      .cache_ecc_entry         (),
      .cache_ecc_syndrome      (),
      .internal_err_pulse      (),
      .cache_inject_arm        (1'b0),
      .inject_double           (1'b0),
      .inject_bit0             (8'd0),
      .inject_bit1             (8'd0),
      .cache_inject_taken_pulse()
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (first)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ===========================================================================
  // Register side
  // ===========================================================================
  always @* begin
    assume (hp_pi < 10'(RING_SIZE));
    assume (np_pi < 10'(RING_SIZE));
    assume (cq_ci < 10'(CQ_SIZE));
  end

  // ===========================================================================
  // Ring memory
  // ===========================================================================
  // Each slot holds one descriptor, chosen freely at the start and kept, so
  // the scan and the fetch of a slot read the same words. Its tag is the
  // slot index plus 1, which ties every record to the slot it reports.
  logic [1:0][RING_SIZE-1:0][3:0][127:0] contents_kept;
  logic [1:0][RING_SIZE-1:0][3:0][127:0] contents;

  always @(posedge clk) begin
    if (first) contents_kept <= ring_contents;
  end

  assign contents = first ? ring_contents : contents_kept;

  always @* begin
    for (int ring = 0; ring < 2; ring++) begin
      for (int slot = 0; slot < RING_SIZE; slot++) begin
        assume (contents[ring][slot][0][31:16] == 16'(slot + 1));
      end
    end
  end

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================
  // Reads of a client return in issue order, with bytes / 16 beats each and
  // an error code only with the last. A beat stays offered until it is
  // taken. The high-priority client carries 64-byte fetches and 32-byte scan
  // reads.
  logic [1:0][READS-1:0][INDEX_W-1:0] read_slot;
  logic [1:0][READS-1:0][        1:0] read_beats;
  logic [1:0][READS-1:0]              read_fetch;
  logic [1:0][      2:0]              read_head;
  logic [1:0][      2:0]              read_tail;
  logic [1:0][      3:0]              reads_open;
  logic [1:0][      1:0]              beat;
  logic [1:0]                         req_take;
  logic [1:0]                         rsp_take;
  logic [1:0]                         rsp_done;
  logic [1:0]                         fetch_done;
  logic [1:0]                         rsp_valid_last;
  logic [1:0]                         rsp_ready_last;
  logic [3:0]                         rsp_err_last;

  always @* begin
    for (int ring = 0; ring < 2; ring++) begin
      req_take[ring] = desc_rd_req_valid[ring] && desc_rd_req_ready[ring];
      rsp_take[ring] = desc_rd_rsp_valid[ring] && desc_rd_rsp_ready[ring];
      desc_rd_rsp_last[ring] = (beat[ring] == read_beats[ring][read_head[ring]]);
      desc_rd_rsp_data[ring*128+:128] = contents[ring][read_slot[ring][read_head[ring]]][beat[ring]];
      rsp_done[ring] = rsp_take[ring] && desc_rd_rsp_last[ring];
      fetch_done[ring] = rsp_done[ring] && read_fetch[ring][read_head[ring]];
      if (reads_open[ring] == 4'(READS)) assume (!desc_rd_req_ready[ring]);
      if (desc_rd_rsp_valid[ring]) assume (reads_open[ring] != 4'd0);
      if (!desc_rd_rsp_last[ring]) assume (desc_rd_rsp_err[ring*2+:2] == 2'd0);
      if (!first && rsp_valid_last[ring] && !rsp_ready_last[ring]) begin
        assume (desc_rd_rsp_valid[ring]);
        assume (desc_rd_rsp_err[ring*2+:2] == rsp_err_last[ring*2+:2]);
      end
    end
  end

  always @(posedge clk) begin
    rsp_valid_last <= desc_rd_rsp_valid;
    rsp_ready_last <= desc_rd_rsp_ready;
    rsp_err_last   <= desc_rd_rsp_err;
    for (int ring = 0; ring < 2; ring++) begin
      if (req_take[ring]) begin
        read_slot[ring][read_tail[ring]]  <= desc_rd_req_addr[ring*40+6+:INDEX_W];
        read_beats[ring][read_tail[ring]] <= 2'(desc_rd_req_bytes[ring*14+4+:3] - 3'd1);
        read_fetch[ring][read_tail[ring]] <= (desc_rd_req_bytes[ring*14+:14] == 14'd64);
      end
      if (!rst_n) begin
        read_head[ring]  <= 3'd0;
        read_tail[ring]  <= 3'd0;
        reads_open[ring] <= 4'd0;
        beat[ring]       <= 2'd0;
      end else begin
        if (req_take[ring]) read_tail[ring] <= read_tail[ring] + 3'd1;
        if (rsp_done[ring]) read_head[ring] <= read_head[ring] + 3'd1;
        reads_open[ring] <= reads_open[ring] + 4'(req_take[ring]) - 4'(rsp_done[ring]);
        if (rsp_done[ring]) beat[ring] <= 2'd0;
        else if (rsp_take[ring]) beat[ring] <= beat[ring] + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Record writes
  // ===========================================================================
  logic [1:0] writes_done;

  always @* begin
    if (rec_wr_rsp_valid) assume (writes_done != 2'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_done <= 2'd0;
    end else begin
      writes_done <= writes_done + 2'(rec_wr_dat_valid && rec_wr_dat_ready && rec_wr_dat_last)
          - 2'(rec_wr_rsp_valid);
    end
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  // A result only for a job that was given and not yet answered
  logic [1:0][15:0] given;
  logic             res_ring;
  logic [3:0]       res_entry;

  assign res_ring  = res_data[0];
  assign res_entry = res_data[4:1];

  always @* begin
    if (res_valid) assume (given[res_ring][res_entry]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      given <= '0;
    end else begin
      if (res_valid && res_ready) given[res_ring][res_entry] <= 1'b0;
      if (job_valid && job_ready) given[job_data[0]][job_data[4:1]] <= 1'b1;
    end
  end

`ifdef COVER_ENV
  // The cover traces are searched with a fast and error-free memory, which
  // shortens the search and leaves each trace valid in the full environment
  always @* begin
    if (!first) begin
      assume (desc_rd_req_ready == 2'b11 && desc_rd_rsp_err == 4'd0);
      for (int ring = 0; ring < 2; ring++) begin
        if (reads_open[ring] != 4'd0) assume (desc_rd_rsp_valid[ring]);
      end
      assume (rec_wr_req_ready && rec_wr_dat_ready && rec_wr_rsp_err == 2'd0);
      if (writes_done != 2'd0) assume (rec_wr_rsp_valid);
      assume (job_ready);
      assume (hp_enable && np_enable && !np_abort_pulse);
    end
  end
`endif

`ifdef COVER_OCC
  // The occasion covers start from an occasion of three candidates of one
  // key at the head of the high-priority ring, all visible, with free RNTIs,
  // and the scheduler answers every job it holds
  logic [127:0] key_mask;

  assign key_mask = {32'hFFFF_FFFF, 32'hC0F8_FFFF, 32'hFFFF_FFFF, {16'd0, 11'h7FF, 1'b0, 4'hF}};

  always @* begin
    if (!first) begin
      assume (hp_pi == 10'd3 && np_pi == 10'd0);
      assume (contents[0][0][0][4] && contents[0][0][0][64+24+:6] == 6'd3);
      for (int slot = 1; slot < 3; slot++) begin
        assume (!contents[0][slot][0][4]);
        assume ((contents[0][slot][0] & key_mask) == (contents[0][0][0] & key_mask));
        assume (contents[0][slot][1][127:64] == contents[0][0][1][127:64]);
        assume (contents[0][slot][2] == contents[0][0][2] && contents[0][slot][3] == contents[0][0][3]);
      end
      if (given != '0) assume (res_valid);
    end
  end
`endif

  // ===========================================================================
  // Completion order
  // ===========================================================================
  // Records are seen at the port: ring, tag and sequence number come from
  // the body's first beat, and a record counts once its phase write is
  // answered. A slot is pending from the end of its fetch to its record.
  logic                              body_open;
  logic                              phase_due;
  logic                              phase_open;
  logic [        1:0]                beats_left;
  logic [      127:0]                body_first;
  logic [       63:0]                body_low;
  logic [        1:0][         15:0] accepted;
  logic [        1:0][         15:0] records;
  logic [        1:0][RING_SIZE-1:0] pending;
  logic [        1:0][RING_SIZE-1:0] fetch_err;
  logic                              phase_rsp_ok;
  logic                              record_ring;
  logic [       15:0]                record_tag;
  logic [       15:0]                record_seq;
  logic [INDEX_W-1:0]                record_slot;

  assign body_low     = body_first[63:0];
  assign phase_rsp_ok = rec_wr_rsp_valid && phase_open && !rec_wr_rsp_err[1];
  assign record_ring  = body_low[1];
  assign record_tag   = body_low[31:16];
  assign record_seq   = body_low[47:32];
  assign record_slot  = INDEX_W'(record_seq % 16'(RING_SIZE));

  always @(posedge clk) begin
    if (!rst_n) begin
      body_open  <= 1'b0;
      phase_due  <= 1'b0;
      phase_open <= 1'b0;
      beats_left <= 2'd0;
      accepted   <= '0;
      records    <= '0;
      pending    <= '0;
    end else begin
      if (rec_wr_req_valid && rec_wr_req_ready) begin
        beats_left <= rec_wr_req_beats[1:0];
        body_open  <= (rec_wr_req_beats == 5'd2);
        phase_open <= (rec_wr_req_beats == 5'd1);
        if (rec_wr_req_beats == 5'd1) phase_due <= 1'b0;
      end else if (rec_wr_dat_valid && rec_wr_dat_ready) begin
        beats_left <= beats_left - 2'd1;
      end
      if (rec_wr_rsp_valid) begin
        body_open  <= 1'b0;
        phase_open <= 1'b0;
        if (body_open && !rec_wr_rsp_err[1]) phase_due <= 1'b1;
      end
      if (phase_rsp_ok) begin
        records[record_ring] <= records[record_ring] + 16'd1;
        pending[record_ring][record_slot] <= 1'b0;
      end
      for (int ring = 0; ring < 2; ring++) begin
        if (fetch_done[ring]) begin
          accepted[ring] <= accepted[ring] + 16'd1;
          pending[ring][read_slot[ring][read_head[ring]]] <= 1'b1;
          fetch_err[ring][read_slot[ring][read_head[ring]]] <= desc_rd_rsp_err[ring*2+1];
        end
      end
    end
    if (rec_wr_dat_valid && rec_wr_dat_ready && body_open && beats_left == 2'd2) begin
      body_first <= rec_wr_dat_data;
    end
  end

  // Each ring's records carry consecutive sequence numbers from 0, one per
  // accepted descriptor, each for a slot that was fetched and not yet
  // reported, with that slot's tag or none after a read error. The phase
  // write follows the body's response.
  always @(posedge clk) begin
    if (rst_n && !first) begin
      if (phase_rsp_ok) begin
        assert (record_seq == records[record_ring]);
        assert (records[record_ring] != accepted[record_ring]);
        assert (pending[record_ring][record_slot]);
        assert (record_tag == (fetch_err[record_ring][record_slot] ? 16'd0 : 16'(record_slot + 1)));
      end
      if (rec_wr_req_valid && rec_wr_req_beats == 5'd1) begin
        assert (phase_due && !body_open);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Scan events are taken from the scan itself: a candidate that joins no
  // group because the union would pass four RNTIs starts a second group of
  // its key (split)
  logic       record_follower;
  logic       record_retried;
  logic [7:0] record_status;
  logic       split_seen;
  logic       follower_seen;
  logic       abort_seen;

  assign record_follower = body_first[3];
  assign record_status   = body_first[15:8];
  assign record_retried  = body_first[64+13];

  always @(posedge clk) begin
    if (!rst_n) begin
      split_seen    <= 1'b0;
      follower_seen <= 1'b0;
      abort_seen    <= 1'b0;
    end else begin
      if (u_cmd.u_scan.match_write && u_cmd.u_scan.eligible_reg && u_cmd.u_scan.any_reg &&
          !u_cmd.u_scan.fits_reg)
        split_seen <= 1'b1;
      if (u_cmd.u_scan.match_write && u_cmd.u_scan.joins_group) follower_seen <= 1'b1;
      if (hp_abort_pulse) abort_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first) begin
      c_first_hp : cover (phase_rsp_ok && record_ring == 1'b0 && records[0] == 16'd0);
`ifndef COVER_OCC
      c_first_np : cover (phase_rsp_ok && record_ring == 1'b1 && records[1] == 16'd0);
`endif
`ifdef COVER_OCC
      c_follower : cover (phase_rsp_ok && record_follower);
      c_split : cover (phase_rsp_ok && record_ring == 1'b0 && split_seen && records[0] >= 16'd2);
      c_abort_follower : cover (phase_rsp_ok && record_follower && abort_seen);
      c_abort_aborted :
      cover (phase_rsp_ok && follower_seen && abort_seen && record_status == 8'h40);
      c_retry : cover (phase_rsp_ok && record_follower && record_retried);
`endif
    end
  end

endmodule
