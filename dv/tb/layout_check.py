# ---------------------------------------------------------------------------
# layout_check.py : model descriptor and record layouts against tmg_defs.vh
# ---------------------------------------------------------------------------

from tmg_model.layout import Descriptor, Record

from .defs import D

DESCRIPTOR_FIELDS = [
    ("type", 0, D.D_TYPE_LSB), ("occ_start", 0, D.D_OCC_START_BIT),
    ("link", 0, D.D_LINK_BIT), ("bp_en", 0, D.D_BP_EN_BIT), ("quant", 0, D.D_QUANT_BIT),
    ("term", 0, D.D_TERM_LSB),
    ("list_log2", 0, D.D_LIST_LSB), ("log2n", 0, D.D_LOG2N_LSB), ("tag", 0, D.D_TAG_LSB),
    ("K", D.D_WORD_K, D.D_K_LSB), ("E", D.D_WORD_K, D.D_E_LSB),
    ("bp_iter", D.D_WORD_BP, D.D_BP_ITER_LSB), ("bp_scale", D.D_WORD_BP, D.D_BP_SCALE_LSB),
    ("bp_list", D.D_WORD_BP, D.D_BP_LIST_LSB),
    ("rnti_cnt", D.D_WORD_BP, D.D_RNTI_CNT_LSB), ("occ_cnt", D.D_WORD_BP, D.D_OCC_CNT_LSB),
    ("cce", D.D_WORD_CCE, D.D_CCE_LSB), ("agg", D.D_WORD_CCE, D.D_AGG_LSB),
    ("in_addr", D.D_WORD_IN_ADDR, 0), ("link_addr", D.D_WORD_LINK_ADDR, 0),
    ("out_addr", D.D_WORD_OUT_ADDR, 0),
]
RECORD_FIELDS = [
    ("phase", D.R_PHASE_BIT), ("ring", D.R_RING_BIT), ("found", D.R_FOUND_BIT),
    ("follower", D.R_FOLLOWER_BIT), ("status", D.R_STATUS_LSB), ("tag", D.R_TAG_LSB),
    ("seq", 32 + D.R_SEQ_LSB), ("rnti", 32 + D.R_RNTI_LSB), ("rnti_idx", 64 + D.R_RNTI_IDX_LSB),
    ("engine", 64 + D.R_ENGINE_LSB), ("bp_iters", 64 + D.R_BP_ITERS_LSB),
    ("bp_class", 64 + D.R_BP_CLASS_LSB), ("retried", 64 + D.R_RETRIED_BIT),
    ("metric", 64 + D.R_METRIC_LSB), ("bp_extra", 64 + D.R_BP_EXTRA_LSB),
    ("q_shift", 64 + D.R_Q_SHIFT_LSB), ("leader", D.R_LEADER_LSB),
]


def check_layouts():
    for name, word, lsb in DESCRIPTOR_FIELDS:
        desc = Descriptor(type=0, term=0, list_log2=0, log2n=0, bp_iter=0, bp_scale=0)
        setattr(desc, name, 1)
        value = int.from_bytes(desc.pack(), "little")
        if value != 1 << (32 * word + lsb):
            raise AssertionError(f"descriptor field {name} of the model is not at word {word} "
                                 f"bit {lsb} of tmg_defs.vh")
    for index in range(4):
        desc = Descriptor(type=0, term=0, list_log2=0, log2n=0, bp_iter=0, bp_scale=0,
                          rntis=[1 if i == index else 0 for i in range(4)])
        position = 32 * D.D_WORD_RNTI01 + 16 * index
        if int.from_bytes(desc.pack(), "little") != 1 << position:
            raise AssertionError(f"RNTI {index} of the model is not at descriptor bit {position}")

    for name, position in RECORD_FIELDS:
        record = Record.unpack((1 << position).to_bytes(32, "little"))
        if getattr(record, name) != 1:
            raise AssertionError(f"record field {name} of the model is not at bit {position} of "
                                 "tmg_defs.vh")
    sign = 64 + D.R_Q_SHIFT_LSB + D.R_Q_SHIFT_W - 1
    if Record.unpack((1 << sign).to_bytes(32, "little")).q_shift != -(1 << (D.R_Q_SHIFT_W - 1)):
        raise AssertionError("record field q_shift of the model is not a two's complement field "
                             f"of {D.R_Q_SHIFT_W} bits")
    record = Record.unpack((1 << D.R_PAYLOAD_LSB).to_bytes(32, "little"))
    if record.payload[0] != 1 or len(record.payload) != D.PAYLOAD_W:
        raise AssertionError("record payload of the model differs from tmg_defs.vh")
