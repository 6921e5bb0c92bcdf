// ---------------------------------------------------------------------------
// tmg_defs.vh : shared widths, codes, fields and states
// ---------------------------------------------------------------------------
// Included inside module bodies. Every name is a localparam, so two units can
// include it without clashes.

// ===========================================================================
// Bus widths
// ===========================================================================
localparam integer ADDR_W           = 40;
localparam integer AXI_DATA_W       = 128;
localparam integer AXI_STRB_W       = 16;
localparam integer AXI_ID_W         = 4;
localparam integer AXI_LEN_W        = 8;
localparam integer APB_ADDR_W       = 12;
localparam integer APB_DATA_W       = 32;
localparam integer AXI_MAX_BEATS    = 16;
localparam integer AXI_READS_IN_FLIGHT = 8;
localparam integer BYTES_W          = 14;       // request length in bytes, 1 to 8192+
localparam [1:0]   AXI_RESP_OKAY    = 2'b00;
localparam [1:0]   AXI_RESP_EXOKAY  = 2'b01;
localparam [1:0]   AXI_RESP_SLVERR  = 2'b10;
localparam [1:0]   AXI_RESP_DECERR  = 2'b11;

// ===========================================================================
// Code parameters
// ===========================================================================
localparam integer LOG2N_W          = 4;
// A reduced build (layout of one engine alone) may set TMG_LOG2N_MAX_DEC,
// TMG_LIST_MAX or TMG_BP_PES. The shipped block uses the values below.
`ifdef TMG_LOG2N_MAX_DEC
localparam integer LOG2N_MAX_DEC    = `TMG_LOG2N_MAX_DEC;
`else
localparam integer LOG2N_MAX_DEC    = 9;
`endif
localparam integer NMAX_DEC         = 1 << LOG2N_MAX_DEC;
localparam integer NMAX_ENC         = 1024;
localparam integer LOG2N_MIN        = 5;
localparam integer LOG2N_MAX_ENC    = 10;
localparam integer K_W              = 11;       // K, or A for UCI
localparam integer E_W              = 14;
localparam integer E_MAX            = 8192;
localparam integer DCI_K_MIN        = 36;
localparam integer DCI_K_MAX        = 164;
localparam integer PBCH_K           = 56;
localparam integer UCI_A_MIN        = 12;
localparam integer UCI_A_MAX        = 1706;
localparam integer CRC24_W          = 24;
localparam integer RNTI_W           = 16;
localparam integer RNTI_MAX         = 4;
localparam integer RNTI_SCRAMBLED   = 16;       // last CRC bits under the RNTI
localparam integer PAYLOAD_W        = 144;      // record payload field
localparam integer A_MAX            = 140;
localparam integer OCC_MAX          = 48;
localparam integer OCC_W            = 6;
localparam integer LIST_LOG2_W      = 2;
`ifdef TMG_LIST_MAX
localparam integer LIST_MAX         = `TMG_LIST_MAX;
`else
localparam integer LIST_MAX         = 8;
`endif

// ===========================================================================
// Number formats
// ===========================================================================
localparam integer CH_LLR_W         = 6;        // channel LLR, -31..31
localparam integer IN_LLR_W         = 8;        // LLR byte in memory
localparam integer SCL_LLR_W        = 8;        // SCL internal, -127..127
localparam integer BP_MSG_W         = 7;        // BP message, -63..63
localparam integer PM_W             = 10;       // path metric, 0..1023
localparam [CH_LLR_W-1:0] CH_LLR_SHORTENED = 6'sd31;
localparam integer BP_ITER_W        = 6;
localparam integer BP_SCALE_W       = 5;
localparam integer BP_CLASS_W       = 3;

