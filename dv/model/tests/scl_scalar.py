# ---------------------------------------------------------------------------
# scl_scalar.py : plain per-path SCL decoder for cross-checks
# ---------------------------------------------------------------------------
"""A second, deliberately plain reading of the SCL rules of the architecture
document. It keeps the raw metric M_p and the offset OFS exactly as written
there, one Python object per path and no NumPy, so that it shares no code
with the vectorised model beyond the tables.
"""

import copy

LLR_MAX = 127
METRIC_MAX = 1023


def saturate(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def hard(value):
    return 1 if value < 0 else 0


def transform(bits):
    x = list(bits)
    half = 1
    while half < len(x):
        for base in range(0, len(x), 2 * half):
            for i in range(base, base + half):
                x[i] ^= x[i + half]
        half *= 2
    return x


class Path:
    def __init__(self):
        self.alpha = {}
        self.left = {}
        self.metric = 0
        self.acc = 0
        self.alive = 0
        self.info = {}
        self.bits = []


class ScalarScl:

    def __init__(self, llr6, tables, list_size, rntis):
        self.tables = tables
        self.L = list_size
        self.dci = tables.job_type == 1
        self.rntis = list(rntis) if self.dci else []
        self.frozen = [bool(v) for v in tables.frozen]
        self.entry = {int(p): j for j, p in enumerate(tables.info_positions)}
        first = Path()
        first.alpha[0] = [int(v) for v in llr6]
        first.acc = tables.constant
        first.alive = (1 << len(self.rntis)) - 1 if self.dci else 1
        self.paths = [first] + [None] * (list_size - 1)
        self.leaf_alive = []
        self.leaf_dead = []
        self.offset = 0
        self.total = 0
        self.trace = []
        self.stopped = False

    # helpers -------------------------------------------------------------------
    def live(self):
        """Occupied slots, dead paths included."""
        return [s for s in range(self.L) if self.paths[s] is not None]

    def alive(self):
        return [s for s in self.live() if self.paths[s].alive]

    def kind(self, start, size):
        node = self.frozen[start:start + size]
        if all(node):
            return "rate0"
        if size <= 32:
            if not any(node):
                return "rate1"
            if size >= 2 and all(node[:-1]) and not node[-1]:
                return "rep"
            if size >= 4 and node[0] and not any(node[1:]):
                return "spc"
        return None

    def update(self, costs):
        for s in self.live():
            path = self.paths[s]
            path.metric = min(METRIC_MAX, path.metric - self.offset + costs[s])
        self.offset = 0

    def split(self, costs, leaf, step, apply):
        """costs[s] = (D of candidate 2s, D of candidate 2s + 1)."""
        candidates = []
        for s in self.live():
            path = self.paths[s]
            for choice in (0, 1):
                value = min(METRIC_MAX, path.metric - self.offset + costs[s][choice])
                candidates.append((value, 2 * s + choice))
        candidates.sort()
        chosen = candidates[:self.L]
        new_paths = [None] * self.L
        record = []
        for j, (value, index) in enumerate(chosen):
            parent = self.paths[index // 2]
            child = copy.deepcopy(parent)
            child.metric = value
            apply(child, index % 2)
            new_paths[j] = child
            record.append((j, index // 2, index, value))
        self.paths = new_paths
        self.offset = chosen[0][0]
        self.total += chosen[0][0]
        self.trace.append(("sort", leaf, step, tuple(
            (j, parent, index, value - self.offset, new_paths[j].alive)
            for j, parent, index, value in record), ()))
        if not self.alive():
            self.stopped = True

    # leaves --------------------------------------------------------------------
    def leaf(self, depth, start, size, kind):
        leaf = (start, size, kind)
        if kind == "rate0":
            costs = {}
            for s in self.live():
                alpha = self.paths[s].alpha[depth]
                costs[s] = sum(-a for a in alpha if a < 0)
                self.paths[s].bits = [0] * size
            self.update(costs)
            return

        if kind == "rep":
            costs = {}
            for s in self.live():
                alpha = self.paths[s].alpha[depth]
                costs[s] = (sum(-a for a in alpha if a < 0), sum(a for a in alpha if a > 0))

            def apply(path, choice):
                path.bits = [choice] * size
            self.split(costs, leaf, 1, apply)
            return

        for s in self.live():
            path = self.paths[s]
            alpha = path.alpha[depth]
            path.bits = [hard(a) for a in alpha]
            path.order = sorted(range(size), key=lambda i: (abs(alpha[i]), i))

        if kind == "rate1":
            for step in range(1, min(self.L - 1, size) + 1):
                if self.stopped:
                    return
                costs = {}
                for s in self.live():
                    path = self.paths[s]
                    costs[s] = (0, abs(path.alpha[depth][path.order[step - 1]]))

                def apply(path, choice, step=step):
                    if choice:
                        path.bits[path.order[step - 1]] ^= 1
                self.split(costs, leaf, step, apply)
            return

        costs = {}
        for s in self.live():
            path = self.paths[s]
            first = path.order[0]
            if sum(path.bits) % 2:
                path.bits[first] ^= 1
                costs[s] = abs(path.alpha[depth][first])
            else:
                costs[s] = 0
        self.update(costs)
        for step in range(2, min(self.L, size) + 1):
            if self.stopped:
                return
            costs = {}
            for s in self.live():
                path = self.paths[s]
                alpha = path.alpha[depth]
                first = path.order[0]
                this = path.order[step - 1]
                if path.bits[first] == hard(alpha[first]):
                    cost = abs(alpha[this]) + abs(alpha[first])
                else:
                    cost = abs(alpha[this]) - abs(alpha[first])
                costs[s] = (0, cost)

            def apply(path, choice, step=step):
                if choice:
                    path.bits[path.order[step - 1]] ^= 1
                    path.bits[path.order[0]] ^= 1
            self.split(costs, leaf, step, apply)

    def crc(self, start, size, kind):
        tables = self.tables
        killed = []
        changed = False
        for s in self.live():
            path = self.paths[s]
            if kind == "rep":
                u = [0] * (size - 1) + [path.bits[0]]
            elif kind == "rate0":
                u = [0] * size
            else:
                u = transform(path.bits)
            entries = [(self.entry[p], u[p - start]) for p in range(start, start + size)
                       if p in self.entry]
            for j, bit in entries:
                path.info[j] = bit
                if not tables.is_crc[j] and bit:
                    path.acc ^= int(tables.column[j])
            before = path.alive
            for j, bit in entries:
                if not tables.is_crc[j]:
                    continue
                t = int(tables.index[j])
                expected = (path.acc >> t) & 1
                if self.dci and t >= 8:
                    for r, rnti in enumerate(self.rntis):
                        if bit != expected ^ ((rnti >> (23 - t)) & 1):
                            path.alive &= ~(1 << r)
                elif bit != expected:
                    path.alive = 0
            if before and not path.alive:
                killed.append(s)
            elif path.alive != before:
                changed = True
        leaf = (start, size, kind)
        if killed or changed:
            state = tuple((s, s, -1, self.paths[s].metric - self.offset, self.paths[s].alive)
                          for s in self.live())
            self.trace.append(("kill" if killed else "mask", leaf, 0, state, tuple(killed)))
        if not self.alive():
            self.stopped = True

    # tree ----------------------------------------------------------------------
    def node(self, depth, start, size):
        if self.stopped:
            return
        kind = self.kind(start, size)
        if kind is not None:
            self.leaf(depth, start, size, kind)
            if self.stopped:
                return
            self.crc(start, size, kind)
            self.leaf_alive.append(len(self.alive()))
            self.leaf_dead.append(len(self.live()) - len(self.alive()))
            return
        half = size // 2
        for s in self.live():
            path = self.paths[s]
            a = path.alpha[depth]
            path.alpha[depth + 1] = [
                (1 if (a[i] < 0) == (a[i + half] < 0) else -1) * min(abs(a[i]), abs(a[i + half]))
                for i in range(half)]
        self.node(depth + 1, start, half)
        if self.stopped:
            return
        for s in self.live():
            path = self.paths[s]
            path.left[depth + 1] = path.bits
            a = path.alpha[depth]
            beta = path.bits
            path.alpha[depth + 1] = [
                saturate(a[i + half] - a[i] if beta[i] else a[i + half] + a[i])
                for i in range(half)]
        self.node(depth + 1, start + half, half)
        if self.stopped:
            return
        for s in self.live():
            path = self.paths[s]
            left = path.left.pop(depth + 1)
            right = path.bits
            path.bits = [left[i] ^ right[i] for i in range(half)] + right

    def run(self):
        self.node(0, 0, self.tables.N)
        if self.stopped:
            return None
        best = min(self.alive(), key=lambda s: (self.paths[s].metric, s))
        path = self.paths[best]
        # reported metric: every normalization added back, saturated
        reported = min(METRIC_MAX, path.metric - self.offset + self.total)
        return best, reported, path.alive, path.info
