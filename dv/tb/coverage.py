# ---------------------------------------------------------------------------
# coverage.py : functional cover points of the top-level runs
# ---------------------------------------------------------------------------

import atexit
import dataclasses
import json
import os
from pathlib import Path

import numpy as np
from cocotb_coverage.coverage import CoverPoint, coverage_db
from pyuvm import uvm_subscriber

from tmg_model import bp, codecon, scl_fixed, uci
from tmg_model.block import group_key, unique
from tmg_model.construct import PUNCTURING, REPETITION, SHORTENING, rate_matching_mode
from tmg_model.layout import (BP_CONVERGED, BP_NOT_RUN, BP_OSCILLATION, BP_RESOLVED,
                              BP_UNCONVERGED, BP_WATCHDOG, ENGINE_BP, ENGINE_SCL, ENGINE_SCL1,
                              RING_HP, RING_NP, SCL_ENGINES, ST_ABORTED, ST_NOT_FOUND, ST_OK,
                              TERM_BOTH, TERM_CRC, TERM_G, TYPE_DCI, TYPE_PBCH, TYPE_UCI)

from . import bp_list
from .defs import D
from .engine_probes import (COMMIT_KINDS, COMMIT_TIE, DECIDED_STATUS, SCL_INSTANCES,
                            SCL_NAMES, BpTraceWatch, DeadWatch)
from .scoreboard import same_as_prediction

ROOT = "top"
COVER_FILE = "cover_points.json"
FORMAT_VERSION = 1
MODES = (PUNCTURING, SHORTENING, REPETITION)
DECIDED = (ST_OK, ST_NOT_FOUND)
CHANNEL_MAX = 31

JOB_RING_BINS = [("DCI", "HP"), ("PBCH", "NP"), ("UCI", "NP"),
                 ("DCI", "NP"), ("PBCH", "HP"), ("UCI", "HP"),
                 ("unknown", "HP"), ("unknown", "NP")]
FIELD_CODES = list(range(D.ST_ERR_TYPE, D.ST_ERR_OCC_VISIBLE + 1))
CODE_BINS = [(log2n, mode) for log2n in range(5, 10) for mode in MODES]
LIST_BINS = [(size, early) for size in (1, 2, 4, 8) for early in (False, True)]
LEAF_BINS = ([(scl_fixed.RATE0, size) for size in (1, 2, 4, 8, 16, 32)]
             + [(scl_fixed.RATE1, size) for size in (1, 2, 4, 8, 16, 32)]
             + [(scl_fixed.REPETITION, size) for size in (2, 4, 8, 16, 32)]
             + [(scl_fixed.SPC, size) for size in (4, 8, 16, 32)])
READ_ERROR_BINS = [(target, code) for target in ("llr", "descriptor")
                   for code in ("SLVERR", "DECERR")]

# BP pass
RESOLVED = "resolved"
CONVERGED_G = "converged, G-matrix test"
CONVERGED_STABLE = "converged, stable count"
OSCILLATION = "oscillation"
UNCONVERGED_CAP = "unconverged, iteration cap"
UNCONVERGED_NOPROG = "unconverged, no progress"
WATCHDOG = "watchdog"
ALL_ZERO = "all-zero shifted input"
BP_CLASS_BINS = [RESOLVED, CONVERGED_G, CONVERGED_STABLE, OSCILLATION, UNCONVERGED_CAP,
                 UNCONVERGED_NOPROG, WATCHDOG, ALL_ZERO]
TERM_NAMES = {TERM_G: "G-matrix", TERM_CRC: "CRC", TERM_BOTH: "both"}
TERM_BINS = [(name, outcome) for name in TERM_NAMES.values() for outcome in ("resolved", "miss")]
SHIFT_BINS = [0, 1, 2]
SCALE_BINS = [1, 16]

# Occasions and the outcome cache
GROUP_OF_ONE = "group of one"
GROUP_FOLLOWERS = "group with followers"
FIFTH_RNTI = "fifth RNTI starts a group"
GROUP_BINS = [GROUP_OF_ONE, GROUP_FOLLOWERS, FIFTH_RNTI]
HIT_FOUND = "hit, outcome found"
HIT_NOT_FOUND = "hit, outcome not found"
ALONE_NO_OUTCOME = "follower decoded alone, leader without outcome"
ALONE_UNCORRECTABLE = "follower decoded alone, uncorrectable entry"
ALONE_RECHECK = "follower decoded alone, recheck mismatch"
CACHE_BINS = [HIT_FOUND, HIT_NOT_FOUND, ALONE_NO_OUTCOME, ALONE_UNCORRECTABLE, ALONE_RECHECK]
FILTER_BINS = ["leader", "follower"]
ABORT_FOLLOWER_BINS = ["follower completes from its leader", "follower aborted"]

# Watchdogs and injected errors
BP_EXPIRY = "BP expiry, job to SCL"
SCL_RETRY = "SCL first expiry, job retried"
SCL_SECOND = "SCL second expiry, ERR_WATCHDOG"
UCI_EXPIRY = "UCI expiry, ERR_WATCHDOG"
WATCHDOG_BINS = [BP_EXPIRY, SCL_RETRY, SCL_SECOND, UCI_EXPIRY]
MEMORY_NAMES = {D.ECC_MEM_STORE: "store", D.ECC_MEM_CACHE: "cache"}
CODE_WORD_BITS = {D.ECC_MEM_STORE: 104, D.ECC_MEM_CACHE: 256}
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"
ECC_BINS = [(memory, kind, repeat) for memory in MEMORY_NAMES.values()
            for kind in (CORRECTED, UNCORRECTABLE) for repeat in ("once", "persistent")]

