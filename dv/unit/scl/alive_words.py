# ---------------------------------------------------------------------------
# alive_words.py : DCI inputs that hold several CRC-valid words
# ---------------------------------------------------------------------------
"""Channel LLR bytes that keep two or more CRC-valid DCI words alive to the
end of an SCL decode.

The words are (payload, RNTI) pairs of one small code. RNTIs that differ in
one bit give words that differ only in the codeword of one scrambled parity
bit, and a payload step with its own CRC gives a word of the single-RNTI
code. Positions where every word agrees get a strong LLR, and the others get
small values, so the words tie or nearly tie and the list keeps them."""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from tmg_model import chains, codecon, crc, ratercv, scl_fixed
from tmg_model.codecon import PARITY_BITS, SCRAMBLED_FROM
from tmg_model.construct import encode, select_n

# K = 36 and E = N = 64: the smallest legal DCI code, without rate matching
WORD_K = 36
WORD_E = 64
STRONG = 24
RNTI_LAST_BIT = 23


# ===========================================================================
# Near words of one code
# ===========================================================================
@dataclass(frozen=True)
class Shape:
    """Two scrambled parity bits and a payload step whose codewords cover
    `positions` codeword positions together."""

    positions: int
    parity_a: int
    parity_b: int
    step: tuple


def code_of(K, E):
    return chains.dci_code(K - PARITY_BITS, E)


def _codeword(code, block):
    return encode(code, block, interleave=True)


@lru_cache(maxsize=4)
def near_shapes(K=WORD_K, E=WORD_E, count=6):
    """Shapes of the smallest cover, from every payload step of the
    single-RNTI code and every pair of scrambled parity bits."""
    A = K - PARITY_BITS
    if A > 16:
        raise ValueError("the payload steps are enumerated, so A must be 16 or less")
    code = code_of(K, E)
    columns = crc.dci_payload_matrix(A).astype(np.uint8)

    steps = []
    for i in range(A):
        block = np.zeros(K, dtype=np.uint8)
        block[i] = 1
        block[A:] = columns[i]
        steps.append(_codeword(code, block))
    parity = {}
    for t in range(SCRAMBLED_FROM, PARITY_BITS):
        block = np.zeros(K, dtype=np.uint8)
        block[A + t] = 1
        parity[t] = _codeword(code, block)

    values = np.arange(1, 1 << A)
    payload_steps = ((values[:, None] >> np.arange(A)) & 1).astype(np.uint8)
    words = (payload_steps @ np.array(steps)) % 2

    shapes = []
    bits = sorted(parity)
    for first in bits:
        for second in bits:
            if second <= first:
                continue
            cover = (words | parity[first] | parity[second]).sum(axis=1)
            best = int(np.argmin(cover))
            shapes.append(Shape(int(cover[best]), first, second,
                                tuple(int(b) for b in payload_steps[best])))
    shapes.sort(key=lambda shape: (shape.positions, shape.parity_a, shape.parity_b))
    return tuple(shapes[:count])


def rnti_flip(parity_bit):
    """RNTI bit that scrambles parity bit t."""
    return 1 << (RNTI_LAST_BIT - parity_bit)


# ===========================================================================
# Inputs
# ===========================================================================
@dataclass
class WordInput:
    K: int
    E: int
    log2n: int
    rntis: list
    payloads: list
    words: np.ndarray        # (payloads x RNTIs, E) transmitted bits
    llr: np.ndarray          # E signed bytes
    weak: int
    shape: Shape

    @property
    def common(self):
        return (self.words == self.words[0]).all(axis=0)

    def word_of(self, payload):
        """Index of a payload among the words' payloads, or None."""
        for index, candidate in enumerate(self.payloads):
            if np.array_equal(candidate, payload):
                return index
        return None


