# ---------------------------------------------------------------------------
# test_top_scl_alive.py : SCL jobs that end with several alive paths
# ---------------------------------------------------------------------------
from collections import Counter

import cocotb
import numpy as np

from alive_words import (alive_at_end, dead_below_choice, ends_with_alive, find_input,
                         final_paths, metric_tie)
from tb.engine_probes import SCL_INSTANCES, DeadWatch
from tb.env import TopTest, run
from tb.jobs import Job
from tmg_model.layout import (ENGINE_SCL, ENGINE_SCL1, RING_HP, ST_OK, TERM_CRC, TYPE_DCI,
                              Descriptor)

LIST_SIZES = (2, 4, 8)


def word_job(jobs, word_input, list_size, label):
    rntis = list(word_input.rntis)
    desc = Descriptor(type=TYPE_DCI, K=word_input.K, E=word_input.E, log2n=word_input.log2n,
                      list_log2=list_size.bit_length() - 1, term=TERM_CRC,
                      tag=jobs.next_tag(), rnti_cnt=len(rntis),
                      rntis=rntis + [0] * (4 - len(rntis)))
    llr = np.asarray(word_input.llr, dtype=np.int8).tobytes()
    job = Job(desc=desc, llr=llr, label=label)
    job.notes["words"] = word_input
    return job


# ===========================================================================
# Several alive paths at the end
# ===========================================================================
class AlivePathsAtEnd(TopTest):
    """BP-off DCI candidates (K = 36, E = N = 64) whose LLRs leave two to L
    CRC-valid words alive at the end of the code, at L = 2, 4 and 8, and one
    at L = 4 and 8 whose list ends with a dead path of smaller metric than
    every alive path. The cases are chosen with the bit-exact model. Each
    record must be the model's, report a word of the input that passes its
    CRC with the record's RNTI, with the metric and RNTI index of the alive
    path of smallest metric (the lowest slot on a tie), and each engine
    must end every job with the model's number of dead paths."""

    max_cycles = 150_000

    def cases(self):
        chosen = []
        for list_size in LIST_SIZES:
            for alive in range(2, list_size + 1):
                seed, word_input, result = find_input(
                    list_size, lambda r, size=list_size, alive=alive: ends_with_alive(r, size, alive),
                    first_seed=1000 * list_size)
                chosen.append((word_input, result, list_size,
                               f"L{list_size} {alive} alive, seed {seed}"))
        for list_size in (4, 8):
            seed, word_input, result = find_input(
                list_size, lambda r: (r.found and not r.early_stop and alive_at_end(r) >= 2
                                      and dead_below_choice(r)),
                first_seed=20 + list_size)
            chosen.append((word_input, result, list_size,
                           f"L{list_size} dead path below the alive ones, seed {seed}"))
        return chosen

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        watches = [DeadWatch(env.dut, instance) for instance in SCL_INSTANCES]
        if not all(watch.available for watch in watches):
            raise AssertionError("no SCL dead marks in this top")

        chosen = self.cases()
        batch = [(word_job(jobs, word_input, size, label), result)
                 for word_input, result, size, label in chosen]
        await fw.submit(RING_HP, [job for job, _ in batch])
        await env.finish()

        ties = 0
        for job, result in batch:
            self.check_record(job, result)
            ties += int(metric_tie(result))
        if not ties:
            raise AssertionError("no case ends with alive paths of equal metric")

        expected = Counter((job.desc.list_size, len(final_paths(result)) - alive_at_end(result))
                           for job, result in batch)
        seen = Counter((dead_job.list_size, dead_job.final) for watch in watches
                       for dead_job in watch.jobs if dead_job.final is not None)
        if seen != expected:
            raise AssertionError(f"dead paths at the end (L, dead): engines {sorted(seen.items())}"
                                 f", model {sorted(expected.items())}")
        self.logger.info(f"dead paths at the end (L, dead): {sorted(seen.items())}")

    def check_record(self, job, result):
        record = env_record(self.env, job)
        word_input = job.notes["words"]
        if record.status != ST_OK or not record.found or \
                record.engine not in (ENGINE_SCL, ENGINE_SCL1):
            raise AssertionError(f"{job.label}: status {record.status:#x}, found {record.found}, "
                                 f"engine {record.engine}")

        # the path that the selection rule gives in the model's last list
        paths = final_paths(result)
        alive = [(path.metric, path.slot, path.alive) for path in paths if not path.dead]
        metric, slot, mask = min(alive)
        lowest = (mask & -mask).bit_length() - 1
        if slot != result.slot or record.rnti_idx != lowest or record.metric != result.metric:
            raise AssertionError(f"{job.label}: rule slot {slot} (model {result.slot}), RNTI "
                                 f"index {record.rnti_idx} for mask {mask:#x}, metric "
                                 f"{record.metric} (model {result.metric})")
        if dead_below_choice(result) and \
                not any(path.dead and path.metric < metric for path in paths):
            raise AssertionError(f"{job.label}: no dead path below the chosen one")

        A = word_input.K - 24
        payload = np.array(record.payload[:A], dtype=np.uint8)
        rnti = word_input.rntis[record.rnti_idx]
        if record.rnti != rnti or word_input.word_of(payload) is None:
            raise AssertionError(f"{job.label}: RNTI {record.rnti:#06x} or payload not among the "
                                 "words sent")
        self.logger.info(f"{job.label}: {len(alive)} alive of {len(paths)}, slot {slot} at "
                         f"metric {metric} chosen, record metric {record.metric}, RNTI index "
                         f"{record.rnti_idx}, engine {record.engine}")


def env_record(env, job):
    record = env.scoreboard.matched_record(RING_HP, job.notes["seq"])
    if record is None:
        raise AssertionError(f"{job.label}: no record")
    return record


@cocotb.test()
async def alive_paths_at_end(dut):
    await run(AlivePathsAtEnd)
