# ---------------------------------------------------------------------------
# chains.py : DCI, PBCH and UCI transmit chains
# ---------------------------------------------------------------------------
"""Transmit chains of TS 38.212 for the three job types.

DCI follows clauses 7.3.2 to 7.3.4, PBCH clauses 7.1.3 to 7.1.5 (from the
scrambled payload on), and UCI clauses 6.3.1.2 to 6.3.1.5 with the code block
segmentation of clause 5.2.1.
"""

from dataclasses import dataclass

import numpy as np

from . import crc
from .construct import N_MAX_DOWNLINK, N_MAX_UPLINK, build_code, encode
from .ratematch import rate_match

PBCH_PAYLOAD = 32
PBCH_E = 864
DCI_PAYLOAD_MIN = 12
DCI_PAYLOAD_MAX = 140
UCI_PAYLOAD_MIN = 12
UCI_PAYLOAD_MAX = 1706
UCI_E_MAX = 8192


# ---------------------------------------------------------------------------
# DCI
# ---------------------------------------------------------------------------
def dci_code(A, E):
    return build_code(A + 24, E, N_MAX_DOWNLINK)


def dci_encode(payload, rnti, E):
    """A-bit payloads (batch, A) to E transmitted bits (batch, E)."""
    payload = np.asarray(payload, dtype=np.uint8)
    code = dci_code(payload.shape[-1], E)
    block = crc.dci_attach(payload, rnti)
    d = encode(code, block, interleave=True)
    return rate_match(d, code.K, E)


# ---------------------------------------------------------------------------
# PBCH
# ---------------------------------------------------------------------------
def pbch_code():
    return build_code(PBCH_PAYLOAD + 24, PBCH_E, N_MAX_DOWNLINK)


def pbch_encode(payload):
    payload = np.asarray(payload, dtype=np.uint8)
    code = pbch_code()
    block = crc.attach_crc(payload, crc.DCI_CRC)
    d = encode(code, block, interleave=True)
    return rate_match(d, code.K, PBCH_E)


# ---------------------------------------------------------------------------
# UCI
# ---------------------------------------------------------------------------
@dataclass
class UciLayout:
    """Segmentation and code parameters of one UCI payload size and E."""

    A: int
    E: int
    segments: int
    padded_length: int
    crc_poly: str
    K: int
    E_segment: int
    n_pc: int
    n_pc_wm: int

    @property
    def segment_payload(self):
        return self.padded_length // self.segments

    @property
    def filler(self):
        return self.padded_length - self.A


def uci_layout(A, E):
    if not UCI_PAYLOAD_MIN <= A <= UCI_PAYLOAD_MAX:
        raise ValueError("UCI payload out of the polar range")
    segments = 2 if (A >= 1013 or (A >= 360 and E >= 1088)) else 1
    padded = -(-A // segments) * segments
    poly = "6" if A <= 19 else "11"
    K = padded // segments + crc.crc_length(poly)
    E_segment = E // segments
    n_pc = 3 if 18 <= K <= 25 else 0
    n_pc_wm = 1 if n_pc and E_segment - K + 3 > 192 else 0
    return UciLayout(A=A, E=E, segments=segments, padded_length=padded,
                     crc_poly=poly, K=K, E_segment=E_segment, n_pc=n_pc,
                     n_pc_wm=n_pc_wm)


def uci_code(layout):
    return build_code(layout.K, layout.E_segment, N_MAX_UPLINK,
                      n_pc=layout.n_pc, n_pc_wm=layout.n_pc_wm)


def uci_segments(layout, payload):
    """Code blocks c_r (batch, C, K) with their CRC attached."""
    payload = np.asarray(payload, dtype=np.uint8)
    batch = payload.shape[:-1]
    padded = np.zeros(batch + (layout.padded_length,), dtype=np.uint8)
    padded[..., layout.filler:] = payload
    blocks = padded.reshape(batch + (layout.segments, layout.segment_payload))
    return crc.attach_crc(blocks, layout.crc_poly)


def uci_encode(payload, E):
    """A-bit UCI payloads (batch, A) to E coded bits (batch, E)."""
    payload = np.asarray(payload, dtype=np.uint8)
    layout = uci_layout(payload.shape[-1], E)
    code = uci_code(layout)
    blocks = uci_segments(layout, payload)
    d = encode(code, blocks)
    f = rate_match(d, code.K, layout.E_segment, channel_interleaved=True)
    out = f.reshape(payload.shape[:-1] + (layout.segments * layout.E_segment,))
    if out.shape[-1] < E:
        pad = np.zeros(out.shape[:-1] + (E - out.shape[-1],), dtype=np.uint8)
        out = np.concatenate([out, pad], axis=-1)
    return out
