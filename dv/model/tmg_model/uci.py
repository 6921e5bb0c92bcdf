# ---------------------------------------------------------------------------
# uci.py : bit-exact model of the UCI encoder
# ---------------------------------------------------------------------------
"""UCI polar encoding as the block performs it.

A job is given by the payload size A, the rate-matched length E and the
descriptor's LOG2N, which is used as it is for every code block. The steps
follow TS 38.212 clauses 5.2.1, 5.3.1, 5.4.1 and 6.3.1.2 with the code-block
rule of the interface specification, and the output is the byte image that
the block writes at OUT_ADDR.
"""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .construct import build_code
from .tables import CRC_POLYNOMIALS, SUBBLOCK_PATTERN

A_MIN = 12
A_MAX = 1706
E_MAX = 8192
LOG2N_MIN = 5
LOG2N_MAX = 10
SMALL_A_MAX = 19
PC_BITS = 3
PC_WM_MARGIN = 192
PC_REGISTER = 5
BEAT_BYTES = 16

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"


# ---------------------------------------------------------------------------
# Code-block parameters
# ---------------------------------------------------------------------------
@dataclass(frozen=True)
class UciPlan:
    """Code-block parameters of one job (interface specification 4.4)."""

    A: int
    E: int
    log2n: int
    C: int
    crc_length: int
    n_pc: int
    n_pc_wm: int
    K_r: int
    E_r: int

    @property
    def N(self):
        return 1 << self.log2n

    @property
    def poly(self):
        return "6" if self.crc_length == 6 else "11"

    @property
    def block_payload(self):
        return self.K_r - self.crc_length

    @property
    def filler(self):
        return self.C * self.block_payload - self.A

    @property
    def mode(self):
        if self.E_r >= self.N:
            return REPETITION
        if 16 * self.K_r <= 7 * self.E_r:
            return PUNCTURING
        return SHORTENING

    @property
    def info_bits(self):
        """Unfrozen positions per block: K_r + n_PC (the code-construction K)."""
        return self.K_r + self.n_pc

    @property
    def valid(self):
        need = self.K_r + self.n_pc
        return need <= self.N and need <= self.E_r and self.E_r <= E_MAX

    @property
    def coded_bits(self):
        return self.C * self.E_r

    @property
    def in_bytes(self):
        return -(-self.A // 8)

    @property
    def out_bytes(self):
        return -(-self.E // 8)

    @property
    def out_beats(self):
        return -(-self.out_bytes // BEAT_BYTES)


def plan(A, E, log2n):
    if not A_MIN <= A <= A_MAX:
        raise ValueError(f"A = {A} is outside {A_MIN} to {A_MAX}")
    if not LOG2N_MIN <= log2n <= LOG2N_MAX:
        raise ValueError(f"LOG2N = {log2n} is outside {LOG2N_MIN} to {LOG2N_MAX}")
    C = 2 if (A >= 1013 or (A >= 360 and E >= 1088)) else 1
    small = A <= SMALL_A_MAX
    crc_length = 6 if small else 11
    n_pc = PC_BITS if small else 0
    K_r = -(-A // C) + crc_length
    E_r = E // C
    n_pc_wm = 1 if n_pc and E_r - K_r + PC_BITS > PC_WM_MARGIN else 0
    return UciPlan(A=A, E=E, log2n=log2n, C=C, crc_length=crc_length, n_pc=n_pc,
                   n_pc_wm=n_pc_wm, K_r=K_r, E_r=E_r)


# ---------------------------------------------------------------------------
# Code construction
# ---------------------------------------------------------------------------
@dataclass
class UciTables:
    """Frozen mask and PC positions that code construction builds for a job."""

    N: int
    frozen: np.ndarray = field(repr=False)          # (N,) bool, PC positions unfrozen
    pc_positions: tuple = ()                        # ascending u-positions

    @property
    def pc_mask(self):
        mask = np.zeros(self.N, dtype=bool)
        mask[list(self.pc_positions)] = True
        return mask

    def frozen_rows(self):
        """N/16 words, bit b of row r set when u-position 16r + b is frozen."""
        rows = self.frozen.reshape(-1, 16).astype(np.int64)
        return [int(v) for v in (rows << np.arange(16)).sum(axis=1)]

    def pc_rows(self):
        """N/16 words, bit b of row r set when u-position 16r + b carries a PC bit."""
        rows = self.pc_mask.reshape(-1, 16).astype(np.int64)
        return [int(v) for v in (rows << np.arange(16)).sum(axis=1)]


@lru_cache(maxsize=4096)
def _tables(K_r, E_r, log2n, n_pc, n_pc_wm):
    N = 1 << log2n
    code = build_code(K_r, E_r, n_max=log2n, n_pc=n_pc, n_pc_wm=n_pc_wm, N=N)
    frozen = ~code.info_mask
    frozen.setflags(write=False)
    pcs = tuple(int(p) for p in np.flatnonzero(code.pc_mask))
    return UciTables(N=N, frozen=frozen, pc_positions=pcs)


def tables(job):
    return _tables(job.K_r, job.E_r, job.log2n, job.n_pc, job.n_pc_wm)


# ---------------------------------------------------------------------------
# Payload, segmentation and CRC
# ---------------------------------------------------------------------------
def payload_from_bytes(data, A):
    """a_i is bit i mod 8 of byte i/8."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    index = np.arange(A)
    return ((raw[index // 8] >> (index % 8)) & 1).astype(np.uint8)


def payload_to_bytes(payload):
    payload = np.asarray(payload, dtype=np.uint8)
    out = bytearray(-(-payload.size // 8))
    for i in np.flatnonzero(payload):
        out[i // 8] |= 1 << (i % 8)
    return bytes(out)


def crc_register(bits, poly):
    """Parity bits p_0..p_(L-1) by the feedback shift register, p_0 first."""
    length, terms = CRC_POLYNOMIALS[poly]
    taps = sum(1 << t for t in terms)
    top = 1 << (length - 1)
    state = 0
    for bit in bits:
        feedback = bool(state & top) ^ bool(bit)
        state = (state << 1) & ((1 << length) - 1)
        if feedback:
            state ^= taps
    return [(state >> (length - 1 - t)) & 1 for t in range(length)]


def code_blocks(job, payload):
    """C blocks of K_r bits: filler, payload share, then the block's CRC."""
    payload = [int(b) for b in payload]
    padded = [0] * job.filler + payload
    blocks = []
    for r in range(job.C):
        part = padded[r * job.block_payload:(r + 1) * job.block_payload]
        blocks.append(np.array(part + crc_register(part, job.poly), dtype=np.uint8))
    return blocks


# ---------------------------------------------------------------------------
# Polar encoding
# ---------------------------------------------------------------------------
def place(table, block):
    """u vector with PC bits from the 5-bit cyclic register (5.3.1.2)."""
    pcs = set(table.pc_positions)
    u = np.zeros(table.N, dtype=np.uint8)
    register = [0] * PC_REGISTER
    k = 0
    for n in range(table.N):
        register = register[1:] + register[:1]
        if table.frozen[n]:
            continue
        if n in pcs:
            u[n] = register[0]
        else:
            u[n] = block[k]
            k += 1
            register[0] ^= int(u[n])
    if k != len(block):
        raise ValueError(f"{len(block)} bits for {k} information positions")
    return u


def transform(u):
    """x = u G_N by butterfly stages."""
    x = [int(b) for b in u]
    N = len(x)
    span = 1
    while span < N:
        for start in range(0, N, 2 * span):
            for i in range(start, start + span):
                x[i] ^= x[i + span]
        span *= 2
    return np.array(x, dtype=np.uint8)


# ---------------------------------------------------------------------------
# Rate matching
# ---------------------------------------------------------------------------
@lru_cache(maxsize=None)
def subblock_map(N):
    """y_n = d_J(n), J(n) = P(floor(32n/N)) N/32 + n mod N/32."""
    size = N // 32
    return tuple(int(SUBBLOCK_PATTERN[(32 * n) // N]) * size + n % size for n in range(N))


def select(job, y):
    """E_r rate-matched bits e_k from the circular buffer y (5.4.1.2)."""
    N, E = job.N, job.E_r
    if job.mode == REPETITION:
        return np.array([y[k % N] for k in range(E)], dtype=np.uint8)
    if job.mode == PUNCTURING:
        return np.array([y[k + N - E] for k in range(E)], dtype=np.uint8)
    return np.array([y[k] for k in range(E)], dtype=np.uint8)


@lru_cache(maxsize=None)
def triangle_order(E):
    """f_k = e_order[k] for the triangular interleaver of 5.4.1.3."""
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    cell = {}
    k = 0
    for i in range(T):
        for j in range(T - i):
            if k < E:
                cell[(i, j)] = k
            k += 1
    order = []
    for j in range(T):
        for i in range(T - j):
            if (i, j) in cell:
                order.append(cell[(i, j)])
    return tuple(order)


def encode_block(job, table, block):
    u = place(table, block)
    d = transform(u)
    y = np.array([d[j] for j in subblock_map(job.N)], dtype=np.uint8)
    e = select(job, y)
    return e[list(triangle_order(job.E_r))]


# ---------------------------------------------------------------------------
# Whole job
# ---------------------------------------------------------------------------
@dataclass
class UciResult:
    job: UciPlan
    tables: UciTables
    blocks: list
    coded: np.ndarray          # E bits g_0..g_(E-1), zero past C E_r
    image: bytes               # ceil(E/8) bytes written at OUT_ADDR

    def beats(self):
        return output_beats(self.image)


def encode(A, E, log2n, payload):
    """Encodes A payload bits into the E coded bits and the output image."""
    job = plan(A, E, log2n)
    if not job.valid:
        raise ValueError(f"A = {A}, E = {E}, N = {job.N} fails the code-block rule")
    payload = np.asarray(payload, dtype=np.uint8)
    if payload.size != A:
        raise ValueError(f"{payload.size} payload bits for A = {A}")
    table = tables(job)
    blocks = code_blocks(job, payload)
    coded = np.zeros(E, dtype=np.uint8)
    for r, block in enumerate(blocks):
        coded[r * job.E_r:(r + 1) * job.E_r] = encode_block(job, table, block)
    image = payload_to_bytes(coded)
    return UciResult(job=job, tables=table, blocks=blocks, coded=coded, image=image)


def encode_bytes(A, E, log2n, data):
    return encode(A, E, log2n, payload_from_bytes(data, A))


def output_beats(image):
    """(data, strobe) of each 16-byte beat of the image at an aligned address."""
    beats = []
    for start in range(0, len(image), BEAT_BYTES):
        chunk = image[start:start + BEAT_BYTES]
        data = int.from_bytes(chunk, "little")
        beats.append((data, (1 << len(chunk)) - 1))
    return beats