// Adaptive quantization (QUANT 1)
localparam integer QUANT_BYTE_MAX   = 127;      // byte saturation, adaptive mode
localparam integer ACC_W            = 10;       // accumulator, -511..511
localparam integer ACC_MAX          = 511;
localparam integer MAG_SUM_W        = 21;       // S, sum of byte magnitudes of a job
localparam integer Q_SHIFT_W        = 4;        // shift s, two's complement
localparam integer Q_SHIFT_MIN      = -2;
localparam integer Q_SHIFT_MAX      = 4;
localparam integer QUANT_M_W        = 5;        // QUANT_M.M
localparam [QUANT_M_W-1:0] QUANT_M_RESET = 5'd4;

// ===========================================================================
// Channel LLR store
// ===========================================================================
localparam integer SLOTS            = 8;
localparam integer SLOT_W           = 3;
localparam integer ROW_LLRS         = 16;
localparam integer ROW_DATA_W       = ROW_LLRS * CH_LLR_W;   // 96
localparam integer ROW_CHECK_W      = 8;
localparam integer ROW_CODE_W       = ROW_DATA_W + ROW_CHECK_W; // 104
localparam integer ROWS_PER_SLOT    = 32;
localparam integer ROW_W            = 5;
localparam integer STORE_ADDR_W     = SLOT_W + ROW_W;        // 8

// ===========================================================================
// Rings and reorder buffers
// ===========================================================================
localparam integer RING_IDX_W       = 10;       // ring index, sizes 2..1024
localparam integer RING_SIZE_W      = 11;
localparam integer RING_SIZE_MIN    = 2;
localparam integer RING_SIZE_MAX    = 1024;
localparam integer SEQ_W            = 16;
localparam integer TAG_W            = 16;
localparam integer ROB_HP_DEPTH     = 16;
localparam integer ROB_NP_DEPTH     = 4;
localparam integer ROB_W            = 4;        // entry index, both rings
localparam         RING_HP          = 1'b0;
localparam         RING_NP          = 1'b1;
localparam integer DESC_BYTES       = 64;
localparam integer REC_BYTES        = 32;

// ===========================================================================
// Descriptor (64 bytes, 16 words, little-endian)
// ===========================================================================
// word 0
localparam integer D_TYPE_LSB       = 0;    localparam integer D_TYPE_W      = 4;
localparam integer D_OCC_START_BIT  = 4;
localparam integer D_LINK_BIT       = 5;
localparam integer D_BP_EN_BIT      = 6;
localparam integer D_QUANT_BIT      = 7;
localparam integer D_TERM_LSB       = 8;    localparam integer D_TERM_W      = 2;
localparam integer D_LIST_LSB       = 10;   localparam integer D_LIST_W      = 2;
localparam integer D_LOG2N_LSB      = 12;   localparam integer D_LOG2N_W     = 4;
localparam integer D_TAG_LSB        = 16;   localparam integer D_TAG_W       = 16;
// word 1 (bit positions are within the word)
localparam integer D_K_LSB          = 0;    localparam integer D_K_W         = 11;
localparam integer D_E_LSB          = 16;   localparam integer D_E_W         = 14;
// word 2
localparam integer D_BP_ITER_LSB    = 0;    localparam integer D_BP_ITER_W   = 6;
localparam integer D_BP_LIST_LSB    = 6;    localparam integer D_BP_LIST_W   = 2;
localparam integer D_BP_SCALE_LSB   = 8;    localparam integer D_BP_SCALE_W  = 5;
localparam integer D_RNTI_CNT_LSB   = 16;   localparam integer D_RNTI_CNT_W  = 3;
localparam integer D_OCC_CNT_LSB    = 24;   localparam integer D_OCC_CNT_W   = 6;
// word 3
localparam integer D_CCE_LSB        = 0;    localparam integer D_CCE_W       = 8;
localparam integer D_AGG_LSB        = 8;    localparam integer D_AGG_W       = 5;
// words 4 and 5: RNTI 0..3, 16 bits each, RNTI 0 in word 4 [15:0]
// words 6/7, 8/9, 10/11: input, link and output addresses, 40 bits each
localparam integer D_WORD_K         = 1;
localparam integer D_WORD_BP        = 2;
localparam integer D_WORD_CCE       = 3;
localparam integer D_WORD_RNTI01    = 4;
localparam integer D_WORD_RNTI23    = 5;
localparam integer D_WORD_IN_ADDR   = 6;
localparam integer D_WORD_LINK_ADDR = 8;
localparam integer D_WORD_OUT_ADDR  = 10;

