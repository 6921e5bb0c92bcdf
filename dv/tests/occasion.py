# ---------------------------------------------------------------------------
# occasion.py : blind-search occasions built from candidates
# ---------------------------------------------------------------------------
import dataclasses
import os

from tb.bp_setup import TARGET_LLR_SCALE, THRESHOLD_DB, bp_fields
from tb.jobs import Job

TARGET_CYCLES = 61_440
# extra BP attempts of every BP candidate in the target runs, from the run file
BP_LIST_ENV = "TB_BP_LIST"
# QUANT of every candidate in the target runs, from the run file
QUANT_ENV = "TB_QUANT"
TARGET_LIST_LOG2 = 3
# candidates per aggregation level for each of the two DCI sizes
AGGREGATION = {1: 6, 2: 6, 4: 6, 8: 4, 16: 2}
E_PER_CCE = 108
DCI_K = (48, 64)
CORESET_CCES = 48
UE_RNTI = 0x4601
# the two DCIs for the UE: (K, aggregation level)
UE_DCIS = ((64, 2), (64, 8))


def as_occasion(members):
    """Marks the first member as the occasion start; returns the list."""
    members[0].desc.occ_start = 1
    members[0].desc.occ_cnt = len(members)
    return members


def share_buffer(fw, members):
    """Every member reads the LLR buffer of the first one."""
    address = fw.allocator.take(len(members[0].llr))
    for job in members:
        job.llr_offset = address
    return members


def member(jobs, base, rntis, label="", **fields):
    """Another candidate on the same CCEs, size and LLR buffer as `base`."""
    rntis = list(rntis)
    desc = dataclasses.replace(base.desc, tag=jobs.next_tag(), rnti_cnt=len(rntis),
                               rntis=rntis + [0] * (4 - len(rntis)), occ_start=0, occ_cnt=0)
    for name, value in fields.items():
        setattr(desc, name, value)
    job = Job(desc=desc, llr=base.llr, payload=base.payload, rnti=base.rnti,
              noise_free=base.noise_free, label=label or f"{base.label} for {rntis}")
    job.notes.update({key: value for key, value in base.notes.items() if key == "noise"})
    job.llr_offset = base.llr_offset
    return job


def es_n0_of(E):
    return THRESHOLD_DB[216] if E <= 432 else THRESHOLD_DB[864]


def target_occasion(fw, jobs, rng, grouped, bp_on=True, bp_list=0, quant=0):
    """The 48-candidate occasion of the target.

    Aggregation levels 1 to 16 (E = 108 per CCE) for DCI sizes K = 48 and
    64, BP on with the chosen settings (or off) and L = 8. Two candidates carry a DCI
    for the UE at the Es/N0 where list-8 SCL reaches BLER 1e-3 for their E,
    four carry DCIs for other RNTIs, and the rest carry noise at the same
    Es/N0. Ungrouped, every candidate has a buffer of its own. Grouped, the
    UE-specific and common search spaces overlap: 16 candidates are checked
    again for the common RNTIs on the same CCEs, so 32 decode groups remain.
    With BP on, every candidate carries `bp_list` extra attempts, and every
    candidate has the given QUANT.
    """
    fields = {}
    if bp_on:
        fields = bp_fields(bp_list=bp_list) if bp_list else bp_fields()
    if quant:
        fields["quant"] = 1
    shapes = []
    for K in DCI_K:
        for level, count in AGGREGATION.items():
            for index in range(count):
                cce = (index * level) % CORESET_CCES
                shapes.append((K, level, cce))
    rng.shuffle(shapes)
    ue_slots = [next(i for i, (K, level, _) in enumerate(shapes) if (K, level) == dci)
                for dci in UE_DCIS]
    others = [i for i in range(len(shapes)) if i not in ue_slots]
    foreign = set(rng.sample(others, 4))

    candidates = []
    for index, (K, level, cce) in enumerate(shapes):
        E = E_PER_CCE * level
        es_n0_db = es_n0_of(E)
        common = dict(list_log2=TARGET_LIST_LOG2, cce=cce, agg=level, scale=TARGET_LLR_SCALE,
                      **fields)
        if index in ue_slots:
            job = jobs.dci(K, E, rntis=[UE_RNTI], es_n0_db=es_n0_db,
                           label=f"UE DCI K{K} AL{level}", **common)
        elif index in foreign:
            rnti = jobs.rnti()
            job = jobs.dci(K, E, rntis=[UE_RNTI], tx_rnti=rnti, es_n0_db=es_n0_db,
                           label=f"DCI for {rnti:#06x} K{K} AL{level}", **common)
        else:
            job = jobs.noise(K, E, es_n0_db, rntis=[UE_RNTI], list_log2=TARGET_LIST_LOG2,
                             cce=cce, agg=level, scale=TARGET_LLR_SCALE,
                             label=f"noise K{K} AL{level}", **fields)
        candidates.append(job)

    if grouped:
        # the common search space: the first 16 candidates again, on the same
        # CCEs, for two common RNTIs, replacing 16 UE-only noise candidates
        common_rntis = [0xFFFF, 0xFFFE]
        noise = [job for job in candidates if job.notes.get("noise")]
        drop = set(id(job) for job in noise[-16:])
        kept = [job for job in candidates if id(job) not in drop]
        for job in kept[:16]:
            share_buffer(fw, [job])
        extra = [member(jobs, job, common_rntis, label=f"{job.label}, common search space")
                 for job in kept[:16]]
        candidates = list(kept)
        for position, job in enumerate(extra):
            candidates.insert(2 * position + 1, job)
    return as_occasion(candidates)


def target_quant():
    """QUANT of the target runs: 0, or the run file's value."""
    value = int(os.environ.get(QUANT_ENV, "0"))
    if value not in (0, 1):
        raise ValueError(f"{QUANT_ENV} {value} is neither 0 nor 1")
    return value


def target_bp_list():
    """BP_LIST of the target runs: 0, or the run file's value."""
    value = int(os.environ.get(BP_LIST_ENV, "0"))
    if not 0 <= value <= 3:
        raise ValueError(f"{BP_LIST_ENV} {value} outside 0 to 3")
    return value
