# ---------------------------------------------------------------------------
# engines.py : SCL engine helpers for the two-engine tests
# ---------------------------------------------------------------------------
from tb.defs import D
from tmg_model.layout import RING_HP, RING_NP, SCL_ENGINES

SCL0 = 0
SCL1 = 1
NAMES = ("SCL0", "SCL1")
CODE = {SCL0: D.ENG_SCL, SCL1: D.ENG_SCL1}
ONLY = {SCL0: 0x1, SCL1: 0x2}
BOTH = 0x3


async def set_scl_enable(fw, value, strb=0xF, expected=None):
    """Writes SCL_EN and compares its read-back with the model; returns the
    cycle in which the write completed."""
    await fw.write_reg(D.REG_SCL_EN, value, strb=strb)
    cycle = fw.monitor.cycle
    wanted = fw.model.apb_read(D.REG_SCL_EN)[0]
    if expected is not None and wanted != expected:
        raise AssertionError(f"the model holds SCL_EN {wanted:#x} after writing {value:#x}, the "
                             f"test expects {expected:#x}")
    readback = await fw.read_reg(D.REG_SCL_EN)
    if readback != wanted:
        raise AssertionError(f"SCL_EN reads {readback:#x} after writing {value:#x} with strobes "
                             f"{strb:#x}, expected {wanted:#x}")
    return cycle


async def wait_until(env, predicate, limit, what):
    start = env.monitor.cycle
    while not predicate():
        if env.monitor.cycle - start > limit:
            raise AssertionError(f"{what}: not seen within {limit} cycles")
        await env.cycles(1)
    return env.monitor.cycle


def running(probe, engine):
    """Jobs that `engine` has accepted and not yet answered."""
    return [job for job in probe.jobs_of(engine) if job.result is None]


def overlap(probe):
    """Cycles in which both engines held an accepted job without a result."""
    spans = [[(job.accepted, job.result) for job in probe.jobs_of(engine)
              if job.result is not None] for engine in (SCL0, SCL1)]
    return sum(max(0, min(end0, end1) - max(start0, start1))
               for start0, end0 in spans[0] for start1, end1 in spans[1])


def scl_records(env, rings=(RING_HP, RING_NP)):
    """(entry, record) of every matched record completed by an SCL engine
    itself, followers left out."""
    return [(entry, record) for ring in rings for entry, record in env.scoreboard.matched[ring]
            if record.engine in SCL_ENGINES and not record.follower]


def check_commits_started(env, probe, what):
    """A committed job always starts on its engine, so with no abort every
    commit to an engine is followed by exactly one job accepted by it."""
    commits = env.commits
    commits.check()
    for engine in (SCL0, SCL1):
        started = len(probe.jobs_of(engine))
        if commits.count(engine) != started:
            raise AssertionError(f"{what}: {commits.count(engine)} commits to {NAMES[engine]}, "
                                 f"{started} jobs started on it")


def check_engine_tally(env, probe, what):
    """With no retry or abort, every SCL result of an engine completes one
    job, whose record names that engine."""
    for engine in (SCL0, SCL1):
        results = [job for job in probe.jobs_of(engine) if job.result is not None]
        records = [record for _, record in scl_records(env) if record.engine == CODE[engine]]
        if len(results) != len(records) or len(probe.jobs_of(engine)) != len(results):
            raise AssertionError(f"{what}: {NAMES[engine]} started {len(probe.jobs_of(engine))} "
                                 f"jobs and answered {len(results)}, and {len(records)} records "
                                 f"carry ENGINE {CODE[engine]}")


def engine_summary(env, probe):
    seen = env.scoreboard.engines_seen()
    return (f"records by ENGINE {dict(sorted(seen.items()))}; jobs started SCL0 "
            f"{len(probe.jobs_of(SCL0))}, SCL1 {len(probe.jobs_of(SCL1))}; both engines busy "
            f"for {overlap(probe)} cycles")


def check_choices(env, probe, margin=3):
    """Checks each commit against the choice rule of the interface
    specification, section 3.8: an enabled engine whose next-job buffer is
    free, an idle one first, then the one whose job started earlier, and
    SCL0 on a tie. Commits within `margin` cycles of a start, a result or an
    SCL_EN write are left out, as the probe's stamps may lie a cycle off the
    scheduler's view. Returns (checked, left out)."""
    commits = env.commits
    commits.check()
    board = env.scoreboard
    checked = skipped = 0
    events = {engine: [stamp for job in probe.jobs_of(engine)
                       for stamp in (job.accepted, job.result_taken) if stamp not in (None, -1)]
              for engine in (SCL0, SCL1)}
    for cycle, engine, _ in commits.commits:
        near = [stamp for lane in (SCL0, SCL1) for stamp in events[lane]
                if abs(stamp - cycle) <= margin]
        near += [other for other, _, _ in commits.commits
                 if other != cycle and abs(other - cycle) <= margin]
        enabled = board.enables.engines_between(cycle - margin, cycle + margin)
        if near or enabled != board.enables.engines_between(cycle, cycle):
            skipped += 1
            continue
        state = {}
        for lane in (SCL0, SCL1):
            jobs = probe.jobs_of(lane)
            started = sum(1 for job in jobs if job.accepted < cycle)
            waiting = commits.count(lane, last=cycle - 1) - started
            current = [job for job in jobs if job.accepted < cycle
                       and (job.result_taken in (None, -1) or job.result_taken > cycle)]
            free = waiting == 0 and CODE[lane] in enabled
            state[lane] = (free, current[0].accepted if current else None)
        eligible = [lane for lane in (SCL0, SCL1) if state[lane][0]]
        if not eligible:
            raise AssertionError(f"cycle {cycle}: job committed to {NAMES[engine]}, but no "
                                 "enabled engine had a free next-job buffer")
        idle = [lane for lane in eligible if state[lane][1] is None]
        if idle:
            wanted = idle[0]
        else:
            wanted = min(eligible, key=lambda lane: (state[lane][1], lane))
        if engine != wanted:
            raise AssertionError(f"cycle {cycle}: job committed to {NAMES[engine]}; engines "
                                 f"(free buffer, current job started) {state}, so "
                                 f"{NAMES[wanted]} should take it")
        checked += 1
    return checked, skipped