// job types
localparam [3:0] JOB_DCI            = 4'd1;
localparam [3:0] JOB_PBCH           = 4'd2;
localparam [3:0] JOB_UCI            = 4'd3;

// termination modes
localparam [1:0] TERM_G             = 2'd0;
localparam [1:0] TERM_CRC           = 2'd1;
localparam [1:0] TERM_BOTH          = 2'd2;
localparam [1:0] TERM_RESERVED      = 2'd3;

// ===========================================================================
// Completion record (32 bytes, 8 words, two beats)
// ===========================================================================
// word 0
localparam integer R_PHASE_BIT      = 0;
localparam integer R_RING_BIT       = 1;
localparam integer R_FOUND_BIT      = 2;
localparam integer R_FOLLOWER_BIT   = 3;
localparam integer R_STATUS_LSB     = 8;    localparam integer R_STATUS_W    = 8;
localparam integer R_TAG_LSB        = 16;
// word 1
localparam integer R_SEQ_LSB        = 0;
localparam integer R_RNTI_LSB       = 16;
// word 2
localparam integer R_RNTI_IDX_LSB   = 0;    localparam integer R_RNTI_IDX_W  = 2;
localparam integer R_ENGINE_LSB     = 2;    localparam integer R_ENGINE_W    = 2;
localparam integer R_BP_ITERS_LSB   = 4;
localparam integer R_BP_CLASS_LSB   = 10;
localparam integer R_RETRIED_BIT    = 13;
localparam integer R_METRIC_LSB     = 14;
localparam integer R_BP_EXTRA_LSB   = 24;   localparam integer R_BP_EXTRA_W  = 2;
localparam integer R_Q_SHIFT_LSB    = 26;   localparam integer R_Q_SHIFT_W   = 4;
// word 3 and up
localparam integer R_LEADER_LSB     = 96;   // record bit position
localparam integer R_PAYLOAD_LSB    = 112;  // record bit position, 144 bits

// engines
localparam [1:0] ENG_NONE           = 2'd0;
localparam [1:0] ENG_BP             = 2'd1;
localparam [1:0] ENG_SCL            = 2'd2;    // SCL0
localparam [1:0] ENG_SCL1           = 2'd3;
localparam integer SCL_ENGINES      = 2;

// BP termination classes
localparam [2:0] BPC_NOT_RUN        = 3'd0;
localparam [2:0] BPC_RESOLVED       = 3'd1;
localparam [2:0] BPC_CONVERGED      = 3'd2;
localparam [2:0] BPC_OSCILLATION    = 3'd3;
localparam [2:0] BPC_UNCONVERGED    = 3'd4;
localparam [2:0] BPC_WATCHDOG       = 3'd5;

