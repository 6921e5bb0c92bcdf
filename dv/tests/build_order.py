# ---------------------------------------------------------------------------
# build_order.py : code-construction build order and wait bounds
# ---------------------------------------------------------------------------
from dataclasses import dataclass, field

from tb.defs import D

# build waits of the code-construction unit specification, section 8
BUILD_CYCLES = 100
UCI_BUILD_CYCLES = 120
LONG_GAP = 740
SCL_WAIT_LONG = (2, UCI_BUILD_CYCLES + BUILD_CYCLES)
SCL_WAIT_SHORT = (3, 2 * UCI_BUILD_CYCLES + BUILD_CYCLES)
UCI_WAIT_LONG = (5, UCI_BUILD_CYCLES + 4 * BUILD_CYCLES)
UCI_WAIT_ANY = (7, UCI_BUILD_CYCLES + 6 * BUILD_CYCLES)
# a UCI request goes before the offered build after this many of its kind
AGED_BP_BUILDS = 2
AGED_SCL_BUILDS = 4

# an SCL request is raised in the cycle after its commit, and the probe's
# commit stamp may lie a cycle off
COMMIT_SKEW = 2

TARGET_NAMES = {D.CC_TARGET_SCL: "SCL0", D.CC_TARGET_BP: "BP", D.CC_TARGET_UCI: "UCI",
                D.CC_TARGET_SCL1: "SCL1"}
SCL_TARGETS = (D.CC_TARGET_SCL, D.CC_TARGET_SCL1)


def uci_bound(shortest_gap):
    """(builds, cycles) that a UCI request may wait, from the shortest time D
    between two SCL build requests of one engine (None: D of 740 or more)."""
    return UCI_WAIT_LONG if shortest_gap is None or shortest_gap >= LONG_GAP else UCI_WAIT_ANY


def scl_bound(shortest_gap):
    """(builds, cycles) that an SCL request may wait."""
    return SCL_WAIT_LONG if shortest_gap is None or shortest_gap >= LONG_GAP else SCL_WAIT_SHORT


@dataclass
class Build:
    target: int
    taken: int
    writes: list = field(default_factory=list)
    # cycle in which the request was raised, where the probes tell it
    raised: int = None
    engine_commit: int = None

    @property
    def name(self):
        return TARGET_NAMES.get(self.target, str(self.target))

    @property
    def last_write(self):
        return self.writes[-1] if self.writes else None


@dataclass
class Wait:
    """One request from its raise to its take."""

    build: Build
    raised: int
    taken: int
    builds: int
    passed: list
    in_progress: Build = None

    @property
    def cycles(self):
        return self.taken - self.raised


