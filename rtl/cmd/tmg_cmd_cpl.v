// ---------------------------------------------------------------------------
// tmg_cmd_cpl.v : completion record writer with phase bits
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_cpl (
    clk,
    rst_n,
    cq_base,
    cq_size,
    cq_ci,
    cq_setup_pulse,
    cq_pi,
    cq_full,
    halted,
    record_pulse,
    fatal_pulse,
    head_valid,
    head_seq,
    head_tag,
    head_status,
    head_use_result,
    head_result,
    retire,
    rec_wr_req_valid,
    rec_wr_req_ready,
    rec_wr_req_addr,
    rec_wr_req_beats,
    rec_wr_dat_valid,
    rec_wr_dat_ready,
    rec_wr_dat_data,
    rec_wr_dat_strb,
    rec_wr_dat_last,
    rec_wr_rsp_valid,
    rec_wr_rsp_err
);

  `include "tmg_defs.vh"

  localparam integer RESULT_DATA_W = RESULT_W - Q_STATUS_LSB;
  localparam integer RECORD_W = REC_BYTES * 8;

  // Result fields, relative to the stored result
  localparam integer RS_FOUND = Q_FOUND_LSB - Q_STATUS_LSB;
  localparam integer RS_FOLLOWER = Q_FOLLOWER_LSB - Q_STATUS_LSB;
  localparam integer RS_RNTI_IDX = Q_RNTI_IDX_LSB - Q_STATUS_LSB;
  localparam integer RS_RNTI = Q_RNTI_LSB - Q_STATUS_LSB;
  localparam integer RS_ENGINE = Q_ENGINE_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_ITERS = Q_BP_ITERS_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_CLASS = Q_BP_CLASS_LSB - Q_STATUS_LSB;
  localparam integer RS_RETRIED = Q_RETRIED_LSB - Q_STATUS_LSB;
  localparam integer RS_METRIC = Q_METRIC_LSB - Q_STATUS_LSB;
  localparam integer RS_LEADER = Q_LEADER_LSB - Q_STATUS_LSB;
  localparam integer RS_PAYLOAD = Q_PAYLOAD_LSB - Q_STATUS_LSB;
  localparam integer RS_BP_EXTRA = Q_BP_EXTRA_LSB - Q_STATUS_LSB;
  localparam integer RS_Q_SHIFT = Q_Q_SHIFT_LSB - Q_STATUS_LSB;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_BUILD = 4'd1;
  localparam [3:0] STATE_BODY_REQ = 4'd2;
  localparam [3:0] STATE_BODY_LOW = 4'd3;
  localparam [3:0] STATE_BODY_HIGH = 4'd4;
  localparam [3:0] STATE_BODY_RSP = 4'd5;
  localparam [3:0] STATE_PHASE_REQ = 4'd6;
  localparam [3:0] STATE_PHASE_BEAT = 4'd7;
  localparam [3:0] STATE_PHASE_RSP = 4'd8;
  localparam [3:0] STATE_HALT = 4'd9;

  input wire clk;
  input wire rst_n;

  // Completion ring
  input wire [ADDR_W-1:0] cq_base;
  input wire [RING_SIZE_W-1:0] cq_size;
  input wire [RING_IDX_W-1:0] cq_ci;
  input wire cq_setup_pulse;
  output wire [RING_IDX_W-1:0] cq_pi;
  output wire cq_full;
  output wire halted;
  output wire record_pulse;
  output wire fatal_pulse;

  // Heads of both reorder buffers, high priority in lane 0
  input wire [1:0] head_valid;
  input wire [2*SEQ_W-1:0] head_seq;
  input wire [2*TAG_W-1:0] head_tag;
  input wire [2*R_STATUS_W-1:0] head_status;
  input wire [1:0] head_use_result;
  input wire [2*RESULT_DATA_W-1:0] head_result;
  output wire [1:0] retire;

  // DMA record write client
  output wire rec_wr_req_valid;
  input wire rec_wr_req_ready;
  output wire [ADDR_W-1:0] rec_wr_req_addr;
  output wire [4:0] rec_wr_req_beats;
  output wire rec_wr_dat_valid;
  input wire rec_wr_dat_ready;
  output wire [AXI_DATA_W-1:0] rec_wr_dat_data;
  output wire [AXI_STRB_W-1:0] rec_wr_dat_strb;
  output wire rec_wr_dat_last;
  input wire rec_wr_rsp_valid;
  input wire [1:0] rec_wr_rsp_err;

  // ===========================================================================
  // Ring position and choice
  // ===========================================================================
  reg  [           3:0] state_reg;
  reg  [           3:0] state_next;
  reg  [RING_IDX_W-1:0] pi_reg;
  reg                   phase_reg;
  reg                   ring_reg;
  wire [RING_IDX_W-1:0] pi_next;
  wire                  wrap;
  wire                  ring_full;
  wire                  pick;
  wire                  pick_np;
  wire                  rsp_error;
  wire                  done;
  wire                  unused_exokay;

  assign wrap          = ({1'b0, pi_reg} + 1'b1 == cq_size);
  assign pi_next       = wrap ? {RING_IDX_W{1'b0}} : pi_reg + 1'b1;
  assign ring_full     = (cq_size == {RING_SIZE_W{1'b0}}) || (pi_next == cq_ci);

  // Round robin between the rings when both heads are complete. The ring of
  // the last record picked is held until the next pick.
  assign pick          = (state_reg == STATE_IDLE) && (|head_valid) && !ring_full;
  assign pick_np       = head_valid[1] && (!head_valid[0] || ring_reg == RING_HP);
  assign rsp_error     = rec_wr_rsp_err[1];
  assign unused_exokay = rec_wr_rsp_err[0];
  assign done          = (state_reg == STATE_PHASE_RSP) && rec_wr_rsp_valid && !rsp_error;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // The body goes out with the previous pass's phase and the first word is
  // rewritten with the new phase only after the body's response, so a poller
  // never sees a half-written record.
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (pick) begin
          state_next = STATE_BUILD;
        end
      end
      STATE_BUILD: state_next = STATE_BODY_REQ;
      STATE_BODY_REQ: begin
        if (rec_wr_req_ready) begin
          state_next = STATE_BODY_LOW;
        end
      end
      STATE_BODY_LOW: begin
        if (rec_wr_dat_ready) begin
          state_next = STATE_BODY_HIGH;
        end
      end
      STATE_BODY_HIGH: begin
        if (rec_wr_dat_ready) begin
          state_next = STATE_BODY_RSP;
        end
      end
      STATE_BODY_RSP: begin
        if (rec_wr_rsp_valid) begin
          state_next = rsp_error ? STATE_HALT : STATE_PHASE_REQ;
        end
      end
      STATE_PHASE_REQ: begin
        if (rec_wr_req_ready) begin
          state_next = STATE_PHASE_BEAT;
        end
      end
      STATE_PHASE_BEAT: begin
        if (rec_wr_dat_ready) begin
          state_next = STATE_PHASE_RSP;
        end
      end
      STATE_PHASE_RSP: begin
        if (rec_wr_rsp_valid) begin
          state_next = rsp_error ? STATE_HALT : STATE_IDLE;
        end
      end
      STATE_HALT:  state_next = STATE_HALT;
      default:     state_next = STATE_HALT;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      pi_reg    <= {RING_IDX_W{1'b0}};
      phase_reg <= 1'b1;
      ring_reg  <= RING_HP;
    end else begin
      state_reg <= state_next;
      if (pick) begin
        ring_reg <= pick_np;
      end
      if (cq_setup_pulse) begin
        pi_reg    <= {RING_IDX_W{1'b0}};
        phase_reg <= 1'b1;
      end else if (done) begin
        pi_reg <= pi_next;
        if (wrap) begin
          phase_reg <= !phase_reg;
        end
      end
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================
  // Word 0 is kept with its phase bit at 0 and the bit is filled per write.
  wire [        SEQ_W-1:0] seq;
  wire [        TAG_W-1:0] tag;
  wire [   R_STATUS_W-1:0] status;
  wire                     use_result;
  wire [RESULT_DATA_W-1:0] result;
  reg  [     RECORD_W-1:0] record;
  reg  [     RECORD_W-1:0] record_reg;
  reg  [       ADDR_W-1:0] addr_reg;
  reg  [       ADDR_W-1:5] base_reg;
  wire [              4:0] unused_base;

  assign seq = ring_reg ? head_seq[SEQ_W+:SEQ_W] : head_seq[0+:SEQ_W];
  assign tag = ring_reg ? head_tag[TAG_W+:TAG_W] : head_tag[0+:TAG_W];
  assign status = ring_reg ? head_status[R_STATUS_W+:R_STATUS_W] : head_status[0+:R_STATUS_W];
  assign use_result = ring_reg ? head_use_result[1] : head_use_result[0];
  assign result     = ring_reg ? head_result[RESULT_DATA_W+:RESULT_DATA_W] :
                                 head_result[0+:RESULT_DATA_W];

  always @(*) begin
    record                           = {RECORD_W{1'b0}};
    record[R_RING_BIT]               = ring_reg;
    record[R_STATUS_LSB+:R_STATUS_W] = status;
    record[R_TAG_LSB+:TAG_W]         = tag;
    record[32+R_SEQ_LSB+:SEQ_W]      = seq;
    if (use_result) begin
      record[R_FOUND_BIT]                     = result[RS_FOUND];
      record[R_FOLLOWER_BIT]                  = result[RS_FOLLOWER];
      record[32+R_RNTI_LSB+:RNTI_W]           = result[RS_RNTI+:RNTI_W];
      record[64+R_RNTI_IDX_LSB+:R_RNTI_IDX_W] = result[RS_RNTI_IDX+:R_RNTI_IDX_W];
      record[64+R_ENGINE_LSB+:R_ENGINE_W]     = result[RS_ENGINE+:R_ENGINE_W];
      record[64+R_BP_ITERS_LSB+:BP_ITER_W]    = result[RS_BP_ITERS+:BP_ITER_W];
      record[64+R_BP_CLASS_LSB+:BP_CLASS_W]   = result[RS_BP_CLASS+:BP_CLASS_W];
      record[64+R_RETRIED_BIT]                = result[RS_RETRIED];
      record[64+R_METRIC_LSB+:PM_W]           = result[RS_METRIC+:PM_W];
      record[64+R_BP_EXTRA_LSB+:R_BP_EXTRA_W] = result[RS_BP_EXTRA+:R_BP_EXTRA_W];
      record[64+R_Q_SHIFT_LSB+:R_Q_SHIFT_W]   = result[RS_Q_SHIFT+:R_Q_SHIFT_W];
      record[R_LEADER_LSB+:RING_IDX_W]        = result[RS_LEADER+:RING_IDX_W];
      record[R_PAYLOAD_LSB+:PAYLOAD_W]        = result[RS_PAYLOAD+:PAYLOAD_W];
    end
  end

  // The ring base is taken on the set-up pulse, which keeps the base register
  // of the register file off the address adder. A set-up is accepted only
  // while no record is pending, and the register file raises the pulse in
  // the first cycle that shows the new base.
  assign unused_base = cq_base[4:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= {(ADDR_W - 5) {1'b0}};
    end else if (cq_setup_pulse) begin
      base_reg <= cq_base[ADDR_W-1:5];
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_BUILD) begin
      record_reg <= record;
      addr_reg   <= {base_reg + {{(ADDR_W - RING_IDX_W - 5) {1'b0}}, pi_reg}, 5'd0};
    end
  end

  // ===========================================================================
  // Write client
  // ===========================================================================
  reg [AXI_DATA_W-1:0] data;
  reg [AXI_STRB_W-1:0] strb;

  always @(*) begin
    data = record_reg[0+:AXI_DATA_W];
    strb = {AXI_STRB_W{1'b1}};
    case (state_reg)
      STATE_BODY_LOW:  data[R_PHASE_BIT] = !phase_reg;
      STATE_BODY_HIGH: data = record_reg[AXI_DATA_W+:AXI_DATA_W];
      default: begin
        data              = {{(AXI_DATA_W - 32) {1'b0}}, record_reg[31:0]};
        data[R_PHASE_BIT] = phase_reg;
        strb              = {{(AXI_STRB_W - 4) {1'b0}}, 4'hF};
      end
    endcase
  end

  assign rec_wr_req_valid = (state_reg == STATE_BODY_REQ) || (state_reg == STATE_PHASE_REQ);
  assign rec_wr_req_addr = addr_reg;
  assign rec_wr_req_beats = (state_reg == STATE_BODY_REQ) ? 5'd2 : 5'd1;
  assign rec_wr_dat_valid = (state_reg == STATE_BODY_LOW) || (state_reg == STATE_BODY_HIGH) ||
      (state_reg == STATE_PHASE_BEAT);
  assign rec_wr_dat_data = data;
  assign rec_wr_dat_strb = strb;
  assign rec_wr_dat_last = (state_reg != STATE_BODY_LOW);

  // ===========================================================================
  // Status
  // ===========================================================================
  assign retire = {done && ring_reg, done && !ring_reg};
  assign record_pulse = done;
  assign fatal_pulse  = rec_wr_rsp_valid && rsp_error &&
      ((state_reg == STATE_BODY_RSP) || (state_reg == STATE_PHASE_RSP));
  assign halted = (state_reg == STATE_HALT);
  assign cq_full = (state_reg == STATE_IDLE) && (|head_valid) && ring_full;
  assign cq_pi = pi_reg;

endmodule

`default_nettype wire