// ===========================================================================
// Status codes
// ===========================================================================
localparam [7:0] ST_OK              = 8'h00;
localparam [7:0] ST_NOT_FOUND       = 8'h01;
localparam [7:0] ST_ERR_TYPE        = 8'h10;
localparam [7:0] ST_ERR_N           = 8'h11;
localparam [7:0] ST_ERR_K           = 8'h12;
localparam [7:0] ST_ERR_E           = 8'h13;
localparam [7:0] ST_ERR_K_N         = 8'h14;
localparam [7:0] ST_ERR_K_E         = 8'h15;
localparam [7:0] ST_ERR_UCI_CB      = 8'h16;
localparam [7:0] ST_ERR_OCC         = 8'h17;
localparam [7:0] ST_ERR_RNTI        = 8'h18;
localparam [7:0] ST_ERR_TERM        = 8'h19;
localparam [7:0] ST_ERR_BP          = 8'h1A;
localparam [7:0] ST_ERR_LINK        = 8'h1B;
localparam [7:0] ST_ERR_ALIGN       = 8'h1C;
localparam [7:0] ST_ERR_OCC_VISIBLE = 8'h1D;
localparam [7:0] ST_ERR_DESC_SLVERR = 8'h20;
localparam [7:0] ST_ERR_DESC_DECERR = 8'h21;
localparam [7:0] ST_ERR_RD_SLVERR   = 8'h22;
localparam [7:0] ST_ERR_RD_DECERR   = 8'h23;
localparam [7:0] ST_ERR_WR_SLVERR   = 8'h24;
localparam [7:0] ST_ERR_WR_DECERR   = 8'h25;
localparam [7:0] ST_ERR_ECC         = 8'h30;
localparam [7:0] ST_ERR_WATCHDOG    = 8'h31;
localparam [7:0] ST_UNSUPPORTED     = 8'h3F;
localparam [7:0] ST_ABORTED         = 8'h40;

// ===========================================================================
// Register map (byte addresses)
// ===========================================================================
localparam [11:0] REG_ID            = 12'h000;
localparam [11:0] REG_CTRL          = 12'h004;
localparam [11:0] REG_STATUS        = 12'h008;
localparam [11:0] REG_IRQ_STATUS    = 12'h00C;
localparam [11:0] REG_IRQ_ENABLE    = 12'h010;
localparam [11:0] REG_SCL_EN        = 12'h014;
localparam [11:0] REG_HP_BASE_LO    = 12'h020;
localparam [11:0] REG_HP_BASE_HI    = 12'h024;
localparam [11:0] REG_HP_SIZE       = 12'h028;
localparam [11:0] REG_HP_PI         = 12'h02C;
localparam [11:0] REG_HP_CI         = 12'h030;
localparam [11:0] REG_NP_BASE_LO    = 12'h040;
localparam [11:0] REG_NP_BASE_HI    = 12'h044;
localparam [11:0] REG_NP_SIZE       = 12'h048;
localparam [11:0] REG_NP_PI         = 12'h04C;
localparam [11:0] REG_NP_CI         = 12'h050;
localparam [11:0] REG_CQ_BASE_LO    = 12'h060;
localparam [11:0] REG_CQ_BASE_HI    = 12'h064;
localparam [11:0] REG_CQ_SIZE       = 12'h068;
localparam [11:0] REG_CQ_PI         = 12'h06C;
localparam [11:0] REG_CQ_CI         = 12'h070;
localparam [11:0] REG_BP_SHIFT      = 12'h080;
localparam [11:0] REG_BP_STABLE     = 12'h084;
localparam [11:0] REG_BP_OSC        = 12'h088;
localparam [11:0] REG_BP_NOPROG     = 12'h08C;
localparam [11:0] REG_WDOG_BP       = 12'h090;
localparam [11:0] REG_WDOG_SCL      = 12'h094;
localparam [11:0] REG_WDOG_UCI      = 12'h098;
localparam [11:0] REG_ECC_CORR      = 12'h0A0;
localparam [11:0] REG_ECC_UNCORR    = 12'h0A4;
localparam [11:0] REG_ECC_FIRST     = 12'h0A8;
localparam [11:0] REG_ECC_INJECT    = 12'h0AC;
localparam [11:0] REG_INTERNAL_ERR  = 12'h0B0;
localparam [11:0] REG_WDOG_EXP      = 12'h0B4;
localparam [11:0] REG_BP_AMP        = 12'h0C0;
localparam [11:0] REG_BP_SEED       = 12'h0C4;
localparam [11:0] REG_BP_GATE       = 12'h0C8;
localparam [11:0] REG_QUANT_M       = 12'h0D0;

localparam [31:0] ID_VALUE          = 32'h544D_4701;

