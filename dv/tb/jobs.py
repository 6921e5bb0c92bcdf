# ---------------------------------------------------------------------------
# jobs.py : decode jobs with their transmitted frames
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from tmg_model import construct, crc, ratematch, ratercv
from tmg_model.layout import (TERM_CRC, TYPE_DCI, TYPE_PBCH, TYPE_UCI, Descriptor)

from . import demapper

PBCH_A = 32
PBCH_K = 56
PBCH_E = 864
CRC_BITS = 24


@dataclass
class Job:
    """One descriptor, the buffers it reads and what was sent."""

    desc: Descriptor
    llr: bytes = None
    linked: bytes = None
    payload: np.ndarray = None
    rnti: int = None
    noise_free: bool = False
    label: str = ""
    llr_offset: int = None
    error: tuple = None
    notes: dict = field(default_factory=dict)

    @property
    def expects_payload(self):
        """A noise-free frame whose RNTI is in the list must be found."""
        if not self.noise_free or self.payload is None or self.linked is not None:
            return False
        if self.desc.type == TYPE_PBCH:
            return True
        return self.rnti in self.desc.job_rntis()

    def recovered(self, target=None):
        """(slot, empty, shift) of rate recovery on this job's buffers.

        The adaptive mode takes M from `target`, or else from the QUANT_M
        value that the job was published with.
        """
        desc = self.desc
        if target is None:
            target = self.notes.get("quant_m", ratercv.TARGET_RESET)
        primary = np.frombuffer(self.llr, dtype=np.int8).astype(np.int64)[:desc.E]
        linked = None
        if desc.link and self.linked is not None:
            linked = np.frombuffer(self.linked, dtype=np.int8).astype(np.int64)[:desc.E]
        slot, empty, shift = ratercv.recover(primary, desc.K, desc.N, linked, quant=desc.quant,
                                             target=target, with_shift=True)
        return slot, bool(empty), shift


# ===========================================================================
# Encoders
# ===========================================================================
def mode_of(K, E, N):
    return construct.rate_matching_mode(K, E, N)


def encode(block, K, E, log2n):
    """K bits (payload and CRC) to E transmitted bits at N = 2^log2n."""
    code = construct.build_code(K, E, n_max=log2n, N=1 << log2n)
    d = construct.encode(code, block, interleave=True)
    return ratematch.rate_match(d, K, E)


def cross_check_py3gpp(block, bits, K, E, log2n, prefixed_block):
    """Compares the CRC and, in repetition mode, the frame with py3gpp."""
    if not np.array_equal(prefixed_block, block):
        raise AssertionError("CRC attach differs from py3gpp")
    if E < (1 << log2n):
        return False
    coded = nrPolarEncode(block.astype(int), E, nmax=log2n, iil=True)
    theirs = nrRateMatchPolar(np.asarray(coded), K, E)
    if not np.array_equal(np.asarray(theirs, dtype=np.uint8), bits):
        raise AssertionError(f"frame differs from py3gpp (K {K}, E {E}, N {1 << log2n})")
    return True


def dci_frame(payload, rnti, E, log2n):
    payload = np.asarray(payload, dtype=np.uint8)
    K = payload.size + CRC_BITS
    block = crc.dci_attach(payload, rnti)
    bits = encode(block, K, E, log2n)
    prefixed = np.concatenate([np.ones(CRC_BITS, dtype=int), payload.astype(int)])
    theirs = nrCRCEncode(prefixed, "24C", int(rnti))[CRC_BITS:, 0]
    checked = cross_check_py3gpp(block, bits, K, E, log2n, np.asarray(theirs, dtype=np.uint8))
    return bits, checked


def pbch_frame(payload, E, log2n):
    payload = np.asarray(payload, dtype=np.uint8)
    block = crc.attach_crc(payload, crc.DCI_CRC)
    bits = encode(block, PBCH_K, E, log2n)
    theirs = nrCRCEncode(payload.astype(int), "24C")[:, 0]
    checked = cross_check_py3gpp(block, bits, PBCH_K, E, log2n, np.asarray(theirs, dtype=np.uint8))
    return bits, checked


