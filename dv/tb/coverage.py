# ---------------------------------------------------------------------------
# coverage.py : cover points C1 to C12 of the verification plan
# ---------------------------------------------------------------------------

from cocotb_coverage.coverage import CoverPoint, coverage_db
from pyuvm import uvm_subscriber

from tmg_model import codecon, scl_fixed
from tmg_model.construct import PUNCTURING, REPETITION, SHORTENING, rate_matching_mode
from tmg_model.layout import (RING_HP, RING_NP, ST_NOT_FOUND, ST_OK, TYPE_DCI, TYPE_PBCH,
                              TYPE_UCI)

from .defs import D

ROOT = "top"
MODES = (PUNCTURING, SHORTENING, REPETITION)

# A decode job at N = 32 always fails ERR_K_N (K is at least 36), and
# puncturing at N = 64 needs E >= 16K/7 >= 83 > N, so these bins stay out.
UNREACHABLE = {
    "C3": [(5, mode) for mode in MODES] + [(6, PUNCTURING)],
}

JOB_RING_BINS = [("DCI", "HP"), ("PBCH", "NP"), ("UCI", "NP"),
                 ("DCI", "NP"), ("PBCH", "HP"), ("UCI", "HP"),
                 ("unknown", "HP"), ("unknown", "NP")]
FIELD_CODES = list(range(D.ST_ERR_TYPE, D.ST_ERR_OCC_VISIBLE + 1))
CODE_BINS = [(log2n, mode) for log2n in range(5, 10) for mode in MODES
             if (log2n, mode) not in UNREACHABLE["C3"]]
LIST_BINS = [(size, early) for size in (1, 2, 4, 8) for early in (False, True)]
LEAF_BINS = ([(scl_fixed.RATE0, size) for size in (1, 2, 4, 8, 16, 32)]
             + [(scl_fixed.RATE1, size) for size in (1, 2, 4, 8, 16, 32)]
             + [(scl_fixed.REPETITION, size) for size in (2, 4, 8, 16, 32)]
             + [(scl_fixed.SPC, size) for size in (4, 8, 16, 32)])
READ_ERROR_BINS = [(target, code) for target in ("llr", "descriptor")
                   for code in ("SLVERR", "DECERR")]


# ===========================================================================
# Cover points
# ===========================================================================
@CoverPoint(f"{ROOT}.c1.job_type_on_ring", bins=JOB_RING_BINS)
def c1_job_ring(item):
    pass


@CoverPoint(f"{ROOT}.c2.field_check_status", bins=FIELD_CODES)
def c2_field_status(status):
    pass


@CoverPoint(f"{ROOT}.c3.log2n_rate_matching", bins=CODE_BINS)
def c3_code(item):
    pass


@CoverPoint(f"{ROOT}.c4.e_at_puncturing_boundary", bins=[True])
def c4_boundary(at_boundary):
    pass


@CoverPoint(f"{ROOT}.c5.list_size_early_stop", bins=LIST_BINS)
def c5_list(item):
    pass


@CoverPoint(f"{ROOT}.c6.leaf_type_size", bins=LEAF_BINS)
def c6_leaf(item):
    pass


@CoverPoint(f"{ROOT}.c7.read_error", bins=READ_ERROR_BINS)
def c7_read_error(item):
    pass


@CoverPoint(f"{ROOT}.c8.abort", bins=["read in flight", "empty ring"])
def c8_abort(kind):
    pass


@CoverPoint(f"{ROOT}.c9.completion_ring_full_then_drained", bins=[True])
def c9_cq_full(seen):
    pass


@CoverPoint(f"{ROOT}.c10.completion_ring_wrap", bins=["first wrap", "second wrap"])
def c10_wrap(kind):
    pass


@CoverPoint(f"{ROOT}.c11.linked_candidate", bins=[True])
def c11_linked(seen):
    pass


@CoverPoint(f"{ROOT}.c12.reset_reads_and_half_write", bins=[(True, True)])
def c12_reset(item):
    pass


# ===========================================================================
# Collector
# ===========================================================================
TYPE_NAMES = {TYPE_DCI: "DCI", TYPE_PBCH: "PBCH", TYPE_UCI: "UCI"}
RING_NAMES = {RING_HP: "HP", RING_NP: "NP"}


class FunctionalCoverage(uvm_subscriber):
    """Samples C1 to C7, C10 and C11 from every matched record."""

    def build_phase(self):
        super().build_phase()
        self.cq_size = 0

    def write(self, item):
        entry, record = item
        job = entry.job
        desc = job.desc if job is not None else None
        if desc is None:
            return
        status = record.status
        if status not in (D.ST_ERR_DESC_SLVERR, D.ST_ERR_DESC_DECERR):
            c1_job_ring((TYPE_NAMES.get(desc.type, "unknown"), RING_NAMES[entry.ring]))
        if D.ST_ERR_TYPE <= status <= D.ST_ERR_OCC_VISIBLE:
            c2_field_status(status)

        ran = status in (ST_OK, ST_NOT_FOUND) and desc.type in (TYPE_DCI, TYPE_PBCH)
        if ran:
            mode = rate_matching_mode(desc.K, desc.E, desc.N)
            c3_code((desc.log2n, mode))
            c4_boundary(desc.E < desc.N and 16 * desc.K == 7 * desc.E)
            if desc.link:
                c11_linked(True)
        outcome = entry.outcome
        scl = getattr(outcome, "scl", None)
        if ran and scl is not None:
            c5_list((desc.list_size, bool(scl.early_stop)))
            if scl.found:
                frozen = _frozen(desc)
                for leaf in scl_fixed.plan_leaves(frozen):
                    c6_leaf((leaf.kind, leaf.size))
        if status in (D.ST_ERR_RD_SLVERR, D.ST_ERR_RD_DECERR):
            c7_read_error(("llr", "SLVERR" if status == D.ST_ERR_RD_SLVERR else "DECERR"))
        if status in (D.ST_ERR_DESC_SLVERR, D.ST_ERR_DESC_DECERR):
            c7_read_error(("descriptor", "SLVERR" if status == D.ST_ERR_DESC_SLVERR
                           else "DECERR"))

    def completed(self, number, size):
        """Record `number` (from 0 after set-up) became visible."""
        if number == size:
            c10_wrap("first wrap")
        elif number == 2 * size:
            c10_wrap("second wrap")

    def sample_abort(self, reads_in_flight, ring_empty):
        if reads_in_flight:
            c8_abort("read in flight")
        if ring_empty:
            c8_abort("empty ring")

    def sample_cq_full(self):
        c9_cq_full(True)

    def sample_reset(self, reads_outstanding, write_half_sent):
        c12_reset((reads_outstanding > 0, bool(write_half_sent)))

    def report(self, log):
        log("functional coverage (hits per bin, cumulative over the run)")
        for name in sorted(coverage_db):
            item = coverage_db[name]
            if name.count(".") != 2 or not name.startswith(ROOT):
                continue
            log(f"  {name[len(ROOT) + 1:]:42s} {item.coverage:3d} of {item.size:3d} bins")
            missed = [str(bin_) for bin_, hits in item.detailed_coverage.items() if not hits]
            if missed:
                log(f"      not hit: {', '.join(missed)}")
        for name, bins in UNREACHABLE.items():
            log(f"  {name} bins left out as unreachable: {bins}")

    @staticmethod
    def export(path):
        coverage_db.export_to_yaml(str(path))


def _frozen(desc):
    job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
    return codecon.build_tables(job_type, desc.log2n, desc.K, desc.E).frozen