// CTRL bits
localparam integer CTRL_HP_EN_BIT    = 0;
localparam integer CTRL_NP_EN_BIT    = 1;
localparam integer CTRL_HP_ABORT_BIT = 8;
localparam integer CTRL_NP_ABORT_BIT = 9;
// SCL_EN bits
localparam integer SCL_EN_W          = 2;
localparam [1:0]   SCL_EN_RESET      = 2'b11;
localparam integer SCL_EN_SCL0_BIT   = 0;
localparam integer SCL_EN_SCL1_BIT   = 1;
// STATUS bits
localparam integer STAT_HP_BUSY_BIT    = 0;
localparam integer STAT_NP_BUSY_BIT    = 1;
localparam integer STAT_HP_DRAINED_BIT = 2;
localparam integer STAT_NP_DRAINED_BIT = 3;
localparam integer STAT_HALTED_BIT     = 4;
localparam integer STAT_FATAL_BIT      = 5;
localparam integer STAT_CQ_FULL_BIT    = 6;
localparam integer STAT_HP_ABORTING_BIT = 7;
localparam integer STAT_NP_ABORTING_BIT = 8;
// IRQ bits
localparam integer IRQ_W               = 8;
localparam integer IRQ_RECORD_BIT      = 0;
localparam integer IRQ_HP_DRAINED_BIT  = 1;
localparam integer IRQ_NP_DRAINED_BIT  = 2;
localparam integer IRQ_FATAL_BIT       = 3;
localparam integer IRQ_ECC_UNCORR_BIT  = 4;
localparam integer IRQ_ECC_CORR_BIT    = 5;
localparam integer IRQ_WATCHDOG_BIT    = 6;
localparam integer IRQ_INTERNAL_BIT    = 7;

// ===========================================================================
// Internal job bus (command processor to scheduler)
// ===========================================================================
localparam integer J_RING_LSB       = 0;
localparam integer J_ROB_LSB        = 1;                        // 4
localparam integer J_TYPE_LSB       = 5;                        // 4
localparam integer J_LOG2N_LSB      = 9;                        // 4
localparam integer J_K_LSB          = 13;                       // 11
localparam integer J_E_LSB          = 24;                       // 14
localparam integer J_LIST_LSB       = 38;                       // 2
localparam integer J_BP_EN_LSB      = 40;                       // 1
localparam integer J_BP_ITER_LSB    = 41;                       // 6
localparam integer J_BP_SCALE_LSB   = 47;                       // 5
localparam integer J_TERM_LSB       = 52;                       // 2
localparam integer J_RNTI_CNT_LSB   = 54;                       // 3
localparam integer J_RNTI_LSB       = 57;                       // 64, RNTI 0 lowest
localparam integer J_OCC_START_LSB  = 121;                      // 1
localparam integer J_OCC_CNT_LSB    = 122;                      // 6
localparam integer J_LINK_LSB       = 128;                      // 1
localparam integer J_CCE_LSB        = 129;                      // 8
localparam integer J_AGG_LSB        = 137;                      // 5
localparam integer J_IN_ADDR_LSB    = 142;                      // 40
localparam integer J_LINK_ADDR_LSB  = 182;                      // 40
localparam integer J_OUT_ADDR_LSB   = 222;                      // 40
localparam integer J_INDEX_LSB      = 262;                      // 10, ring index
localparam integer J_BP_LIST_LSB    = 272;                      // 2
localparam integer J_QUANT_LSB      = 274;                      // 1
localparam integer JOB_W            = 275;