# UCI
UCI_BLOCK_BINS = ["CRC6", "CRC11", "one code block", "two code blocks", "PC bits",
                  "no PC bits", "two code blocks, odd E"]
LARGEST_E_ONE = "largest E, one code block"
LARGEST_E_TWO = "largest E, two code blocks"
UCI_RATE_BINS = [REPETITION, PUNCTURING, SHORTENING, LARGEST_E_ONE, LARGEST_E_TWO]
UCI_E_MAX = {1: 8192, 2: 16383}

# Corner cases of the requirements
SATURATED_REPETITION = "repetition saturating every LLR"
KILLED_FIRST_CRC = "every path killed in the leaf of the first CRC bit"
UPSET_QUEUED = "uncorrectable store error with the next job queued"
UCI_N32 = "UCI at N = 32"
CORNER_BINS = [SATURATED_REPETITION, KILLED_FIRST_CRC, UPSET_QUEUED, UCI_N32]

# False-report rules
DEAD_END_BINS = [(size, dead) for size in (1, 2, 4, 8) for dead in range(size + 1)]
DEAD_KILL_BINS = [(size, dead) for size in (1, 2, 4, 8) for dead in range(1, size + 1)]
CRC_G_PASS = "CRC pass, G-matrix pass"
CRC_UNCHANGED = "CRC pass, word unchanged, G-matrix fail"
CRC_NEITHER = "CRC pass, neither test, not counted"
CRC_FAIL = "CRC fail"
BP_WORD_BINS = [CRC_G_PASS, CRC_UNCHANGED, CRC_NEITHER, CRC_FAIL]


# SCL engines
SCL_ENGINE_NAMES = {ENGINE_SCL: "SCL0", ENGINE_SCL1: "SCL1"}
SCL_OUTCOMES = {ST_OK: "found", ST_NOT_FOUND: "not found", D.ST_ERR_ECC: "ERR_ECC",
                D.ST_ERR_WATCHDOG: "ERR_WATCHDOG"}
SCL_RESULT_BINS = [(name, outcome) for name in SCL_ENGINE_NAMES.values()
                   for outcome in SCL_OUTCOMES.values()]
COMMIT_BINS = [(SCL_NAMES[engine], kind) for engine in (0, 1) for index, kind in
               enumerate(COMMIT_KINDS) if engine == 0 or index != COMMIT_TIE]
ENABLE_STATES = {0x3: "SCL0 and SCL1", 0x1: "SCL0 only", 0x2: "SCL1 only"}
ZERO_WRITE = "write of 0 reads 0x1"
FINISHED_AFTER_DISABLE = {ENGINE_SCL: "SCL0 finishes a job after its disable",
                          ENGINE_SCL1: "SCL1 finishes a job after its disable"}
ENABLE_BINS = list(ENABLE_STATES.values()) + [ZERO_WRITE] + list(FINISHED_AFTER_DISABLE.values())

# BP list mode
LIST_EXTRA_BINS = [0, 1, 2, 3]
GATE_CLASS_NAMES = {BP_CONVERGED: "converged", BP_OSCILLATION: "oscillation",
                    BP_UNCONVERGED: "unconverged"}
GATE_BINS = [(name, decision) for name in GATE_CLASS_NAMES.values()
             for decision in ("allowed", "refused")]
LATER_CLASS_NAMES = {BP_RESOLVED: "resolved", BP_CONVERGED: "converged",
                     BP_OSCILLATION: "oscillation", BP_UNCONVERGED: "unconverged",
                     BP_WATCHDOG: "watchdog"}
LATER_CLASS_BINS = list(LATER_CLASS_NAMES.values())

# Adaptive quantization
MODE_SHIFT_BINS = [(mode, shift) for mode in MODES
                   for shift in range(D.Q_SHIFT_MIN, D.Q_SHIFT_MAX + 1)]
QUANT_MIXED = "QUANT 0 and 1 in one occasion"
QUANT_ONLY_DIFFERENCE = "two candidates differing only in QUANT, both decoded"
QUANT_OCCASION_BINS = [QUANT_MIXED, QUANT_ONLY_DIFFERENCE]
FOLLOWER_SHIFT_BINS = ["negative", "positive"]


# ===========================================================================
# Cover points
# ===========================================================================
@CoverPoint(f"{ROOT}.c1.job_type_on_ring", bins=JOB_RING_BINS)
def c1_job_ring(item):
    pass


@CoverPoint(f"{ROOT}.c2.field_check_status", bins=FIELD_CODES,
            bins_labels=[f"{code:#04x}" for code in FIELD_CODES])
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


@CoverPoint(f"{ROOT}.c13.bp_termination", bins=BP_CLASS_BINS)
def c13_bp_class(name):
    pass


@CoverPoint(f"{ROOT}.c14.bp_termination_mode", bins=TERM_BINS)
def c14_term(item):
    pass


@CoverPoint(f"{ROOT}.c15.bp_input_shift", bins=SHIFT_BINS)
def c15_shift(shift):
    pass


@CoverPoint(f"{ROOT}.c16.bp_scale_extremes", bins=SCALE_BINS)
def c16_scale(scale):
    pass


@CoverPoint(f"{ROOT}.c17.occasion_groups", bins=GROUP_BINS)
def c17_group(name):
    pass


