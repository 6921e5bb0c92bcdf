# ---------------------------------------------------------------------------
# scoreboard.py : completion records against the model's prediction
# ---------------------------------------------------------------------------

import collections
import dataclasses
from dataclasses import dataclass, field

from pyuvm import uvm_analysis_port, uvm_scoreboard

from tmg_model.block import REG_SCL_EN, SCL_EN_RESET, SCL_EN_SCL0, scl_engines
from tmg_model.layout import ENGINE_SCL, REC_BYTES, RING_HP, RING_NP, SCL_ENGINES, Record


BODY_STROBES = 0xFFFF
IRQ_SLACK = 4
# cycles around an SCL_EN write in which both its old and its new value count
ENABLE_SLACK = 2
PHASE_STROBES = 0x000F
RING_NAMES = {RING_HP: "HP", RING_NP: "NP"}


class ScoreboardError(AssertionError):
    pass


@dataclass
class Expected:
    """One predicted record with the job that produced it."""

    ring: int
    seq: int
    record: Record
    job: object = None
    outcome: object = None
    alternatives: list = field(default_factory=list)
    # ring sequence number of the group leader, for every other group member
    leader_seq: int = None
    # callable(scoreboard) giving the legal records, in place of the two fields above
    resolve: object = None
    # cycle of the PI write that made the descriptor visible
    published: int = 0


@dataclass
class SlotState:
    body: bytearray = field(default_factory=lambda: bytearray(REC_BYTES))
    halves: set = field(default_factory=set)
    bursts: list = field(default_factory=list)
    phase_burst: object = None


class EnableHistory:
    """SCL_EN over time, from the APB writes and the resets that the test made.

    Each span holds (first cycle, last cycle or None, value). Around a write
    the old and the new value overlap by a few cycles, so the engines that
    could take a job in a window are never too few.
    """

    def __init__(self):
        self.spans = [[0, None, SCL_EN_RESET]]

    def change(self, cycle, value):
        current = self.spans[-1]
        if current[2] == value:
            return
        current[1] = cycle + ENABLE_SLACK
        self.spans.append([max(cycle - ENABLE_SLACK, current[0]), None, value])

    def values_between(self, first, last):
        return {value for start, stop, value in self.spans
                if start <= last and (stop is None or stop >= first)}

    def engines_between(self, first, last):
        return {engine for value in self.values_between(first, last)
                for engine in scl_engines(value)}


def same_as_prediction(predicted, record):
    """Field differences of a record from its prediction, taking either SCL
    engine for an SCL result."""
    if predicted.engine == ENGINE_SCL and record.engine in SCL_ENGINES:
        predicted = dataclasses.replace(predicted, engine=record.engine)
    return predicted.same_fields(record)


def describe(record):
    return (f"ring {RING_NAMES.get(record.ring, record.ring)} seq {record.seq} tag {record.tag:#06x} "
            f"status {record.status:#04x}")


