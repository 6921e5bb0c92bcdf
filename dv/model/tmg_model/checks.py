# ---------------------------------------------------------------------------
# checks.py : descriptor field checks
# ---------------------------------------------------------------------------
"""Field checks of a fetched descriptor, in the order of the specification.

``field_check`` returns the status of the first failing check, or ST_OK.
"""

from dataclasses import dataclass

from .layout import (RING_HP, RING_NP, ST_ERR_ALIGN, ST_ERR_BP, ST_ERR_E, ST_ERR_K,
                     ST_ERR_K_E, ST_ERR_K_N, ST_ERR_LINK, ST_ERR_N, ST_ERR_OCC,
                     ST_ERR_OCC_VISIBLE, ST_ERR_RNTI, ST_ERR_TERM, ST_ERR_TYPE,
                     ST_ERR_UCI_CB, ST_OK, TERM_RESERVED, TYPE_DCI, TYPE_PBCH, TYPE_UCI)

E_MAX = 8192
OCC_MAX = 48
# LIST field (log2 L) needed by the BP list mode
BP_LIST_LIST_MIN = 2


@dataclass
class UciBlocks:
    segments: int
    crc_length: int
    n_pc: int
    K_r: int
    E_r: int


def uci_blocks(A, E):
    """Code-block parameters of a UCI job as the block derives them."""
    segments = 2 if (A >= 1013 or (A >= 360 and E >= 1088)) else 1
    crc_length = 6 if 12 <= A <= 19 else 11
    n_pc = 3 if 12 <= A <= 19 else 0
    K_r = -(-A // segments) + crc_length
    return UciBlocks(segments=segments, crc_length=crc_length, n_pc=n_pc,
                     K_r=K_r, E_r=E // segments)


def field_check(desc, ring, visible=None):
    """Status of a descriptor fetched from `ring`.

    `visible` is the number of descriptors visible when it is fetched,
    counting itself; None skips the occasion visibility check.
    """
    job = desc.type
    decode = job in (TYPE_DCI, TYPE_PBCH)

    if job not in (TYPE_DCI, TYPE_PBCH, TYPE_UCI):
        return ST_ERR_TYPE
    if (job == TYPE_DCI and ring == RING_NP) or (job != TYPE_DCI and ring == RING_HP):
        return ST_ERR_TYPE

    if decode and not 5 <= desc.log2n <= 9:
        return ST_ERR_N
    if job == TYPE_UCI and not 5 <= desc.log2n <= 10:
        return ST_ERR_N

    if job == TYPE_DCI and not 36 <= desc.K <= 164:
        return ST_ERR_K
    if job == TYPE_PBCH and desc.K != 56:
        return ST_ERR_K
    if job == TYPE_UCI and not 12 <= desc.K <= 1706:
        return ST_ERR_K

    # UCI: E_r of each code block is bounded by the code-block rule instead
    if desc.E == 0 or (decode and desc.E > E_MAX):
        return ST_ERR_E
    if decode and desc.K > desc.N:
        return ST_ERR_K_N
    if decode and desc.K > desc.E:
        return ST_ERR_K_E

    if job == TYPE_UCI:
        blocks = uci_blocks(desc.K, desc.E)
        need = blocks.K_r + blocks.n_pc
        if not (need <= desc.N and need <= blocks.E_r and blocks.E_r <= E_MAX):
            return ST_ERR_UCI_CB

    occasion = job == TYPE_DCI and desc.occ_start == 1
    if occasion and not 1 <= desc.occ_cnt <= OCC_MAX:
        return ST_ERR_OCC
    if job == TYPE_DCI and not 1 <= desc.rnti_cnt <= 4:
        return ST_ERR_RNTI
    if decode and desc.term == TERM_RESERVED:
        return ST_ERR_TERM
    if decode and desc.bp_en and (desc.bp_iter == 0 or not 1 <= desc.bp_scale <= 16):
        return ST_ERR_BP
    if decode and desc.bp_en and desc.bp_list > 0 and desc.list_log2 < BP_LIST_LIST_MIN:
        return ST_ERR_BP
    if desc.link and job in (TYPE_PBCH, TYPE_UCI):
        return ST_ERR_LINK
    if job == TYPE_UCI and desc.out_addr % 16:
        return ST_ERR_ALIGN
    if occasion and visible is not None and desc.occ_cnt > visible:
        return ST_ERR_OCC_VISIBLE
    return ST_OK