@CoverPoint(f"{ROOT}.c18.outcome_cache", bins=CACHE_BINS)
def c18_cache(name):
    pass


@CoverPoint(f"{ROOT}.c19.member_filter_drops_found", bins=FILTER_BINS)
def c19_filter(role):
    pass


@CoverPoint(f"{ROOT}.c20.abort_with_followers", bins=ABORT_FOLLOWER_BINS)
def c20_abort_followers(name):
    pass


@CoverPoint(f"{ROOT}.c21.watchdog_expiry", bins=WATCHDOG_BINS)
def c21_watchdog(name):
    pass


@CoverPoint(f"{ROOT}.c22.injected_error", bins=ECC_BINS)
def c22_injected(item):
    pass


@CoverPoint(f"{ROOT}.c23.uci_code_block", bins=UCI_BLOCK_BINS)
def c23_uci_block(name):
    pass


@CoverPoint(f"{ROOT}.c24.uci_rate_matching", bins=UCI_RATE_BINS)
def c24_uci_rate(name):
    pass


@CoverPoint(f"{ROOT}.c25.corner_case", bins=CORNER_BINS)
def c25_corner(name):
    pass


@CoverPoint(f"{ROOT}.c26.scl_dead_at_end", bins=DEAD_END_BINS)
def c26_dead_at_end(item):
    pass


@CoverPoint(f"{ROOT}.c27.scl_dead_at_kill", bins=DEAD_KILL_BINS)
def c27_dead_at_kill(item):
    pass


@CoverPoint(f"{ROOT}.c28.bp_word_tests", bins=BP_WORD_BINS)
def c28_bp_word(name):
    pass


@CoverPoint(f"{ROOT}.c40.scl_result_engine", bins=SCL_RESULT_BINS)
def c40_scl_result(item):
    pass


@CoverPoint(f"{ROOT}.c41.scl_commit_choice", bins=COMMIT_BINS)
def c41_commit(item):
    pass


@CoverPoint(f"{ROOT}.c42.scl_enable_state", bins=ENABLE_BINS)
def c42_enable(name):
    pass


@CoverPoint(f"{ROOT}.c43.bp_list_extra_attempts", bins=LIST_EXTRA_BINS)
def c43_list_extra(extra):
    pass


@CoverPoint(f"{ROOT}.c44.bp_list_gate", bins=GATE_BINS)
def c44_list_gate(item):
    pass


@CoverPoint(f"{ROOT}.c45.bp_list_later_class", bins=LATER_CLASS_BINS)
def c45_list_later(name):
    pass


@CoverPoint(f"{ROOT}.c46.quant_shift_per_mode", bins=MODE_SHIFT_BINS)
def c46_quant_shift(item):
    pass


@CoverPoint(f"{ROOT}.c47.quant_in_occasion", bins=QUANT_OCCASION_BINS)
def c47_quant_occasion(name):
    pass


@CoverPoint(f"{ROOT}.c48.follower_copies_q_shift", bins=FOLLOWER_SHIFT_BINS)
def c48_follower_shift(sign):
    pass


# ===========================================================================
# Export
# ===========================================================================
def bin_label(value):
    if isinstance(value, tuple):
        return ", ".join(bin_label(item) for item in value)
    return str(value)


def cover_points():
    """Every cover point of the top level with its bins and hit counts."""
    points = []
    for name in sorted(coverage_db, key=_point_order):
        item = coverage_db[name]
        if name.count(".") != 2 or not name.startswith(ROOT + "."):
            continue
        bins = [{"bin": bin_label(value), "hits": int(hits)}
                for value, hits in item.detailed_coverage.items()]
        points.append({"name": name, "number": name.split(".")[1].upper(), "bins": bins})
    return points


def _point_order(name):
    parts = name.split(".")
    if len(parts) == 3 and parts[1][1:].isdigit():
        return (0, int(parts[1][1:]), name)
    return (1, 0, name)


def export_json(path=None):
    """Writes the cover points seen so far; the file is whole after each write."""
    if path is None:
        path = Path(os.environ.get("RUN_DIR", ".")) / COVER_FILE
    path = Path(path)
    content = {"format": FORMAT_VERSION, "seed": os.environ.get("COCOTB_RANDOM_SEED"),
               "test_modules": os.environ.get("COCOTB_TEST_MODULES"),
               "points": cover_points()}
    temporary = path.with_suffix(".tmp")
    temporary.write_text(json.dumps(content, indent=1) + "\n")
    temporary.replace(path)


_collector = None


def finish_test():
    """Takes the register accesses left after the last record and writes the file."""
    if _collector is not None:
        _collector.catch_up()
    export_json()


def _write_at_exit():
    if _collector is None or "RUN_DIR" not in os.environ:
        return
    try:
        export_json()
    except OSError:
        pass


# Written again at interpreter exit, for a test that ended before its own write.
atexit.register(_write_at_exit)


# ===========================================================================
# Collector
# ===========================================================================
TYPE_NAMES = {TYPE_DCI: "DCI", TYPE_PBCH: "PBCH", TYPE_UCI: "UCI"}
RING_NAMES = {RING_HP: "HP", RING_NP: "NP"}
CTRL_ABORT = {RING_HP: 1 << D.CTRL_HP_ABORT_BIT, RING_NP: 1 << D.CTRL_NP_ABORT_BIT}
CTRL_ENABLE = {RING_HP: 1 << D.CTRL_HP_EN_BIT, RING_NP: 1 << D.CTRL_NP_EN_BIT}
STATUS_DRAINED = {RING_HP: 1 << D.STAT_HP_DRAINED_BIT, RING_NP: 1 << D.STAT_NP_DRAINED_BIT}
IRQ_DRAINED = {RING_HP: 1 << D.IRQ_HP_DRAINED_BIT, RING_NP: 1 << D.IRQ_NP_DRAINED_BIT}


