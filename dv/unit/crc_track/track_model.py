# ---------------------------------------------------------------------------
# track_model.py : reference of the per-path distributed CRC
# ---------------------------------------------------------------------------

from dataclasses import dataclass

CRC_BITS = 24
SCRAMBLED_FROM = 8
RNTI_BITS = 16


@dataclass
class Entry:
    """One information position of a leaf, as its info entry describes it."""

    is_crc: bool
    index: int
    column: int


def rnti_bit(rnti, parity):
    """RNTI_r[23 - t], RNTI bit 15 being the most significant."""
    return (rnti >> (CRC_BITS - 1 - parity)) & 1


class TrackModel:
    """Accumulators and alive masks of every slot, folded leaf by leaf. The
    mask is the path's dead mark: a job without RNTIs has one bit, a failed
    unscrambled parity bit clears the whole mask, and an empty mask is dead."""

    def __init__(self, paths, rntis):
        self.paths = paths
        self.rntis = rntis
        self.accumulator = [0] * paths
        self.alive = [0] * paths
        self.failed = [False] * paths
        self.scrambled = False
        self.rnti = [0] * rntis

    def start(self, constant, scrambled, rnti):
        self.scrambled = scrambled
        self.rnti = list(rnti)
        mask = (1 << len(rnti)) - 1 if scrambled else 1
        self.accumulator = [constant] * self.paths
        self.alive = [mask] * self.paths

    def folded(self, origin, info, entries):
        """Accumulator of each slot after the payload bits of a leaf."""
        result = []
        for path in range(self.paths):
            value = self.accumulator[origin[path]]
            for position, entry in enumerate(entries):
                if not entry.is_crc and info[path][position]:
                    value ^= entry.column
            result.append(value)
        return result

    def leaf(self, origin, info, entries):
        """Folds one leaf into every slot and returns the kill flag of each."""
        accumulator = self.folded(origin, info, entries)
        alive = [self.alive[origin[path]] for path in range(self.paths)]
        kill = []
        self.failed = [False] * self.paths
        for path in range(self.paths):
            failed = False
            for position, entry in enumerate(entries):
                if not entry.is_crc:
                    continue
                decided = info[path][position]
                expected = (accumulator[path] >> entry.index) & 1
                if not self.scrambled or entry.index < SCRAMBLED_FROM:
                    failed |= decided != expected
                    continue
                for number, rnti in enumerate(self.rnti):
                    if decided != expected ^ rnti_bit(rnti, entry.index):
                        alive[path] &= ~(1 << number)
            if failed:
                alive[path] = 0
            self.failed[path] = failed
            kill.append(alive[path] == 0)
        self.accumulator = accumulator
        self.alive = alive
        return kill