class BuildOrder:
    """The code-construction target sequence of one test, taken from the
    probe's request takes and table writes and the scheduler's commits,
    with the rank rule of the code-construction unit checked at every take.

    SCL requests are raised by commits, so an SCL build's raise is the
    commit of its engine in the same order. A UCI request is raised in the
    first cycle of uci_cc_req_valid after the previous UCI take. BP requests
    are seen only while the scheduler offers them."""

    def __init__(self, probe, commits, first=0):
        self.probe = probe
        self.first = first
        self.builds = [Build(target=target, taken=cycle) for cycle, target in probe.takes
                       if cycle >= first]
        self.violations = []
        self._attach_writes()
        self._attach_scl_raises([(cycle, engine) for cycle, engine, _ in commits.commits
                                 if cycle >= first - COMMIT_SKEW])
        self._attach_uci_raises()

    # -------------------------------------------------------------------------
    # Sequence
    # -------------------------------------------------------------------------
    def _attach_writes(self):
        builds = self.builds
        index = -1
        for cycle, target in self.probe.table_log:
            if cycle < self.first:
                continue
            while index + 1 < len(builds) and builds[index + 1].taken < cycle:
                index += 1
            if index < 0:
                self.violations.append(f"cycle {cycle}: table write for "
                                       f"{TARGET_NAMES.get(target)} before any request was taken")
                continue
            owner = builds[index]
            if owner.target != target and index > 0 and builds[index - 1].target == target \
                    and not owner.writes:
                owner = builds[index - 1]
            if owner.target != target:
                self.violations.append(f"cycle {cycle}: table write for "
                                       f"{TARGET_NAMES.get(target)} in the build of "
                                       f"{owner.name} taken at {owner.taken}")
                continue
            owner.writes.append(cycle)
        for build in builds[:-1]:
            if not build.writes:
                self.violations.append(f"{build.name} request taken at {build.taken} wrote no "
                                       "table")

    def _attach_scl_raises(self, commits):
        for engine, target in enumerate(SCL_TARGETS):
            raises = [cycle for cycle, lane in commits if lane == engine]
            takes = [build for build in self.builds if build.target == target]
            for build, raised in zip(takes, raises):
                build.raised = raised
                build.engine_commit = raised
            if len(takes) > len(raises):
                self.violations.append(f"{TARGET_NAMES[target]}: {len(takes)} builds taken for "
                                       f"{len(raises)} commits")

    def _attach_uci_raises(self):
        previous = None
        for build in self.builds:
            if build.target != D.CC_TARGET_UCI:
                continue
            span = next((span for span in self.probe.uci_builds
                         if span.first <= build.taken <= span.last), None)
            start = span.first if span is not None else build.taken
            if previous is not None:
                start = max(start, previous + 1)
            build.raised = start
            previous = build.taken

    def scl_commits(self, engine):
        target = SCL_TARGETS[engine]
        return [build.engine_commit for build in self.builds
                if build.target == target and build.engine_commit is not None]

    def shortest_scl_gap(self, commits):
        """The shortest time between two commits of one engine, which raise
        its SCL build requests."""
        gaps = []
        for engine in (0, 1):
            stamps = sorted(cycle for cycle, lane, _ in commits.commits
                            if lane == engine and cycle >= self.first)
            gaps += [later - earlier for earlier, later in zip(stamps, stamps[1:])]
        return min(gaps) if gaps else None

    def offered_bp(self, cycle):
        return any(span.kind == D.CC_TARGET_BP and span.first <= cycle <= span.last
                   for span in self.probe.builds)

    def taken_between(self, targets, first, last):
        """Builds of `targets` taken from cycle `first` to cycle `last`."""
        return sum(1 for build in self.builds
                   if build.target in targets and first <= build.taken <= last)

    def bp_taken_between(self, first, last):
        return self.taken_between((D.CC_TARGET_BP,), first, last)

    def aged(self, uci, cycle):
        """(against SCL, against BP) for a UCI request waiting at a take in `cycle`."""
        return (self.taken_between(SCL_TARGETS, uci.raised, cycle - 1) >= AGED_SCL_BUILDS,
                self.taken_between((D.CC_TARGET_BP,), uci.raised, cycle - 1) >= AGED_BP_BUILDS)

    def in_progress(self, cycle):
        """The build taken before `cycle` whose tables were still written at it."""
        before = [build for build in self.builds if build.taken < cycle]
        if before and before[-1].last_write is not None and before[-1].last_write >= cycle:
            return before[-1]
        return None

    def wait_of(self, build):
        if build.raised is None:
            return None
        passed = [other for other in self.builds
                  if build.raised <= other.taken < build.taken]
        current = self.in_progress(build.raised)
        count = len(passed) + (1 if current is not None else 0)
        return Wait(build=build, raised=build.raised, taken=build.taken, builds=count,
                    passed=passed, in_progress=current)

    # -------------------------------------------------------------------------
    # Rank rule
    # -------------------------------------------------------------------------
    def waiting(self, cycle, targets, before=0):
        """Requests of `targets` raised by cycle `cycle` - `before` and taken after `cycle`."""
        return [build for build in self.builds
                if build.target in targets and build.raised is not None
                and build.raised <= cycle - before and build.taken > cycle]

    def check_rank(self):
        """Checks every take against the rank table; returns the number of
        takes at which another request was waiting."""
        contested = 0
        for build in self.builds:
            cycle = build.taken
            scl_waiting = self.waiting(cycle, SCL_TARGETS, COMMIT_SKEW)
            uci_waiting = [other for other in self.waiting(cycle, (D.CC_TARGET_UCI,), 1)
                           if other is not build]
            if scl_waiting or uci_waiting or (build.target != D.CC_TARGET_BP
                                              and self.offered_bp(cycle)):
                contested += 1
            if build.target == D.CC_TARGET_BP and scl_waiting:
                self.violations.append(
                    f"cycle {cycle}: BP build taken while "
                    + ", ".join(f"{other.name} (committed at {other.raised})"
                                for other in scl_waiting) + " waits")
            if build.target == D.CC_TARGET_UCI and build.raised is not None:
                against_scl, against_bp = self.aged(build, cycle)
                if scl_waiting and not against_scl:
                    self.violations.append(
                        f"cycle {cycle}: UCI build taken while {scl_waiting[0].name} "
                        f"(committed at {scl_waiting[0].raised}) waits, before its "
                        f"{AGED_SCL_BUILDS}th SCL build")
                elif not scl_waiting and self.offered_bp(cycle) and not against_bp:
                    self.violations.append(
                        f"cycle {cycle}: UCI build taken over an offered BP request before "
                        f"its {AGED_BP_BUILDS}nd BP build since its raise at {build.raised}")
            if build.target in SCL_TARGETS and build.raised is not None:
                older = [other for other in scl_waiting
                         if other.raised < build.raised - COMMIT_SKEW]
                if older:
                    self.violations.append(
                        f"cycle {cycle}: {build.name} build (committed at {build.raised}) "
                        f"taken before the older {older[0].name} (committed at "
                        f"{older[0].raised})")
            for uci in uci_waiting:
                against_scl, against_bp = self.aged(uci, cycle)
                if (build.target in SCL_TARGETS and against_scl) or \
                        (build.target == D.CC_TARGET_BP and against_bp):
                    self.violations.append(
                        f"cycle {cycle}: {build.name} build taken while the UCI request raised "
                        f"at {uci.raised} waits aged against it")
        return contested

    def check_built(self):
        """The tables of a request are written at most a build's time after its take."""
        for build in self.builds[:-1]:
            limit = UCI_BUILD_CYCLES if build.target == D.CC_TARGET_UCI else BUILD_CYCLES
            if build.last_write is not None and build.last_write - build.taken > limit:
                self.violations.append(f"{build.name} build taken at {build.taken}: last table "
                                       f"write at {build.last_write}, more than {limit} cycles")

    def check_scl_waits(self, shortest_gap=None):
        """An SCL request waits for the build in progress and for the other
        engine's SCL build raised before it, and for a UCI build only where
        SCL requests come less than LONG_GAP apart; returns the waits."""
        most_builds, most_cycles = scl_bound(shortest_gap)
        uci_allowed = shortest_gap is not None and shortest_gap < LONG_GAP
        waits = []
        for build in self.builds:
            if build.target not in SCL_TARGETS or build.raised is None:
                continue
            wait = self.wait_of(build)
            waits.append(wait)
            # a take within the skew may precede the request itself, and then
            # stands for the build in progress
            early = [passed for passed in wait.passed
                     if passed.taken <= build.raised + COMMIT_SKEW]
            later = [passed for passed in wait.passed if passed not in early]
            if early:
                wait.builds = len(later) + 1
                wait.in_progress = early[-1]
            other = [passed for passed in later
                     if not (passed.target in SCL_TARGETS and passed.target != build.target
                             and passed.raised is not None
                             and passed.raised <= build.raised + COMMIT_SKEW)
                     and not (uci_allowed and passed.target == D.CC_TARGET_UCI)]
            if other or wait.builds > most_builds \
                    or wait.cycles > most_cycles + COMMIT_SKEW:
                names = ", ".join(f"{passed.name} at {passed.taken}" for passed in wait.passed)
                self.violations.append(
                    f"{build.name} request committed at {build.raised}, taken at {build.taken} "
                    f"({wait.cycles} cycles) after {wait.builds} builds (in progress "
                    f"{wait.in_progress.name if wait.in_progress else 'none'}; taken ahead: "
                    f"{names or 'none'})")
        return waits

    def uci_waits(self):
        return [self.wait_of(build) for build in self.builds
                if build.target == D.CC_TARGET_UCI and build.raised is not None]

    def sequence_text(self, first, last):
        return " ".join(f"{build.name}@{build.taken}" for build in self.builds
                        if first <= build.taken <= last)

    def raise_violations(self, what):
        if self.violations:
            shown = "; ".join(self.violations[:6])
            raise AssertionError(f"{what}: {len(self.violations)} build-order faults: {shown}")