def _accepted(status):
    return not D.ST_ERR_TYPE <= status <= D.ST_ERR_DESC_DECERR


class FunctionalCoverage(uvm_subscriber):
    """Samples the cover points from every matched record, the jobs as they
    were published and the register accesses of the test."""

    def build_phase(self):
        global _collector
        super().build_phase()
        self.cq_size = 0
        self.env = None
        self.history_done = 0
        self.resets_done = 0
        self.reset_cycles = []
        self.abort_pending = {RING_HP: False, RING_NP: False}
        self.drained = {RING_HP: False, RING_NP: False}
        self.injection = None
        self.injected = set()
        self.counts = {D.REG_ECC_CORR: 0, D.REG_ECC_UNCORR: 0}
        self.matched = {}
        self.scl_zero_written = False
        _collector = self

    def _attach(self):
        if self.env is not None:
            return True
        env = self.get_parent()
        if getattr(env, "monitor", None) is None:
            return False
        self.env = env
        env.monitor.reset_listeners.append(self.reset_cycles.append)
        self._start_probes(env.dut)
        return True

    # -------------------------------------------------------------------------
    # Engine probes
    # -------------------------------------------------------------------------
    def _start_probes(self, dut):
        """C26 to C28 come from the SCL list and the BP trace inside the top; a
        build without them (a netlist) leaves these points unhit."""
        self.dead_watches = [DeadWatch(dut, instance) for instance in SCL_INSTANCES]
        self.trace_watch = BpTraceWatch(dut)
        for watch in self.dead_watches:
            if watch.available:
                watch.listeners.append(self._sample_dead)
        found = [name for name, watch in zip(SCL_INSTANCES, self.dead_watches) if watch.available]
        if found:
            self.logger.info(f"C26 and C27 sample the dead marks of {', '.join(found)}")
        else:
            self.logger.warning("no SCL dead marks in this build, C26 and C27 not sampled")
        if self.trace_watch.available:
            self.trace_watch.listeners.append(self._sample_bp_word)
        else:
            self.logger.warning("no BP iteration trace in this build, C28 not sampled")

    @staticmethod
    def _sample_dead(job):
        if job.status not in DECIDED_STATUS:
            return
        counts = [job.final] + job.kills
        if None in counts or not all(0 <= count <= job.list_size for count in counts):
            raise AssertionError(f"SCL dead paths {counts} in a job of list size "
                                 f"{job.list_size}")
        c26_dead_at_end((job.list_size, job.final))
        for count in job.kills:
            c27_dead_at_kill((job.list_size, count))

    @staticmethod
    def _sample_bp_word(beat):
        if not beat.crc_pass:
            c28_bp_word(CRC_FAIL)
        elif beat.g_pass:
            c28_bp_word(CRC_G_PASS)
        elif beat.flips == 0:
            c28_bp_word(CRC_UNCHANGED)
        else:
            c28_bp_word(CRC_NEITHER)

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------
    def write(self, item):
        entry, record = item
        if self._attach():
            self.catch_up()
        job = entry.job
        desc = job.desc if job is not None else None
        self.matched[(entry.ring, entry.seq)] = (entry, record)
        if desc is None:
            export_json()
            return
        self._sample_plan(entry, record, desc)
        if desc.type == TYPE_UCI:
            self._sample_uci(record, desc)
        else:
            self._sample_decode(entry, record, job, desc)
        self._sample_watchdog(record, job, desc)
        self._sample_engines(entry, record)
        export_json()

    def _sample_plan(self, entry, record, desc):
        status = record.status
        if status not in (D.ST_ERR_DESC_SLVERR, D.ST_ERR_DESC_DECERR):
            c1_job_ring((TYPE_NAMES.get(desc.type, "unknown"), RING_NAMES[entry.ring]))
        if D.ST_ERR_TYPE <= status <= D.ST_ERR_OCC_VISIBLE:
            c2_field_status(status)
        ran = status in DECIDED and desc.type in (TYPE_DCI, TYPE_PBCH)
        if ran:
            mode = rate_matching_mode(desc.K, desc.E, desc.N)
            c3_code((desc.log2n, mode))
            c4_boundary(desc.E < desc.N and 16 * desc.K == 7 * desc.E)
            if desc.link:
                c11_linked(True)
        scl = getattr(entry.outcome, "scl", None)
        if ran and scl is not None:
            c5_list((desc.list_size, bool(scl.early_stop)))
            if scl.found:
                for leaf in scl_fixed.plan_leaves(_tables(desc).frozen):
                    c6_leaf((leaf.kind, leaf.size))
        if status in (D.ST_ERR_RD_SLVERR, D.ST_ERR_RD_DECERR):
            c7_read_error(("llr", "SLVERR" if status == D.ST_ERR_RD_SLVERR else "DECERR"))
        if status in (D.ST_ERR_DESC_SLVERR, D.ST_ERR_DESC_DECERR):
            c7_read_error(("descriptor", "SLVERR" if status == D.ST_ERR_DESC_SLVERR
                           else "DECERR"))

    # -------------------------------------------------------------------------
    # Decode jobs
    # -------------------------------------------------------------------------
    def _sample_decode(self, entry, record, job, desc):
        notes = job.notes.get("cover", {})
        outcome = entry.outcome
        predicted = same_as_prediction(entry.record, record) == []
        if desc.bp_en and record.status in DECIDED + (D.ST_ERR_ECC, D.ST_ERR_WATCHDOG):
            self._sample_bp(record, desc, notes, outcome if predicted else None)
        if desc.bp_en and getattr(desc, "bp_list", 0) and record.status in DECIDED:
            self._sample_bp_list(record, job, notes, predicted)
        if entry.ring == RING_HP:
            self._sample_occasion(entry, record, job, desc, notes)
        if record.status in DECIDED and (desc.quant or "quant_twin" in notes):
            self._sample_quant(entry, record, desc, notes)
        retried = record.retried and not record.follower
        if retried and self._store_upset_armed() and "cycle" in notes:
            queued = self.env.scoreboard.expected[entry.ring]
            if queued and queued[0].job is not None and \
                    queued[0].job.notes.get("cover", {}).get("cycle", -1) <= notes["cycle"]:
                c25_corner(UPSET_QUEUED)
        if retried or record.status == D.ST_ERR_ECC:
            self._injected_event(UNCORRECTABLE, D.ECC_MEM_STORE)
        if predicted and outcome is not None and record.status in DECIDED:
            self._sample_corners(record, job, desc, notes, outcome)

    def _sample_bp(self, record, desc, notes, outcome):
        bp_class = record.bp_class
        settings = notes.get("bp")
        if bp_class == BP_RESOLVED and record.engine == ENGINE_BP:
            c13_bp_class(RESOLVED)
        elif bp_class == BP_OSCILLATION:
            c13_bp_class(OSCILLATION)
        elif bp_class == BP_WATCHDOG:
            c13_bp_class(WATCHDOG)
        elif bp_class in (BP_CONVERGED, BP_UNCONVERGED) and outcome is not None \
                and outcome.bp is not None and settings is not None:
            for rule in ending_rules(outcome.bp, settings):
                c13_bp_class(rule)
        elif bp_class == BP_NOT_RUN and record.engine in SCL_ENGINES and outcome is not None \
                and outcome.bp is not None and outcome.bp.cls == bp.CLASS_NOT_RUN:
            c13_bp_class(ALL_ZERO)

        if BP_RESOLVED <= bp_class <= BP_UNCONVERGED and record.bp_iters >= 1:
            c14_term((TERM_NAMES.get(desc.term), "resolved" if bp_class == BP_RESOLVED
                      else "miss"))
            if settings is not None:
                c15_shift(settings.shift)
            c16_scale(desc.bp_scale)

    @staticmethod
    def _sample_bp_list(record, job, notes, predicted):
        """C43 and the last attempt's class from the record; the gate decisions
        and the classes of the attempts before the last from a replay of the
        attempts, taken only for a record equal to its prediction."""
        if record.bp_class == BP_NOT_RUN or record.follower:
            return
        c43_list_extra(record.bp_extra)
        if record.bp_extra and record.bp_class in LATER_CLASS_NAMES:
            c45_list_later(LATER_CLASS_NAMES[record.bp_class])
        settings, mode = notes.get("bp"), notes.get("bp_list")
        if not predicted or settings is None or mode is None or job.llr is None \
                or record.bp_class == BP_WATCHDOG:
            return
        replay = bp_list.job_outcome(job, settings, mode, rntis=notes.get("rntis"))
        if replay.extra != record.bp_extra or replay.last.cls != record.bp_class:
            raise AssertionError(f"{job.label}: list-mode replay ends after {replay.extra} extra "
                                 f"attempts in class {replay.last.cls}, the record after "
                                 f"{record.bp_extra} in class {record.bp_class}")
        for cls, allowed in replay.gate:
            c44_list_gate((GATE_CLASS_NAMES[cls], "allowed" if allowed else "refused"))
        for result in replay.attempts[1:-1]:
            c45_list_later(LATER_CLASS_NAMES[result.cls])

    def _sample_quant(self, entry, record, desc, notes):
        if record.follower:
            if record.q_shift:
                c48_follower_shift("negative" if record.q_shift < 0 else "positive")
            return
        if desc.quant:
            c46_quant_shift((rate_matching_mode(desc.K, desc.E, desc.N), record.q_shift))
        if notes.get("quant_mixed"):
            c47_quant_occasion(QUANT_MIXED)
        for twin in notes.get("quant_twin", ()):
            _, twin_record = self.matched.get((entry.ring, twin), (None, None))
            if twin_record is not None and not twin_record.follower and \
                    twin_record.status in DECIDED:
                c47_quant_occasion(QUANT_ONLY_DIFFERENCE)

    def note_store_upset(self):
        """An uncorrectable row placed in the store's array by a test."""
        self.injected.add((D.ECC_MEM_STORE, UNCORRECTABLE))

    def _sample_occasion(self, entry, record, job, desc, notes):
        role = notes.get("occasion")
        if role in (GROUP_OF_ONE, FIFTH_RNTI) and not record.follower and \
                record.status in DECIDED:
            c17_group(role)
        aborting = self.abort_pending[entry.ring]
        if entry.leader_seq is None:
            outcome = entry.outcome
            if outcome is not None and outcome.found and notes.get("grouped") and \
                    record.status == ST_NOT_FOUND:
                c19_filter("leader")
            return

        leader_entry, leader_record = self.matched.get((entry.ring, entry.leader_seq),
                                                       (None, None))
        if aborting:
            if record.follower:
                c20_abort_followers("follower completes from its leader")
            elif record.status == ST_ABORTED:
                c20_abort_followers("follower aborted")
        if leader_record is None:
            return
        if record.follower and record.status in DECIDED:
            c17_group(GROUP_FOLLOWERS)
            c18_cache(HIT_FOUND if record.found else HIT_NOT_FOUND)
            outcome = leader_entry.outcome if leader_entry is not None else None
            if outcome is not None and outcome.found and record.status == ST_NOT_FOUND:
                c19_filter("follower")
        elif not record.follower and record.status in DECIDED:
            outcome = leader_entry.outcome if leader_entry is not None else None
            if leader_record.status not in DECIDED:
                c18_cache(ALONE_NO_OUTCOME)
            elif (D.ECC_MEM_CACHE, UNCORRECTABLE) in self.injected:
                c18_cache(ALONE_UNCORRECTABLE)
            elif outcome is not None and outcome.found and outcome.rnti in desc.job_rntis():
                c18_cache(ALONE_RECHECK)

    def _sample_corners(self, record, job, desc, notes, outcome):
        if job.llr is None:
            return
        if desc.E >= desc.N and not desc.quant:
            unsaturated = _repetition_sums(job, desc)
            if np.all(np.abs(unsaturated) > CHANNEL_MAX) and \
                    np.all(np.abs(_recovered(job, desc)) == CHANNEL_MAX):
                c25_corner(SATURATED_REPETITION)
        scl = outcome.scl
        if scl is not None and scl.early_stop and record.status == ST_NOT_FOUND:
            rntis = notes.get("rntis", desc.job_rntis() if desc.type == TYPE_DCI else [])
            if killed_at_first_crc(_recovered(job, desc), _tables(desc), desc.list_size,
                                   rntis):
                c25_corner(KILLED_FIRST_CRC)

    # -------------------------------------------------------------------------
    # UCI and watchdogs
    # -------------------------------------------------------------------------
    def _sample_uci(self, record, desc):
        if record.status != ST_OK:
            return
        plan = uci.plan(desc.K, desc.E, desc.log2n)
        c23_uci_block("CRC6" if plan.crc_length == 6 else "CRC11")
        c23_uci_block("one code block" if plan.C == 1 else "two code blocks")
        c23_uci_block("PC bits" if plan.n_pc else "no PC bits")
        if plan.C == 2 and desc.E % 2:
            c23_uci_block("two code blocks, odd E")
        c24_uci_rate(plan.mode)
        if desc.E == UCI_E_MAX[plan.C]:
            c24_uci_rate(LARGEST_E_ONE if plan.C == 1 else LARGEST_E_TWO)
        if desc.log2n == 5:
            c25_corner(UCI_N32)

    def _sample_watchdog(self, record, job, desc):
        if desc.type == TYPE_UCI:
            if record.status == D.ST_ERR_WATCHDOG:
                c21_watchdog(UCI_EXPIRY)
            return
        if record.bp_class == BP_WATCHDOG and record.engine in SCL_ENGINES:
            c21_watchdog(BP_EXPIRY)
        if record.status == D.ST_ERR_WATCHDOG:
            c21_watchdog(SCL_SECOND)
        # Without a store upset armed in the test, only the SCL watchdog retries a job.
        if record.retried and not record.follower and \
                record.status in DECIDED + (D.ST_ERR_WATCHDOG,) and \
                self.env is not None and not self._store_upset_armed():
            c21_watchdog(SCL_RETRY)

    def _sample_engines(self, entry, record):
        if record.engine not in SCL_ENGINES or record.follower or self.env is None:
            return
        if record.status in SCL_OUTCOMES:
            c40_scl_result((SCL_ENGINE_NAMES[record.engine], SCL_OUTCOMES[record.status]))
        board = self.env.scoreboard
        now = self.env.monitor.cycle
        board._catch_up_enables()
        values = board.enables.values_between(entry.published, now)
        if len(values) == 1:
            c42_enable(ENABLE_STATES[values.pop()])
        if record.engine not in board.enables.engines_between(now, now):
            c42_enable(FINISHED_AFTER_DISABLE[record.engine])

    def sample_commit(self, engine, kind):
        if kind is not None and 0 <= kind < len(COMMIT_KINDS) and \
                (engine == 0 or kind != COMMIT_TIE):
            c41_commit((SCL_NAMES[engine], COMMIT_KINDS[kind]))

    def _store_upset_armed(self):
        return (D.ECC_MEM_STORE, UNCORRECTABLE) in self.injected

    # -------------------------------------------------------------------------
    # Publication
    # -------------------------------------------------------------------------
    def published(self, ring, jobs, records, leaders, model):
        """Notes what each job was published with, and its occasion role."""
        if self._attach():
            self.catch_up()
        cycle = self.env.monitor.cycle if self.env is not None else 0
        for job, record in zip(jobs, records):
            notes = {"cycle": cycle}
            if job.desc.is_decode and job.desc.bp_en:
                notes["bp"] = model.bp_settings(job.desc)
                notes["bp_list"] = bp_list.ListSettings(
                    amp=model.apb_read(D.REG_BP_AMP)[0] & bp_list.AMP_MAX,
                    seed=model.apb_read(D.REG_BP_SEED)[0] & bp_list.SEED_MASK,
                    flips=model.apb_read(D.REG_BP_GATE)[0] >> D.BP_GATE_FLIPS_LSB
                    & bp_list.FLIPS_MAX,
                    conv=model.apb_read(D.REG_BP_GATE)[0] >> D.BP_GATE_CONV_BIT & 1,
                    osc=model.apb_read(D.REG_BP_GATE)[0] >> D.BP_GATE_OSC_BIT & 1)
            job.notes["cover"] = notes
        if ring == RING_HP:
            self._note_occasions(jobs, records, leaders)

    def _note_occasions(self, jobs, records, leaders):
        descs = [job.desc for job in jobs]

        def eligible(position):
            desc = descs[position]
            return (desc.type == TYPE_DCI and not desc.link
                    and _accepted(records[position].status))

        for position, head in enumerate(leaders):
            if head is not None:
                jobs[head].notes["cover"]["grouped"] = True
                jobs[position].notes["cover"]["grouped"] = True
        for position, desc in enumerate(descs):
            if desc.type != TYPE_DCI:
                continue
            members = [q for q, head in enumerate(leaders) if head == position]
            jobs[position].notes["cover"]["rntis"] = unique(
                desc.job_rntis() + [r for q in members for r in descs[q].job_rntis()])

        position = 0
        while position < len(jobs):
            start = descs[position]
            if not (start.type == TYPE_DCI and start.occ_start and eligible(position)):
                position += 1
                continue
            span = range(position, min(position + start.occ_cnt, len(jobs)))
            self._note_quant(jobs, records, span, eligible)
            for member in span:
                if not eligible(member) or leaders[member] is not None:
                    continue
                key = group_key(descs[member])
                same = [q for q in span if q != member and eligible(q)
                        and group_key(descs[q]) == key]
                earlier = [q for q in same if q < member]
                notes = jobs[member].notes["cover"]
                if not same:
                    notes["occasion"] = GROUP_OF_ONE
                elif earlier and _overflows(earlier[-1], member, leaders, descs):
                    notes["occasion"] = FIFTH_RNTI
            position = span.stop

    @staticmethod
    def _note_quant(jobs, records, span, eligible):
        """Marks the QUANT 1 members of an occasion that also holds QUANT 0
        members, and each pair of members whose keys differ only in QUANT."""
        members = [q for q in span if eligible(q)]
        if {jobs[q].desc.quant for q in members} == {0, 1}:
            for q in members:
                jobs[q].notes["cover"]["quant_mixed"] = bool(jobs[q].desc.quant)
        for q in members:
            if not jobs[q].desc.quant:
                continue
            key = group_key(dataclasses.replace(jobs[q].desc, quant=0))
            for other in members:
                if not jobs[other].desc.quant and group_key(jobs[other].desc) == key:
                    jobs[q].notes["cover"].setdefault("quant_twin", []).append(records[other].seq)
                    jobs[other].notes["cover"].setdefault("quant_twin", []).append(records[q].seq)

    # -------------------------------------------------------------------------
    # Register accesses
    # -------------------------------------------------------------------------
    def catch_up(self):
        """Applies the APB accesses and resets seen since the last call, in order."""
        if self.env is None:
            return
        history = self.env.apb.history
        while self.history_done < len(history):
            cycle, kind, address, value, strb, error = history[self.history_done]
            self._resets_before(cycle)
            self.history_done += 1
            if not error:
                self._access(kind, address, value, strb)
        self._resets_before(None)

    def _resets_before(self, cycle):
        while self.resets_done < len(self.reset_cycles) and \
                (cycle is None or self.reset_cycles[self.resets_done] <= cycle):
            self.resets_done += 1
            self.abort_pending = {RING_HP: False, RING_NP: False}
            self.drained = {RING_HP: False, RING_NP: False}
            self.injection = None
            self.counts = {D.REG_ECC_CORR: 0, D.REG_ECC_UNCORR: 0}
            self.matched = {}
            self.scl_zero_written = False

    def _access(self, kind, address, value, strb):
        if kind == "write":
            # An enable write while the ring aborts is ignored, so only an enable
            # after the drain was seen ends the abort here.
            if address == D.REG_CTRL and strb & 0x3:
                for ring in (RING_HP, RING_NP):
                    if value & CTRL_ABORT[ring] and strb & 0x2:
                        self.abort_pending[ring] = True
                        self.drained[ring] = False
                    elif value & CTRL_ENABLE[ring] and strb & 0x1 and self.drained[ring]:
                        self.abort_pending[ring] = False
            elif address == D.REG_ECC_INJECT and strb & 0x1 and value & (1 << D.EI_ARM_BIT):
                self.injection = injection_kind(value)
                if self.injection is not None:
                    self.injected.add(self.injection[:2])
            elif address in self.counts and strb:
                self.counts[address] = 0
            elif address == D.REG_SCL_EN and strb & 0x1:
                self.scl_zero_written = not value & 0x3
            return

        if address == D.REG_SCL_EN and self.scl_zero_written and value == 0x1:
            c42_enable(ZERO_WRITE)

        for ring in (RING_HP, RING_NP):
            if address == D.REG_STATUS and value & STATUS_DRAINED[ring] or \
                    address == D.REG_IRQ_STATUS and value & IRQ_DRAINED[ring]:
                self.drained[ring] = True
        if address in self.counts:
            if value > self.counts[address]:
                self._injected_event(CORRECTED if address == D.REG_ECC_CORR else UNCORRECTABLE)
            self.counts[address] = value
        elif address == D.REG_ECC_FIRST and value >> D.EF_VALID_BIT & 1:
            memory = value >> D.EF_MEM_LSB & 0x3
            self._injected_event(UNCORRECTABLE if value >> D.EF_UNCORR_BIT & 1 else CORRECTED,
                                 memory)
        elif address == D.REG_IRQ_STATUS:
            if value >> D.IRQ_ECC_CORR_BIT & 1:
                self._injected_event(CORRECTED)
            if value >> D.IRQ_ECC_UNCORR_BIT & 1:
                self._injected_event(UNCORRECTABLE)

    def _injected_event(self, kind, memory=None):
        """An error of `kind` was seen; it is the last armed injection's when that
        injection makes errors of this kind in that memory."""
        if self.injection is None:
            return
        armed_memory, armed_kind, persistent = self.injection
        if armed_kind != kind or (memory is not None and memory != armed_memory):
            return
        c22_injected((MEMORY_NAMES[armed_memory], kind, "persistent" if persistent else "once"))

    # -------------------------------------------------------------------------
    # Other samples
    # -------------------------------------------------------------------------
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
        for point in cover_points():
            bins = point["bins"]
            hit = sum(1 for item in bins if item["hits"])
            log(f"  {point['name'][len(ROOT) + 1:]:42s} {hit:3d} of {len(bins):3d} bins")
            missed = [item["bin"] for item in bins if not item["hits"]]
            if missed:
                log(f"      not hit: {'; '.join(missed)}")

    @staticmethod
    def export(path):
        coverage_db.export_to_yaml(str(path))