def make_input(rng, shape, rnti_count, with_step, weak, K=WORD_K, E=WORD_E):
    """Words of one payload (and its step) under the first rnti_count RNTIs
    of a coset b, b ^ x, b ^ y, b ^ x ^ y; strong LLRs where every word
    agrees and values drawn from -weak to weak elsewhere."""
    A = K - PARITY_BITS
    base = rng.integers(0, 2, A, dtype=np.uint8)
    rnti = int(rng.integers(1, 0xFFF0))
    x, y = rnti_flip(shape.parity_a), rnti_flip(shape.parity_b)
    rntis = [rnti, rnti ^ x, rnti ^ y, rnti ^ x ^ y][:rnti_count]
    payloads = [base]
    if with_step:
        payloads.append(base ^ np.array(shape.step, dtype=np.uint8))

    words = np.array([chains.dci_encode(payload[None, :], value, E)[0]
                      for payload in payloads for value in rntis])
    common = (words == words[0]).all(axis=0)
    small = rng.integers(-weak, weak + 1, E)
    llr = np.where(common, np.where(words[0] == 1, -STRONG, STRONG), small)
    log2n = select_n(K, E, 9).bit_length() - 1
    return WordInput(K, E, log2n, rntis, payloads, words, llr.astype(np.int64), weak, shape)


def channel_llrs(word_input):
    llr6, _ = ratercv.recover(word_input.llr, word_input.K, 1 << word_input.log2n)
    return llr6


def tables_of(word_input):
    return codecon.build_tables(codecon.JOB_DCI, word_input.log2n, word_input.K, word_input.E)


def replay(word_input, list_size):
    return scl_fixed.decode_scl(channel_llrs(word_input), tables_of(word_input), list_size,
                                word_input.rntis, trace=True)


# ===========================================================================
# Final list
# ===========================================================================
def final_paths(result):
    return result.trace[-1].paths if result.trace else ()


def alive_at_end(result):
    return sum(1 for path in final_paths(result) if not path.dead)


def rule_slot(result):
    """The alive path of smallest metric, the lowest slot on a tie."""
    alive = [(path.metric, path.slot) for path in final_paths(result) if not path.dead]
    return min(alive)[1] if alive else None


def metric_tie(result):
    """Two or more alive paths share the smallest alive metric."""
    metrics = [path.metric for path in final_paths(result) if not path.dead]
    return metrics.count(min(metrics)) >= 2 if metrics else False


def dead_below_choice(result):
    """A dead path has a smaller metric than every alive path."""
    paths = final_paths(result)
    alive = [path.metric for path in paths if not path.dead]
    dead = [path.metric for path in paths if path.dead]
    return bool(alive) and bool(dead) and min(dead) < min(alive)


def lowest_alive_slot(result):
    slots = [path.slot for path in final_paths(result) if not path.dead]
    return min(slots) if slots else None


def decoded_word(word_input, result):
    """(payload index, RNTI index) of the reported word, or None."""
    if not result.found:
        return None
    index = word_input.word_of(result.payload[:word_input.K - PARITY_BITS])
    return None if index is None else (index, result.rnti_index)


def ends_with_alive(result, list_size, alive):
    """Found at the end of the code with exactly `alive` alive paths."""
    return (result.found and not result.early_stop and len(final_paths(result)) == list_size
            and alive_at_end(result) == alive)


# ===========================================================================
# Search
# ===========================================================================
def candidates(first_seed, shapes=None):
    """Inputs in a fixed order: shape, seed, RNTI count, step, weak values."""
    shapes = shapes or near_shapes()
    seed = first_seed
    while True:
        rng = np.random.default_rng(seed)
        shape = shapes[seed % len(shapes)]
        rnti_count = 1 + (seed // len(shapes)) % 4
        with_step = bool(seed // (4 * len(shapes)) % 2)
        weak = (0, 1, 2, 3, 4, 6)[seed // (8 * len(shapes)) % 6]
        yield seed, make_input(rng, shape, rnti_count, with_step, weak)
        seed += 1


def find_input(list_size, accept, first_seed=0, attempts=2000):
    """First input from first_seed on whose model decode at list_size
    passes accept(result), with its seed and result."""
    for seed, word_input in candidates(first_seed):
        if seed - first_seed >= attempts:
            break
        result = replay(word_input, list_size)
        if accept(result):
            return seed, word_input, result
    raise AssertionError(f"no input found at L = {list_size} in {attempts} seeds "
                         f"from {first_seed}")