// ===========================================================================
// Internal result bus (scheduler and encoder to command processor)
// ===========================================================================
localparam integer Q_RING_LSB       = 0;                        // 1
localparam integer Q_ROB_LSB        = 1;                        // 4
localparam integer Q_STATUS_LSB     = 5;                        // 8
localparam integer Q_FOUND_LSB      = 13;                       // 1
localparam integer Q_FOLLOWER_LSB   = 14;                       // 1
localparam integer Q_RNTI_IDX_LSB   = 15;                       // 2
localparam integer Q_RNTI_LSB       = 17;                       // 16
localparam integer Q_ENGINE_LSB     = 33;                       // 2
localparam integer Q_BP_ITERS_LSB   = 35;                       // 6
localparam integer Q_BP_CLASS_LSB   = 41;                       // 3
localparam integer Q_RETRIED_LSB    = 44;                       // 1
localparam integer Q_METRIC_LSB     = 45;                       // 10
localparam integer Q_LEADER_LSB     = 55;                       // 10
localparam integer Q_PAYLOAD_LSB    = 65;                       // 144
localparam integer Q_BP_EXTRA_LSB   = 209;                      // 2
localparam integer Q_Q_SHIFT_LSB    = 211;                      // 4
localparam integer RESULT_W         = 215;

// ===========================================================================
// Code tables (code construction to engines)
// ===========================================================================
localparam [1:0]   TBL_FROZEN       = 2'd0;   // four 16-bit rows of the frozen mask
localparam [1:0]   TBL_INFO         = 2'd1;   // four info-table entries
localparam [1:0]   TBL_CONST        = 2'd2;   // leading-ones constant in lane 0
localparam [1:0]   TBL_PC           = 2'd3;   // UCI parity-check positions
localparam integer TBL_SEL_W        = 2;
localparam integer TBL_ADDR_W       = 8;      // group of four lanes
localparam integer TBL_LANES        = 4;
localparam integer TBL_ENTRY_W      = 33;
localparam integer TBL_DATA_W       = TBL_LANES * TBL_ENTRY_W;
localparam integer INFO_COL_LSB     = 0;      // 24-bit CRC column
localparam integer INFO_INDEX_LSB   = 24;     // 8-bit payload or CRC-bit index
localparam integer INFO_IS_CRC_BIT  = 32;
localparam integer INFO_MAX         = 164;

// ===========================================================================
// Common modules and CRC
// ===========================================================================
localparam integer SECDED_DEC_LATENCY = 2;
localparam integer CRC_CALC_LATENCY   = 1;
localparam integer CRC_CHECK_LATENCY  = 11;
localparam integer RAM_REG_LIMIT_BITS = 4096;
localparam [1:0]   CRC_POLY_24C       = 2'd0;
localparam [1:0]   CRC_POLY_11        = 2'd1;
localparam [1:0]   CRC_POLY_6         = 2'd2;
localparam [23:0]  CRC24C_POLY        = 24'hB2B117;

// ===========================================================================
// Sorter
// ===========================================================================
localparam integer SORT_IN          = 16;
localparam integer SORT_OUT         = 8;
localparam integer SORT_IDX_W       = 4;
localparam integer SORT_LATENCY     = 2;

// ===========================================================================
// Code construction targets
// ===========================================================================
localparam [1:0]   CC_TARGET_SCL    = 2'd0;
localparam [1:0]   CC_TARGET_BP     = 2'd1;
localparam [1:0]   CC_TARGET_UCI    = 2'd2;
localparam [1:0]   CC_TARGET_SCL1   = 2'd3;

// ===========================================================================
// BP engine
// ===========================================================================
`ifdef TMG_BP_PES
localparam integer BP_PES           = `TMG_BP_PES;
`else
localparam integer BP_PES           = 128;
`endif
localparam integer BP_MSG_MAX       = 63;
localparam integer BP_FLIPS_W       = 10;
localparam integer BP_THRESH_W      = 6;
localparam integer WDOG_W           = 20;

