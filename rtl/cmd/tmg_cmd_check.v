// ---------------------------------------------------------------------------
// tmg_cmd_check.v : descriptor field checks and job packing
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_cmd_check (
    clk,
    rst_n,
    hp_valid,
    hp_ready,
    hp_words,
    hp_err,
    hp_entry,
    hp_index,
    hp_visible,
    np_valid,
    np_ready,
    np_words,
    np_err,
    np_entry,
    np_index,
    np_visible,
    np_full,
    out_valid,
    out_ready,
    out_ring,
    out_entry,
    out_tag,
    out_status,
    out_job,
    out_job_data
);

  `include "tmg_defs.vh"

  parameter HAS_UCI = 0;
  parameter integer OCC_ENTRIES = OCC_MAX;
  localparam integer WORDS_W = 12 * 32;
  localparam integer VISIBLE_W = 6;

  localparam [D_LOG2N_W-1:0] LOG2N_LOW = LOG2N_MIN[D_LOG2N_W-1:0];
  localparam [D_LOG2N_W-1:0] LOG2N_DECODE = LOG2N_MAX_DEC[D_LOG2N_W-1:0];
  localparam [D_LOG2N_W-1:0] LOG2N_ENCODE = LOG2N_MAX_ENC[D_LOG2N_W-1:0];
  localparam [D_K_W-1:0] K_DCI_LOW = DCI_K_MIN[D_K_W-1:0];
  localparam [D_K_W-1:0] K_DCI_HIGH = DCI_K_MAX[D_K_W-1:0];
  localparam [D_K_W-1:0] K_PBCH = PBCH_K[D_K_W-1:0];
  localparam [D_K_W-1:0] A_UCI_LOW = UCI_A_MIN[D_K_W-1:0];
  localparam [D_K_W-1:0] A_UCI_HIGH = UCI_A_MAX[D_K_W-1:0];
  localparam [D_E_W-1:0] E_HIGH = E_MAX[D_E_W-1:0];
  localparam [D_OCC_CNT_W-1:0] OCC_HIGH = OCC_ENTRIES[D_OCC_CNT_W-1:0];
  localparam [D_RNTI_CNT_W-1:0] RNTI_HIGH = RNTI_MAX[D_RNTI_CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Fetched descriptors of both rings
  input wire hp_valid;
  output wire hp_ready;
  input wire [WORDS_W-1:0] hp_words;
  input wire [1:0] hp_err;
  input wire [ROB_W-1:0] hp_entry;
  input wire [RING_IDX_W-1:0] hp_index;
  input wire [VISIBLE_W-1:0] hp_visible;
  input wire np_valid;
  output wire np_ready;
  input wire [WORDS_W-1:0] np_words;
  input wire [1:0] np_err;
  input wire [ROB_W-1:0] np_entry;
  input wire [RING_IDX_W-1:0] np_index;
  input wire [VISIBLE_W-1:0] np_visible;
  input wire np_full;

  // Checked descriptor
  output wire out_valid;
  input wire out_ready;
  output wire out_ring;
  output wire [ROB_W-1:0] out_entry;
  output wire [TAG_W-1:0] out_tag;
  output wire [R_STATUS_W-1:0] out_status;
  output wire out_job;
  output wire [JOB_W-1:0] out_job_data;

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  // Two stages, check flags then status, which stall together.
  reg  check_valid_reg;
  reg  status_valid_reg;
  reg  last_np_reg;
  wire advance;
  wire np_open;
  wire grant_np;
  wire take;

  // Take a normal-ring descriptor only when none is in the two stages and the
  // normal-ring job slot is empty. It then never waits at the output, so a
  // job held for a busy UCI encoder does not stall the high-priority ring.
  assign advance  = !status_valid_reg || out_ready;
  assign grant_np = np_valid && np_open && (!hp_valid || !last_np_reg);
  assign take     = advance && (hp_valid || grant_np);
  assign hp_ready = advance && !grant_np;
  assign np_ready = advance && grant_np;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg  <= 1'b0;
      status_valid_reg <= 1'b0;
      last_np_reg      <= 1'b0;
    end else if (advance) begin
      check_valid_reg  <= hp_valid || grant_np;
      status_valid_reg <= check_valid_reg;
      if (take) begin
        last_np_reg <= grant_np;
      end
    end
  end

  // ===========================================================================
  // Fields
  // ===========================================================================
  wire [   WORDS_W-1:0] words;
  wire [           1:0] err;
  wire                  ring;
  wire [     ROB_W-1:0] entry;
  wire [RING_IDX_W-1:0] index;
  wire [ VISIBLE_W-1:0] visible;

  assign words   = grant_np ? np_words : hp_words;
  assign err     = grant_np ? np_err : hp_err;
  assign ring    = grant_np ? RING_NP : RING_HP;
  assign entry   = grant_np ? np_entry : hp_entry;
  assign index   = grant_np ? np_index : hp_index;
  assign visible = grant_np ? np_visible : hp_visible;

  wire [            31:0] word0;
  wire [            31:0] word1;
  wire [            31:0] word2;
  wire [            31:0] word3;
  wire [    D_TYPE_W-1:0] job_type;
  wire                    occ_start;
  wire                    link;
  wire                    bp_enable;
  wire                    quant;
  wire [    D_TERM_W-1:0] term;
  wire [    D_LIST_W-1:0] list;
  wire [   D_LOG2N_W-1:0] log2n;
  wire [     D_TAG_W-1:0] tag;
  wire [       D_K_W-1:0] k;
  wire [       D_E_W-1:0] e;
  wire [ D_BP_ITER_W-1:0] bp_iter;
  wire [D_BP_SCALE_W-1:0] bp_scale;
  wire [ D_BP_LIST_W-1:0] bp_list;
  wire [D_RNTI_CNT_W-1:0] rnti_count;
  wire [ D_OCC_CNT_W-1:0] occ_count;
  wire [     D_CCE_W-1:0] cce;
  wire [     D_AGG_W-1:0] agg;
  wire [            63:0] rntis;
  wire [      ADDR_W-1:0] in_addr;
  wire [      ADDR_W-1:0] link_addr;
  wire [      ADDR_W-1:0] out_addr;
  wire                    unused_reserved;

  assign word0 = words[0*32+:32];
  assign word1 = words[D_WORD_K*32+:32];
  assign word2 = words[D_WORD_BP*32+:32];
  assign word3 = words[D_WORD_CCE*32+:32];
  assign job_type = word0[D_TYPE_LSB+:D_TYPE_W];
  assign occ_start = word0[D_OCC_START_BIT];
  assign link = word0[D_LINK_BIT];
  assign bp_enable = word0[D_BP_EN_BIT];
  assign quant = word0[D_QUANT_BIT];
  assign term = word0[D_TERM_LSB+:D_TERM_W];
  assign list = word0[D_LIST_LSB+:D_LIST_W];
  assign log2n = word0[D_LOG2N_LSB+:D_LOG2N_W];
  assign tag = word0[D_TAG_LSB+:D_TAG_W];
  assign k = word1[D_K_LSB+:D_K_W];
  assign e = word1[D_E_LSB+:D_E_W];
  assign bp_iter = word2[D_BP_ITER_LSB+:D_BP_ITER_W];
  assign bp_scale = word2[D_BP_SCALE_LSB+:D_BP_SCALE_W];
  assign bp_list = word2[D_BP_LIST_LSB+:D_BP_LIST_W];
  assign rnti_count = word2[D_RNTI_CNT_LSB+:D_RNTI_CNT_W];
  assign occ_count = word2[D_OCC_CNT_LSB+:D_OCC_CNT_W];
  assign cce = word3[D_CCE_LSB+:D_CCE_W];
  assign agg = word3[D_AGG_LSB+:D_AGG_W];
  assign rntis = words[D_WORD_RNTI01*32+:64];
  assign in_addr = words[D_WORD_IN_ADDR*32+:ADDR_W];
  assign link_addr = words[D_WORD_LINK_ADDR*32+:ADDR_W];
  assign out_addr = words[D_WORD_OUT_ADDR*32+:ADDR_W];

  // Reserved bits are ignored
  assign unused_reserved = ^{words[383:360], words[319:296], words[255:232], word1[31:30],
                             word1[15:11], word2[31:30], word2[23:19], word2[15:13],
                             word3[31:13]};

  // ===========================================================================
  // Check flags
  // ===========================================================================
  wire             is_dci;
  wire             is_pbch;
  wire             is_uci;
  wire             is_decode;
  wire             on_hp;
  wire [     10:0] n_value;
  wire             uci_two_blocks;
  wire             uci_short;
  wire [D_K_W-1:0] uci_block_a;
  wire [     11:0] uci_need;
  wire [D_E_W-1:0] uci_block_e;
  wire [     13:0] flags;

  assign is_dci = (job_type == JOB_DCI);
  assign is_pbch = (job_type == JOB_PBCH);
  assign is_uci = (job_type == JOB_UCI);
  assign is_decode = is_dci || is_pbch;
  assign on_hp = (ring == RING_HP);
  assign n_value = 11'd1 << log2n;

  // UCI code blocks, C of 1 or 2 and no divider: K_r + n_PC and E_r
  assign uci_two_blocks = (k >= 11'd1013) || (k >= 11'd360 && e >= 14'd1088);
  assign uci_short = (k <= 11'd19);
  assign uci_block_a = uci_two_blocks ? ((k + 1'b1) >> 1) : k;
  assign uci_need = {1'b0, uci_block_a} + (uci_short ? 12'd9 : 12'd11);
  assign uci_block_e = uci_two_blocks ? (e >> 1) : e;

  assign flags[0] = !(is_dci || is_pbch || is_uci) || (on_hp && !is_dci) || (!on_hp && is_dci);
  assign flags[1] = is_decode ?
      (log2n < LOG2N_LOW || log2n > LOG2N_DECODE) : (log2n < LOG2N_LOW || log2n > LOG2N_ENCODE);
  assign flags[2] = is_dci ? (k < K_DCI_LOW || k > K_DCI_HIGH) :
                    is_pbch ? (k != K_PBCH) : (k < A_UCI_LOW || k > A_UCI_HIGH);
  // A UCI job with two code blocks carries up to 8,192 bits in each, so its
  // E is bounded by the code-block rule instead.
  assign flags[3] = (e == {D_E_W{1'b0}}) || (is_decode && (e > E_HIGH));
  assign flags[4] = is_decode && ({1'b0, k} > {1'b0, n_value});
  assign flags[5] = is_decode && ({3'b000, k} > e);
  assign flags[6] = is_uci && ((uci_need > {1'b0, n_value}) ||
      ({2'b00, uci_need} > uci_block_e) || (uci_block_e > E_HIGH));
  assign flags[7] = on_hp && is_dci && occ_start &&
      (occ_count == {D_OCC_CNT_W{1'b0}} || occ_count > OCC_HIGH);
  assign flags[8] = is_dci && (rnti_count == {D_RNTI_CNT_W{1'b0}} || rnti_count > RNTI_HIGH);
  assign flags[9] = is_decode && (term == TERM_RESERVED);
  // Extra BP attempts need a list of at least four, because BP's share of
  // false reports is bounded in proportion to L
  assign flags[10] = is_decode && bp_enable &&
      (bp_iter == {D_BP_ITER_W{1'b0}} || bp_scale == {D_BP_SCALE_W{1'b0}} || bp_scale > 5'd16 ||
       (bp_list != {D_BP_LIST_W{1'b0}} && list < BP_LIST_L_MIN[D_LIST_W-1:0]));
  assign flags[11] = (is_pbch || is_uci) && link;
  assign flags[12] = is_uci && (out_addr[3:0] != 4'd0);
  assign flags[13] = on_hp && is_dci && occ_start && (occ_count > visible);

  // ===========================================================================
  // Stage 1: flags and job fields
  // ===========================================================================
  reg [     13:0] flags_reg;
  reg [      1:0] err_reg;
  reg             ring_reg;
  reg [ROB_W-1:0] entry_reg;
  reg [TAG_W-1:0] tag_reg;
  reg             uci_reg;
  reg [JOB_W-1:0] job_reg;
  reg [JOB_W-1:0] job_fields;

  // OCC_START of a normal-ring descriptor is ignored, so it is not passed on
  always @(*) begin
    job_fields                               = {JOB_W{1'b0}};
    job_fields[J_RING_LSB]                   = ring;
    job_fields[J_ROB_LSB+:ROB_W]             = entry;
    job_fields[J_TYPE_LSB+:D_TYPE_W]         = job_type;
    job_fields[J_LOG2N_LSB+:LOG2N_W]         = log2n;
    job_fields[J_K_LSB+:K_W]                 = k;
    job_fields[J_E_LSB+:E_W]                 = e;
    job_fields[J_LIST_LSB+:LIST_LOG2_W]      = list;
    job_fields[J_BP_EN_LSB]                  = bp_enable;
    job_fields[J_BP_ITER_LSB+:BP_ITER_W]     = bp_iter;
    job_fields[J_BP_SCALE_LSB+:BP_SCALE_W]   = bp_scale;
    job_fields[J_TERM_LSB+:D_TERM_W]         = term;
    job_fields[J_RNTI_CNT_LSB+:D_RNTI_CNT_W] = rnti_count;
    job_fields[J_RNTI_LSB+:4*RNTI_W]         = rntis;
    job_fields[J_OCC_START_LSB]              = occ_start && on_hp;
    job_fields[J_OCC_CNT_LSB+:OCC_W]         = occ_count;
    job_fields[J_LINK_LSB]                   = link;
    job_fields[J_CCE_LSB+:D_CCE_W]           = cce;
    job_fields[J_AGG_LSB+:D_AGG_W]           = agg;
    job_fields[J_IN_ADDR_LSB+:ADDR_W]        = in_addr;
    job_fields[J_LINK_ADDR_LSB+:ADDR_W]      = link_addr;
    job_fields[J_OUT_ADDR_LSB+:ADDR_W]       = out_addr;
    job_fields[J_INDEX_LSB+:RING_IDX_W]      = index;
    job_fields[J_BP_LIST_LSB+:BP_LIST_W]     = bp_list;
    job_fields[J_QUANT_LSB]                  = quant && is_decode;
  end

  always @(posedge clk) begin
    if (take) begin
      flags_reg <= flags;
      err_reg   <= err;
      ring_reg  <= ring;
      entry_reg <= entry;
      tag_reg   <= tag;
      uci_reg   <= is_uci;
      job_reg   <= job_fields;
    end
  end

  // ===========================================================================
  // Stage 2: status in check order
  // ===========================================================================
  // A failed descriptor read carries no usable field, so its record has tag
  // 0 and the read status.
  reg [R_STATUS_W-1:0] status;
  reg                  to_job;
  reg                  status_ring_reg;
  reg [     ROB_W-1:0] status_entry_reg;
  reg [     TAG_W-1:0] status_tag_reg;
  reg [R_STATUS_W-1:0] status_reg;
  reg                  to_job_reg;
  reg [     JOB_W-1:0] status_job_reg;

  always @(*) begin
    to_job = 1'b0;
    casez (flags_reg)
      14'b?????????????1: status = ST_ERR_TYPE;
      14'b????????????10: status = ST_ERR_N;
      14'b???????????100: status = ST_ERR_K;
      14'b??????????1000: status = ST_ERR_E;
      14'b?????????10000: status = ST_ERR_K_N;
      14'b????????100000: status = ST_ERR_K_E;
      14'b???????1000000: status = ST_ERR_UCI_CB;
      14'b??????10000000: status = ST_ERR_OCC;
      14'b?????100000000: status = ST_ERR_RNTI;
      14'b????1000000000: status = ST_ERR_TERM;
      14'b???10000000000: status = ST_ERR_BP;
      14'b??100000000000: status = ST_ERR_LINK;
      14'b?1000000000000: status = ST_ERR_ALIGN;
      14'b10000000000000: status = ST_ERR_OCC_VISIBLE;
      default: begin
        if (uci_reg && HAS_UCI == 0) begin
          status = ST_UNSUPPORTED;
        end else begin
          status = ST_OK;
          to_job = 1'b1;
        end
      end
    endcase
    if (err_reg == AXI_RESP_SLVERR) begin
      status = ST_ERR_DESC_SLVERR;
      to_job = 1'b0;
    end else if (err_reg == AXI_RESP_DECERR) begin
      status = ST_ERR_DESC_DECERR;
      to_job = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance && check_valid_reg) begin
      status_ring_reg  <= ring_reg;
      status_entry_reg <= entry_reg;
      status_tag_reg   <= err_reg[1] ? {TAG_W{1'b0}} : tag_reg;
      status_reg       <= status;
      to_job_reg       <= to_job;
      status_job_reg   <= job_reg;
    end
  end

  assign np_open = !np_full && !(check_valid_reg && ring_reg == RING_NP) &&
      !(status_valid_reg && status_ring_reg == RING_NP);

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign out_valid    = status_valid_reg;
  assign out_ring     = status_ring_reg;
  assign out_entry    = status_entry_reg;
  assign out_tag      = status_tag_reg;
  assign out_status   = status_reg;
  assign out_job      = to_job_reg;
  assign out_job_data = status_job_reg;

endmodule

`default_nettype wire
