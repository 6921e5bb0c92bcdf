# ---------------------------------------------------------------------------
# scoreboard.py : completion records against the model's prediction
# ---------------------------------------------------------------------------

import collections
from dataclasses import dataclass, field

from pyuvm import uvm_analysis_port, uvm_scoreboard

from tmg_model.layout import REC_BYTES, RING_HP, RING_NP, Record


BODY_STROBES = 0xFFFF
IRQ_SLACK = 4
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


@dataclass
class SlotState:
    body: bytearray = field(default_factory=lambda: bytearray(REC_BYTES))
    halves: set = field(default_factory=set)
    bursts: list = field(default_factory=list)
    phase_burst: object = None


def describe(record):
    return (f"ring {RING_NAMES.get(record.ring, record.ring)} seq {record.seq} tag {record.tag:#06x} "
            f"status {record.status:#04x}")


class Scoreboard(uvm_scoreboard):
    """Checks every write of the block; records by ring and sequence number."""

    def build_phase(self):
        super().build_phase()
        self.records_ap = uvm_analysis_port("records_ap", self)

    def attach(self, monitor):
        self.monitor = monitor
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
        differences = [candidate.same_fields(record) for candidate in candidates]
        if all(differences):
            label = getattr(entry.job, "label", "")
            lines = [f"cycle {cycle}: record mismatch, {describe(entry.record)} {label}"]
            for name, wanted, seen in differences[0]:
                if name == "payload":
                    wanted = "".join(str(b) for b in wanted)
                    seen = "".join(str(b) for b in seen)
                lines.append(f"  {name:9s} expected {wanted}  seen {seen}")
            raise ScoreboardError("\n".join(lines))
        queue.popleft()
        self.matched[ring].append((entry, record))
        for listener in self.record_listeners:
            listener(entry, record)
        self.records_ap.write((entry, record))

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
        return last_clear_cycle - slack <= self.last_phase_b_cycle < read_cycle