# ===========================================================================
# Helpers
# ===========================================================================
def injection_kind(value):
    """(memory, kind, persistent) of an armed ECC_INJECT value, or None when
    no bit of the code word is flipped."""
    memory = value >> D.EI_MEM_LSB & 0x3
    if memory not in CODE_WORD_BITS:
        return None
    width = CODE_WORD_BITS[memory]
    bit0 = value >> D.EI_BIT0_LSB & 0xFF
    bit1 = value >> D.EI_BIT1_LSB & 0xFF
    flips = {bit0} if bit0 < width else set()
    if value >> D.EI_DOUBLE_BIT & 1 and bit1 < width:
        flips ^= {bit1}
    if not flips:
        return None
    kind = CORRECTED if len(flips) == 1 else UNCORRECTABLE
    return memory, kind, bool(value >> D.EI_PERSIST_BIT & 1)


def ending_rules(result, settings):
    """Termination rules that hold at the last iteration of a converged or
    unconverged BP pass, replayed from the model's iteration trace."""
    if result.internal_error:
        return []
    rules = bp.Termination(settings)
    trace = result.trace
    for index, step in enumerate(trace):
        repeats = step.t >= 3 and step.u == trace[index - 2].u
        rules.update(step.t, step.flips, repeats)
    last = trace[-1]
    decided = rules.decide(last.t, last.g_pass, last.crc_pass != 0, last.flips)
    if decided != result.cls or last.t != result.iters:
        raise AssertionError(f"BP rule replay ends in class {decided} at iteration {last.t}, "
                             f"the model's pass in class {result.cls} at {result.iters}")
    held = []
    if result.cls == bp.CLASS_CONVERGED:
        if settings.term == TERM_G and last.g_pass:
            held.append(CONVERGED_G)
        if settings.stable and rules.stable >= settings.stable:
            held.append(CONVERGED_STABLE)
    elif result.cls == bp.CLASS_UNCONVERGED:
        if last.t >= settings.iter_cap:
            held.append(UNCONVERGED_CAP)
        if settings.noprog and rules.noprog >= settings.noprog:
            held.append(UNCONVERGED_NOPROG)
    return held