class Scoreboard(uvm_scoreboard):
    """Checks every write of the block; records by ring and sequence number."""

    def build_phase(self):
        super().build_phase()
        self.records_ap = uvm_analysis_port("records_ap", self)

    def attach(self, monitor, apb=None):
        self.monitor = monitor
        self.apb = apb
        self.enables = EnableHistory()
        self.apb_done = 0
        self.reset_cycles = []
        self.engine_checks = collections.Counter()
        monitor.reset_listeners.append(self.reset_cycles.append)
        self.expected = {RING_HP: collections.deque(), RING_NP: collections.deque()}
        self.matched = {RING_HP: [], RING_NP: []}
        self.record_listeners = []
        self.cq_base = None
        self.cq_size = 0
        self.write_error_expected = False
        self.halted = False
        self.reset_state()
        self.read_windows = []
        monitor.ar_listeners.append(self._on_read)
        monitor.beat_listeners.append(self._on_beat)
        monitor.burst_listeners.append(self._on_burst)

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    def reset_state(self):
        """Forget every slot state, as after a reset of the block."""
        self.slots = {}
        self.bodies = 0
        self.completed = 0
        self.consumed = 0
        self.visible = []
        self.last_phase_b_cycle = -10
        self.phase_b_cycles = collections.deque(maxlen=256)
        self.poll_windows = 0

    def clear_expectations(self):
        for ring in self.expected:
            self.expected[ring].clear()

    def configure_cq(self, base, size):
        self.cq_base = base
        self.cq_size = size
        self.reset_state()

    def set_consumed(self, count):
        """Records consumed by firmware since the ring was set up."""
        self.consumed = count

    def phase_of(self, number):
        return 1 - (number // self.cq_size) % 2

    def expect(self, entry):
        queue = self.expected[entry.ring]
        if queue and ((queue[-1].seq + 1) & 0xFFFF) != entry.seq:
            raise ScoreboardError(f"model sequence gap on ring {entry.ring}: "
                                  f"{queue[-1].seq} then {entry.seq}")
        queue.append(entry)

    def matched_record(self, ring, seq):
        """The record that the block wrote for `seq` of `ring`, or None."""
        for entry, record in reversed(self.matched[ring]):
            if entry.seq == seq:
                return record
        return None

    def pending(self, ring=None):
        rings = (ring,) if ring is not None else (RING_HP, RING_NP)
        return sum(len(self.expected[r]) for r in rings)

    def abandon(self, ring):
        """Drops the expectations of descriptors that were never fetched."""
        dropped = list(self.expected[ring])
        self.expected[ring].clear()
        return dropped

    # -------------------------------------------------------------------------
    # Read addresses
    # -------------------------------------------------------------------------
    def allow_read(self, start, length):
        """Beats covering [start, start + length) may be read."""
        first = start - start % 16
        self.read_windows.append((first, -(-(start + length) // 16) * 16))

    def _on_read(self, address, beats, cycle):
        stop = address + 16 * beats
        for first, last in self.read_windows:
            if first <= address and stop <= last:
                return
        raise ScoreboardError(f"cycle {cycle}: read of {beats} beats at {address:#x} outside every "
                              "descriptor ring and accepted buffer")

    # -------------------------------------------------------------------------
    # Write stream
    # -------------------------------------------------------------------------
    def _slot_of(self, address, cycle):
        if self.cq_base is None or not self.cq_size:
            raise ScoreboardError(f"cycle {cycle}: write to {address:#x} before the completion "
                                  "ring is set up")
        offset = address - self.cq_base
        if not 0 <= offset < self.cq_size * REC_BYTES:
            raise ScoreboardError(f"cycle {cycle}: write to {address:#x} outside the completion "
                                  f"ring {self.cq_base:#x} + {self.cq_size} x 32")
        return offset // REC_BYTES, (offset % REC_BYTES) // 16

    def _on_beat(self, burst, address, data, strobes, cycle):
        if self.halted:
            raise ScoreboardError(f"cycle {cycle}: write to {address:#x} after a completion "
                                  "write error halted the block")
        slot, half = self._slot_of(address, cycle)

        if strobes == BODY_STROBES:
            number = self.bodies
            if slot != number % self.cq_size:
                raise ScoreboardError(f"cycle {cycle}: record body written to slot {slot}, the "
                                      f"next record goes to slot {number % self.cq_size}")
            state = self.slots.setdefault(number, SlotState())
            if half in state.halves:
                raise ScoreboardError(f"cycle {cycle}: half {half} of slot {slot} written twice")
            if number > self.consumed + self.cq_size - 2:
                raise ScoreboardError(f"cycle {cycle}: slot {slot} written while the completion "
                                      f"ring is full ({self.consumed} records consumed)")
            old_phase = 1 - self.phase_of(number)
            if half == 0 and (data[0] & 1) != old_phase:
                raise ScoreboardError(f"cycle {cycle}: body of slot {slot} carries phase "
                                      f"{data[0] & 1}, the old phase is {old_phase}")
            state.body[16 * half:16 * half + 16] = data
            state.halves.add(half)
            if burst not in state.bursts:
                state.bursts.append(burst)
            if len(state.halves) == 2:
                self.bodies += 1
            return

        if strobes == PHASE_STROBES and half == 0:
            number = self.completed
            if slot != number % self.cq_size:
                raise ScoreboardError(f"cycle {cycle}: phase word written to slot {slot}, the "
                                      f"next slot to complete is {number % self.cq_size}")
            state = self.slots.get(number)
            if state is None or len(state.halves) != 2:
                raise ScoreboardError(f"cycle {cycle}: phase word of slot {slot} written before "
                                      "its body")
            responses = [b.b_cycle for b in state.bursts]
            if min(responses) < 0:
                raise ScoreboardError(f"cycle {cycle}: phase word of slot {slot} written before "
                                      "the body's write response")
            if burst.aw_cycle <= max(responses) or cycle <= max(responses):
                raise ScoreboardError(f"cycle {cycle}: phase write of slot {slot} issued at cycle "
                                      f"{burst.aw_cycle}, body response at {max(responses)}")
            if burst.beats != 1 or state.phase_burst is not None:
                raise ScoreboardError(f"cycle {cycle}: phase write of slot {slot} is not one "
                                      "single beat")
            word = bytearray(state.body[:4])
            word[0] = (word[0] & 0xFE) | self.phase_of(number)
            if data[:4] != bytes(word):
                raise ScoreboardError(f"cycle {cycle}: phase word {data[:4].hex()} differs from "
                                      f"the body word with the new phase, {bytes(word).hex()}")
            state.phase_burst = burst
            return

        raise ScoreboardError(f"cycle {cycle}: write to {address:#x} with strobes {strobes:#06x}, "
                              "neither a record body nor a phase word")

    def _on_burst(self, burst):
        if burst.response:
            if not self.write_error_expected:
                raise ScoreboardError(f"cycle {burst.b_cycle}: write response {burst.response} "
                                      f"at {burst.address:#x}")
            self.halted = True
            return
        state = self.slots.get(self.completed)
        if state is None or state.phase_burst is not burst:
            return
        self._complete(self.completed, state, burst.b_cycle)

    def _complete(self, number, state, cycle):
        slot = number % self.cq_size
        phase = self.phase_of(number)
        image = bytearray(state.body)
        image[0] = (image[0] & 0xFE) | phase
        record = Record.unpack(image)
        self.check_record(record, slot, phase, cycle)
        self.visible.append((number, bytes(image)))
        del self.slots[number]
        self.last_phase_b_cycle = cycle
        self.phase_b_cycles.append(cycle)
        self.completed += 1

    # -------------------------------------------------------------------------
    # Record check
    # -------------------------------------------------------------------------
    def check_record(self, record, slot, phase, cycle):
        ring = record.ring
        queue = self.expected.get(ring)
        if not queue:
            raise ScoreboardError(f"cycle {cycle}: unexpected record in slot {slot}: "
                                  f"{describe(record)}")
        entry = queue[0]
        if record.seq != entry.seq:
            raise ScoreboardError(f"cycle {cycle}: ring {RING_NAMES[ring]} record out of order: "
                                  f"seq {record.seq}, expected {entry.seq}")
        if record.phase != phase:
            raise ScoreboardError(f"cycle {cycle}: record phase {record.phase}, expected {phase}")
        if entry.resolve is not None:
            candidates = entry.resolve(self)
        else:
            candidates = [entry.record] + list(entry.alternatives)
        engines = self.scl_engines_for(entry, record, cycle)
        candidates = [self._with_engine(candidate, record, engines) for candidate in candidates]
        differences = [candidate.same_fields(record) for candidate in candidates]
        if all(differences):
            label = getattr(entry.job, "label", "")
            lines = [f"cycle {cycle}: record mismatch, {describe(entry.record)} {label}"]
            for name, wanted, seen in differences[0]:
                if name == "payload":
                    wanted = "".join(str(b) for b in wanted)
                    seen = "".join(str(b) for b in seen)
                if name == "engine" and candidates[0].engine in SCL_ENGINES:
                    wanted = f"{wanted} (SCL engines allowed: {sorted(engines)})"
                lines.append(f"  {name:9s} expected {wanted}  seen {seen}")
            raise ScoreboardError("\n".join(lines))
        if record.engine in SCL_ENGINES:
            self.engine_checks[record.engine] += 1
        queue.popleft()
        self.matched[ring].append((entry, record))
        for listener in self.record_listeners:
            listener(entry, record)
        self.records_ap.write((entry, record))

    # -------------------------------------------------------------------------
    # SCL engines
    # -------------------------------------------------------------------------
    def _catch_up_enables(self):
        """Applies the SCL_EN writes and the resets seen so far, in cycle order."""
        events = [(cycle, SCL_EN_RESET) for cycle in self.reset_cycles]
        self.reset_cycles.clear()
        history = self.apb.history if self.apb is not None else []
        while self.apb_done < len(history):
            cycle, kind, address, data, strobes, error = history[self.apb_done]
            self.apb_done += 1
            if kind == "write" and address == REG_SCL_EN and not error and strobes & 0x1:
                events.append((cycle, (data & SCL_EN_RESET) or SCL_EN_SCL0))
        for cycle, value in sorted(events, key=lambda event: event[0]):
            self.enables.change(cycle, value)

    def scl_engines_for(self, entry, record, cycle):
        """ENGINE codes that an SCL result of `entry` may carry in `cycle`.

        A job is committed to an engine enabled at the commit, which lies
        between the PI write and the record. A follower copies its leader's
        outcome, so it carries the engine of the leader's record.
        """
        self._catch_up_enables()
        if record.follower and entry.leader_seq is not None:
            leader = self.matched_record(entry.ring, entry.leader_seq)
            if leader is not None and leader.engine in SCL_ENGINES:
                return {leader.engine}
        return self.enables.engines_between(entry.published, cycle)

    @staticmethod
    def _with_engine(candidate, record, engines):
        if candidate.engine == ENGINE_SCL and record.engine in engines:
            return dataclasses.replace(candidate, engine=record.engine)
        return candidate

    def engines_seen(self, ring=None):
        """Count of matched records per ENGINE code."""
        rings = (ring,) if ring is not None else (RING_HP, RING_NP)
        return collections.Counter(record.engine for r in rings for _, record in self.matched[r])

    # -------------------------------------------------------------------------
    # Firmware view
    # -------------------------------------------------------------------------
    def check_polled(self, number, image):
        """A poller saw the new phase of record `number`; it must be complete."""
        image = bytes(image)
        for index, (seen_number, seen_image) in enumerate(self.visible):
            if seen_number == number:
                if seen_image != image:
                    raise ScoreboardError(f"poller read record {number} as {image.hex()}, the "
                                          f"completed record is {seen_image.hex()}")
                del self.visible[index]
                return
        state = self.slots.get(number)
        if state is not None and state.phase_burst is not None:
            # the phase beat has landed and its response is on its way
            expected = bytearray(state.body)
            expected[0] = (expected[0] & 0xFE) | self.phase_of(number)
            if bytes(expected) != image:
                raise ScoreboardError(f"poller read record {number} as {image.hex()} before its "
                                      "phase response, and it differs from the body")
            return
        raise ScoreboardError(f"poller saw the new phase of record {number} (slot "
                              f"{number % self.cq_size}) before the record was complete")

    def note_poll_window(self, number):
        """True when the poller reads a record whose body has landed and phase has not."""
        state = self.slots.get(number)
        if state is not None and state.halves and state.phase_burst is None:
            self.poll_windows += 1
            return True
        return False

    def irq_allowed(self, read_cycle, last_clear_cycle, slack=IRQ_SLACK):
        """RECORD read as set needs a phase response since the last clear.

        The specification fixes the order (phase response, then RECORD) but
        not the delay between them, so a response up to `slack` cycles
        before the clear still counts.
        """
        return any(last_clear_cycle - slack <= cycle < read_cycle for cycle in self.phase_b_cycles)
