# ---------------------------------------------------------------------------
# test_top_occ_visible.py : occasion member rejected with ERR_OCC_VISIBLE
# ---------------------------------------------------------------------------
import cocotb

from occasion import member, share_buffer
from tb.defs import D
from tb.env import TopTest, run
from tmg_model.layout import RING_HP, Record

# position: (key, OCC_CNT of its own OCC_START or 0, RNTIs)
MEMBERS = [("A", 8, [0x1111]), ("B", 7, [0x2222, 0x3333]), ("B", 0, [0x2222]),
           ("C", 6, [0x4444]), ("C", 0, [0x5555]), ("C", 0, [0x4444, 0x6666]),
           ("B", 3, [0x7777]), ("B", 0, [0x1111, 0x6666])]


class OccasionMemberRejected(TopTest):
    """Eight descriptors made visible by one PI write, so the fetches see 8
    down to 1 visible. Members at positions 3 and 6 carry their own
    OCC_START with counts of 6 and 3 and fail ERR_OCC_VISIBLE at their own
    fetch. The scan grouped them as if the check passed, so position 6
    keeps 0x7777 in the union of position 1's group and position 7 starts a
    new group, and position 3 leads a group without a decode outcome, whose
    followers 4 and 5 decode alone. The expected records follow that rule,
    each decode computed by the model with the RNTIs the rule gives, and
    the block model's own prediction must equal them. The test runs first in its simulation, so the outcome cache holds no entry
    from an earlier test."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        shape = dict(log2n=8, list_log2=3, agg=1)
        bases = {"A": jobs.dci(64, 216, rntis=[0x1111], cce=0, label="key A", **shape),
                 "B": jobs.dci(64, 216, rntis=[0x1111], cce=8, label="key B", **shape),
                 "C": jobs.dci(64, 216, rntis=[0x5555], cce=16, label="key C", **shape)}
        for base in bases.values():
            share_buffer(fw, [base])
        occasion = []
        for position, (key, count, rntis) in enumerate(MEMBERS):
            job = member(jobs, bases[key], rntis, label=f"position {position}, key {key}")
            job.desc.occ_start = int(count > 0)
            job.desc.occ_cnt = count
            occasion.append(job)
        await fw.submit_group(RING_HP, occasion)

        entries = [next(e for e in env.scoreboard.expected[RING_HP] if e.job is job)
                   for job in occasion]
        model = fw.model

        def decoded(position, rntis):
            desc = occasion[position].desc
            outcome = model.decode(desc, rntis)
            base = Record(ring=RING_HP, seq=entries[position].seq, tag=desc.tag)
            return model.member_record(base, desc, outcome), outcome

        wanted = {}
        wanted[0], _ = decoded(0, [0x1111])
        wanted[1], group_b = decoded(1, [0x2222, 0x3333, 0x7777])
        wanted[2] = model.member_record(Record(ring=RING_HP, seq=entries[2].seq,
                                               tag=occasion[2].desc.tag),
                                        occasion[2].desc, group_b)
        wanted[2].follower = 1
        wanted[2].leader = occasion[1].notes["slot"]
        for position in (3, 6):
            wanted[position] = Record(ring=RING_HP, seq=entries[position].seq,
                                      tag=occasion[position].desc.tag,
                                      status=D.ST_ERR_OCC_VISIBLE)
        wanted[4], _ = decoded(4, [0x5555])
        wanted[5], _ = decoded(5, [0x4444, 0x6666])
        wanted[7], _ = decoded(7, [0x1111, 0x6666])

        found = {position for position, record in wanted.items() if record.found}
        if found != {0, 4, 7} or group_b.found:
            raise AssertionError(f"the model decodes positions {sorted(found)}, the case needs "
                                 "0, 4 and 7")
        differences = [position for position, entry in enumerate(entries)
                       if entry.record.same_fields(wanted[position])]
        if differences:
            raise AssertionError("the block model's grouping differs from the rule at positions "
                                 f"{differences}")
        await fw.wait_records(100_000)
        await env.finish()


@cocotb.test()
async def occasion_member_rejected(dut):
    await run(OccasionMemberRejected)