def killed_at_first_crc(llr6, tables, list_size, rntis):
    """True when the last path dies in the leaf that holds the first CRC bit
    in decoding order."""
    result = scl_fixed.decode_scl(llr6, tables, list_size, rntis, trace=True)
    if not result.early_stop:
        raise AssertionError("SCL replay with trace does not stop early as the model did")
    crc_positions = tables.info_positions[tables.is_crc]
    if crc_positions.size == 0:
        return False
    first = int(crc_positions.min())
    kills = [event for event in result.trace if event.kind == "kill"]
    if not kills:
        return False
    leaf = kills[-1].leaf
    return leaf.start <= first < leaf.start + leaf.size


def _overflows(earlier, member, leaders, descs):
    """The group of `earlier`, as formed up to `member`, cannot take its RNTIs."""
    head = earlier if leaders[earlier] is None else leaders[earlier]
    union = []
    for position in range(head, member):
        if position == head or leaders[position] == head:
            union = unique(union + descs[position].job_rntis())
    return len(unique(union + descs[member].job_rntis())) > 4


def _tables(desc):
    job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
    return codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)


def _repetition_sums(job, desc):
    """Sum of the saturated input LLRs at each circular-buffer position, without
    the saturation of the accumulator."""
    sums = np.zeros(desc.N, dtype=np.int64)
    buffers = [job.llr] + ([job.linked] if desc.link and job.linked is not None else [])
    for data in buffers:
        values = np.clip(np.frombuffer(data, dtype=np.int8).astype(np.int64)[:desc.E],
                         -CHANNEL_MAX, CHANNEL_MAX)
        np.add.at(sums, np.arange(values.size) % desc.N, values)
    return sums


def _recovered(job, desc):
    return job.recovered()[0]
