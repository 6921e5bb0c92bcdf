# ---------------------------------------------------------------------------
# test_scl_alive.py : SCL jobs that end with several alive paths
# ---------------------------------------------------------------------------
import cocotb
import numpy as np

from alive_words import (alive_at_end, channel_llrs, dead_below_choice, decoded_word,
                         ends_with_alive, find_input, metric_tie)
from scl_env import JOB_DCI, ST_OK, Job, SclBench, check_job
from unit_harness import Watchdog

CYCLES_PER_JOB = 4000


def alive_job(word_input, list_size, name):
    job = Job(JOB_DCI, word_input.log2n, word_input.K, word_input.E, list_size,
              list(word_input.rntis), channel_llrs(word_input), name=name)
    job.prepare()
    job.sent_payload = None
    job.sent_index = None
    job.word_input = word_input
    return job


# ===========================================================================
# Checks on the engine's own list
# ===========================================================================
def final_event(job):
    if not job.events:
        raise AssertionError(f"{job.name}: no list event seen")
    return job.events[-1]


def chosen_by_rule(job):
    """Slot, metric and alive mask of the alive path of smallest metric in
    the engine's last list, the lowest slot on a tie."""
    _, paths, dead = final_event(job)
    alive = [(metric, slot, mask) for slot, _, _, metric, mask in paths
             if not (dead >> slot) & 1]
    if not alive:
        raise AssertionError(f"{job.name}: no alive path in the engine's last list")
    metric, slot, mask = min(alive)
    return slot, metric, mask


def check_selection(job, log):
    """The reported word is a CRC-valid word of the input for the RNTI of
    the lowest alive bit of the rule's path, and no dead path was chosen."""
    word_input = job.word_input
    result = job.result
    assert result["status"] == ST_OK and result["found"] == 1, (job.name, result)

    _, paths, dead = final_event(job)
    living = [slot for slot, *_ in paths if not (dead >> slot) & 1]
    assert len(living) == alive_at_end(job.expected) >= 2, (job.name, paths, dead)
    slot, metric, mask = chosen_by_rule(job)
    lowest = (mask & -mask).bit_length() - 1
    assert result["rnti_index"] == lowest, (job.name, result["rnti_index"], mask)
    assert slot == job.expected.slot, (job.name, slot, job.expected.slot)

    A = word_input.K - 24
    payload = np.array([(result["payload"] >> i) & 1 for i in range(A)], dtype=np.uint8)
    assert word_input.word_of(payload) is not None, (job.name, "payload not among the words")
    assert decoded_word(word_input, job.expected) is not None, job.name

    dead_metrics = [m for s, _, _, m, _ in paths if (dead >> s) & 1]
    log.info("%s: %d alive and %d dead at the end, slot %d chosen at metric %d (reported %d), "
             "RNTI index %d, dead metrics %s", job.name, len(living), len(paths) - len(living),
             slot, metric, result["metric"], result["rnti_index"], dead_metrics)
    return slot, metric, dead_metrics


async def run_alive(dut, bench, jobs):
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = 0
    for job in jobs:
        await bench.run(job)
        if check_job(job, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


# ===========================================================================
# Every count of alive paths at the end
# ===========================================================================
@cocotb.test()
@cocotb.parametrize(list_size=[2, 4, 8])
async def test_alive_counts(dut, list_size):
    """Two to L alive paths at the end of the code: the engine's list equals
    the model's event by event, and it reports the alive path of smallest
    metric with the RNTI of its lowest alive bit."""
    rng = np.random.default_rng(200 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()

    jobs = []
    for alive in range(2, list_size + 1):
        seed, word_input, _ = find_input(
            list_size, lambda r, alive=alive: ends_with_alive(r, list_size, alive))
        jobs.append(alive_job(word_input, list_size, f"L={list_size} alive={alive} seed {seed}"))
    await run_alive(dut, bench, jobs)

    ties = 0
    for job in jobs:
        check_selection(job, dut._log)
        ties += int(metric_tie(job.expected))
    assert ties, "no job ended with alive paths of equal metric"


# ===========================================================================
# A dead path of smaller metric at the end
# ===========================================================================
@cocotb.test()
@cocotb.parametrize(list_size=[4, 8])
async def test_dead_below_alive(dut, list_size):
    """Two or more alive paths at the end and a dead path whose metric is
    smaller than theirs: the alive path of smallest metric is reported."""
    rng = np.random.default_rng(210 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()

    def accept(result):
        return (result.found and not result.early_stop and alive_at_end(result) >= 2
                and dead_below_choice(result))

    seed, word_input, _ = find_input(list_size, accept)
    job = alive_job(word_input, list_size, f"dead below L={list_size} seed {seed}")
    await run_alive(dut, bench, [job])
    _, metric, dead_metrics = check_selection(job, dut._log)
    assert dead_metrics and min(dead_metrics) < metric, (job.name, metric, dead_metrics)