# ===========================================================================
# Job factory
# ===========================================================================
class JobFactory:
    """Builds jobs from a seeded NumPy generator."""

    def __init__(self, rng):
        self.rng = rng
        self.tag = 0
        self.py3gpp_frames = 0

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def rnti(self):
        return int(self.rng.integers(1, 0xFFF0))

    def channel(self, bits, es_n0_db, magnitude, scale=demapper.LLR_SCALE):
        if es_n0_db is None:
            return demapper.noise_free(bits, magnitude).tobytes()
        return demapper.awgn(bits, es_n0_db, self.rng, scale).tobytes()

    def dci(self, K, E, log2n=None, list_log2=0, rntis=None, tx_rnti=None, es_n0_db=None,
            magnitude=demapper.NOISE_FREE_MAGNITUDE, link=False, link_es_n0_db=None,
            label="", scale=demapper.LLR_SCALE, **fields):
        """A DCI candidate carrying a random payload of K - 24 bits."""
        if log2n is None:
            log2n = construct.select_n(K, E, construct.N_MAX_DOWNLINK).bit_length() - 1
        rntis = list(rntis) if rntis is not None else [self.rnti()]
        tx_rnti = rntis[0] if tx_rnti is None else tx_rnti
        payload = self.rng.integers(0, 2, K - CRC_BITS).astype(np.uint8)
        bits, checked = dci_frame(payload, tx_rnti, E, log2n)
        self.py3gpp_frames += checked
        desc = Descriptor(type=TYPE_DCI, K=K, E=E, log2n=log2n, list_log2=list_log2,
                          term=TERM_CRC, tag=self.next_tag(), rnti_cnt=len(rntis),
                          rntis=rntis + [0] * (4 - len(rntis)), link=int(link))
        for name, value in fields.items():
            setattr(desc, name, value)
        linked = None
        if link:
            linked = self.channel(bits, link_es_n0_db if link_es_n0_db is not None else es_n0_db,
                                  magnitude, scale)
        return Job(desc=desc, llr=self.channel(bits, es_n0_db, magnitude, scale), linked=linked,
                   payload=payload, rnti=tx_rnti, noise_free=es_n0_db is None,
                   label=label or f"DCI K{K} E{E} N{1 << log2n} L{1 << list_log2}")

    def pbch(self, E=PBCH_E, log2n=9, list_log2=0, es_n0_db=None,
             magnitude=demapper.NOISE_FREE_MAGNITUDE, label="", scale=demapper.LLR_SCALE,
             **fields):
        payload = self.rng.integers(0, 2, PBCH_A).astype(np.uint8)
        bits, checked = pbch_frame(payload, E, log2n)
        self.py3gpp_frames += checked
        desc = Descriptor(type=TYPE_PBCH, K=PBCH_K, E=E, log2n=log2n, list_log2=list_log2,
                          term=TERM_CRC, tag=self.next_tag())
        for name, value in fields.items():
            setattr(desc, name, value)
        return Job(desc=desc, llr=self.channel(bits, es_n0_db, magnitude, scale), payload=payload,
                   noise_free=es_n0_db is None,
                   label=label or f"PBCH E{E} N{1 << log2n} L{1 << list_log2}")

    def noise(self, K, E, es_n0_db, log2n=None, list_log2=0, rntis=None,
              scale=demapper.LLR_SCALE, label="", **fields):
        """A DCI candidate that nobody sent: the demapper sees noise only."""
        if log2n is None:
            log2n = construct.select_n(K, E, construct.N_MAX_DOWNLINK).bit_length() - 1
        rntis = list(rntis) if rntis is not None else [self.rnti()]
        n0 = 10.0 ** (-es_n0_db / 10.0)
        received = self.rng.normal(0.0, np.sqrt(n0 / 2.0), E)
        llr = np.clip(np.round(scale * 2.0 * np.sqrt(2.0) * received / n0), -128, 127)
        desc = Descriptor(type=TYPE_DCI, K=K, E=E, log2n=log2n, list_log2=list_log2,
                          term=TERM_CRC, tag=self.next_tag(), rnti_cnt=len(rntis),
                          rntis=rntis + [0] * (4 - len(rntis)))
        for name, value in fields.items():
            setattr(desc, name, value)
        job = Job(desc=desc, llr=llr.astype(np.int8).tobytes(),
                  label=label or f"noise K{K} E{E} N{1 << log2n}")
        job.notes["noise"] = True
        return job

    def weak_pbch(self, sent=True, label="", **fields):
        """PBCH whose every recovered LLR is -1, 0 or +1, not all zero.

        The first N bytes carry the frame's signs at magnitude 1 (or random
        values of -1, 0 and +1 when nothing was sent) and the repeated bytes
        are 0, so no sum leaves [-1, +1].
        """
        log2n = 9
        N = 1 << log2n
        payload = self.rng.integers(0, 2, PBCH_A).astype(np.uint8)
        if sent:
            bits, checked = pbch_frame(payload, PBCH_E, log2n)
            self.py3gpp_frames += checked
            llr = (1 - 2 * bits.astype(np.int64))
        else:
            llr = self.rng.integers(-1, 2, PBCH_E)
            llr[0] = 1
        llr[N:] = 0
        desc = Descriptor(type=TYPE_PBCH, K=PBCH_K, E=PBCH_E, log2n=log2n, list_log2=0,
                          term=TERM_CRC, tag=self.next_tag())
        for name, value in fields.items():
            setattr(desc, name, value)
        job = Job(desc=desc, llr=llr.astype(np.int8).tobytes(), payload=payload if sent else None,
                  label=label or ("weak PBCH" if sent else "PBCH of weak noise"))
        job.notes["noise"] = not sent
        return job

    def blank_pbch(self, label="blank PBCH"):
        desc = Descriptor(type=TYPE_PBCH, K=PBCH_K, E=PBCH_E, log2n=9, list_log2=0,
                          term=TERM_CRC, tag=self.next_tag())
        return Job(desc=desc, llr=demapper.blank(PBCH_E).tobytes(), label=label)

    def raw(self, desc, llr_length=None, label=""):
        """A descriptor as given, with a random LLR buffer when it names one."""
        desc.tag = self.next_tag()
        llr = None
        if llr_length:
            llr = self.rng.integers(-128, 128, llr_length).astype(np.int8).tobytes()
        return Job(desc=desc, llr=llr, label=label or "raw")

    def uci(self, A, E, log2n, out_aligned=True, label=""):
        desc = Descriptor(type=TYPE_UCI, K=A, E=E, log2n=log2n, tag=self.next_tag())
        payload = self.rng.integers(0, 2, A).astype(np.uint8)
        packed = np.packbits(payload, bitorder="little").tobytes()
        job = Job(desc=desc, llr=packed, payload=payload, label=label or f"UCI A{A} E{E}")
        job.notes["out_aligned"] = out_aligned
        return job
