# ---------------------------------------------------------------------------
# probes.py : cycle stamps of reads and writes at the ports
# ---------------------------------------------------------------------------

BEAT_BYTES = 16


class ReadWatch:
    """First AR handshake and last R beat of the reads covering a buffer.

    A buffer read again (a retry) moves the last-beat stamp to the new read.
    """

    def __init__(self, monitor, start, length):
        self.first_beat = start - start % BEAT_BYTES
        end = start + max(length, 1) - 1
        self.last_beat = end - end % BEAT_BYTES
        self.ar_cycle = None
        self.ar_cycles = []
        self.last_cycle = None
        monitor.ar_listeners.append(self._on_ar)
        monitor.read_done_listeners.append(self._on_done)

    def _on_ar(self, address, beats, cycle):
        if address <= self.first_beat < address + BEAT_BYTES * beats:
            self.ar_cycles.append(cycle)
            if self.ar_cycle is None:
                self.ar_cycle = cycle

    def _on_done(self, burst, cycle):
        if burst.address <= self.last_beat < burst.address + BEAT_BYTES * burst.beats:
            self.last_cycle = cycle


class WriteWatch:
    """AW and B handshake cycles of every write burst into an address range."""

    def __init__(self, monitor, start, length):
        self.start = start
        self.stop = start + length
        self.bursts = []
        monitor.aw_listeners.append(self._on_aw)

    def _on_aw(self, burst):
        if self.start <= burst.address < self.stop:
            self.bursts.append(burst)

    def first_aw_after(self, cycle):
        for burst in self.bursts:
            if burst.aw_cycle > cycle:
                return burst.aw_cycle
        return None