// List mode: extra attempts on perturbed LLRs
localparam integer BP_LIST_W        = 2;      // extra attempts, 0 to 3
localparam integer BP_LIST_MAX      = 3;
localparam integer BP_LIST_L_MIN    = 2;      // LIST field (log2 L) at least 2
localparam integer BP_AMP_W         = 5;      // BP_AMP[4:0]
localparam integer BP_SEED_W        = 16;     // BP_SEED[15:0]
localparam integer BP_GATE_FLIPS_LSB = 0;     // BP_GATE[9:0]
localparam integer BP_GATE_CONV_BIT = 16;
localparam integer BP_GATE_OSC_BIT  = 17;
localparam [BP_AMP_W-1:0]   BP_AMP_RESET        = 5'd2;
localparam [BP_SEED_W-1:0]  BP_SEED_RESET       = 16'hACE1;
localparam [BP_FLIPS_W-1:0] BP_GATE_FLIPS_RESET = 10'd4;
localparam                  BP_GATE_CONV_RESET  = 1'b1;
localparam                  BP_GATE_OSC_RESET   = 1'b1;
// Perturbation hash rounds: rotation and constant of each
localparam integer BP_HASH_ROT1     = 5;    localparam [15:0] BP_HASH_C1 = 16'h9E37;
localparam integer BP_HASH_ROT2     = 9;    localparam [15:0] BP_HASH_C2 = 16'h79B9;
localparam integer BP_HASH_ROT3     = 3;    localparam [15:0] BP_HASH_C3 = 16'h7F4A;

// ===========================================================================
// Error unit
// ===========================================================================
localparam integer ERR_SRC_SCL      = 0;      // internal_err_pulse and wdog_pulse bits
localparam integer ERR_SRC_BP       = 1;
localparam integer ERR_SRC_CMD      = 2;      // follower recheck (internal errors)
localparam integer ERR_SRC_UCI      = 2;      // UCI encoder (watchdog expiries)
localparam integer ERR_SRC_SCL1     = 3;
localparam integer ERR_SRCS         = 4;
localparam [1:0]   ECC_MEM_STORE    = 2'd0;
localparam [1:0]   ECC_MEM_CACHE    = 2'd1;
localparam integer EF_VALID_BIT     = 31;     // ECC_FIRST
localparam integer EF_UNCORR_BIT    = 30;
localparam integer EF_MEM_LSB       = 28;
localparam integer EF_SYNDROME_LSB  = 16;
localparam integer EF_SYNDROME_W    = 9;
localparam integer EF_ENGINE_LSB    = 12;     // ENG_* code of the loading engine
localparam integer EF_ENGINE_W      = 2;
localparam integer EF_WHERE_LSB     = 0;
localparam integer EF_WHERE_W       = 10;
localparam integer EI_ARM_BIT       = 0;      // ECC_INJECT
localparam integer EI_DOUBLE_BIT    = 1;
localparam integer EI_PERSIST_BIT   = 2;
localparam integer EI_MEM_LSB       = 4;
localparam integer EI_BIT0_LSB      = 8;
localparam integer EI_BIT1_LSB      = 16;
localparam integer EI_BIT_W         = 8;

// ===========================================================================
// Occasion scan and outcome cache
// ===========================================================================
localparam integer CACHE_DEPTH      = 48;
localparam integer CACHE_ADDR_W     = 6;
localparam integer CACHE_WORD_W     = 256;
localparam integer CACHE_CHECK_W    = 9;
localparam integer CACHE_DATA_W     = CACHE_WORD_W - CACHE_CHECK_W;   // 247

// ===========================================================================
// Load ports of the LLR store
// ===========================================================================
localparam integer LOADER_SCL       = 0;
localparam integer LOADER_BP        = 1;
localparam integer LOADER_SCL1      = 2;
localparam integer LOADERS          = 3;
localparam integer STORE_RD_LATENCY = 3;

// ===========================================================================
// DMA read clients, highest priority first
// ===========================================================================
localparam integer RD_CLIENT_HP_DESC = 0;
localparam integer RD_CLIENT_LLR     = 1;
localparam integer RD_CLIENT_NP_DESC = 2;
localparam integer RD_CLIENT_PAYLOAD = 3;
localparam integer RD_CLIENTS        = 4;
localparam integer WR_CLIENT_RECORD  = 0;
localparam integer WR_CLIENT_UCI     = 1;
localparam integer WR_CLIENTS        = 2;
